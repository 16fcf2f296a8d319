// Built-in march programs as a constant table of elements. Select 1 is MATS+
// and select 2 is March C-, each closed by an END element. An index past a
// program's end reads END, and a select with no program reads a reserved-kind
// element so that the program check refuses it.
module cmb_prog_rom
  import cmb_pkg::*;
(
  input  logic  [PROG_SEL_W-1:0] prog_sel,
  input  logic  [ELEM_IDX_W-1:0] index,
  output elem_t                  elem
);

  localparam int unsigned NUM_PROGS = 2;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned DEPTH_W = $clog2(DEPTH);

  // Elements used per program, END included
  localparam int unsigned LENGTH[NUM_PROGS] = '{4, 7};

  localparam op_t OP_NONE = '0;
  localparam op_t W_D = '{mask: 1'b0, hammer: 1'b0, src: SRC_D, write: 1'b1};
  localparam op_t W_ND = '{mask: 1'b0, hammer: 1'b0, src: SRC_ND, write: 1'b1};
  localparam op_t R_D = '{mask: 1'b0, hammer: 1'b0, src: SRC_D, write: 1'b0};
  localparam op_t R_ND = '{mask: 1'b0, hammer: 1'b0, src: SRC_ND, write: 1'b0};

  // Element builders
  function automatic elem_t end_elem();
    elem_t result;
    result = '0;
    result.kind = KIND_END;
    return result;
  endfunction

  // Solid background, index 0, fast column, no complement, no loop
  function automatic elem_t march(input order_e order, input logic [3:0] count, input op_t op0,
                                  input op_t op1);
    elem_t result;
    result = '0;
    result.kind = KIND_MARCH;
    result.order = order;
    result.walk = WALK_FAST_COL;
    result.op_count = count;
    result.bg_set = BG_SOLID;
    result.bg_mode = BGM_FIXED;
    result.intra = INTRA_ALL;
    result.loop_mode = LOOP_FIXED;
    result.ops[0] = op0;
    result.ops[1] = op1;
    return result;
  endfunction

  // Table contents
  function automatic elem_t contents(input int unsigned number, input int unsigned position);
    elem_t result;
    result = end_elem();
    case (number)
      // MATS+
      0: begin
        case (position)
          0: result = march(ORDER_EITHER, 4'd1, W_D, OP_NONE);
          1: result = march(ORDER_UP, 4'd2, R_D, W_ND);
          2: result = march(ORDER_DOWN, 4'd2, R_ND, W_D);
          default: result = end_elem();
        endcase
      end

      // March C-
      1: begin
        case (position)
          0: result = march(ORDER_EITHER, 4'd1, W_D, OP_NONE);
          1: result = march(ORDER_UP, 4'd2, R_D, W_ND);
          2: result = march(ORDER_UP, 4'd2, R_ND, W_D);
          3: result = march(ORDER_DOWN, 4'd2, R_D, W_ND);
          4: result = march(ORDER_DOWN, 4'd2, R_ND, W_D);
          5: result = march(ORDER_EITHER, 4'd1, R_D, OP_NONE);
          default: result = end_elem();
        endcase
      end

      default: result = end_elem();
    endcase
    return result;
  endfunction

  typedef logic [NUM_PROGS*DEPTH-1:0][ELEM_W-1:0] table_t;

  function automatic table_t build_table();
    table_t result;
    for (int unsigned number = 0; number < NUM_PROGS; number++) begin
      for (int unsigned position = 0; position < DEPTH; position++) begin
        result[number*DEPTH+position] = contents(number, position);
      end
    end
    return result;
  endfunction

  localparam table_t TABLE = build_table();

  // Lookup
  always_comb begin
    elem = '0;
    elem.kind = KIND_RSVD;
    for (int unsigned number = 0; number < NUM_PROGS; number++) begin
      if (prog_sel == PROG_SEL_W'(number + 1)) begin
        if (index < ELEM_IDX_W'(LENGTH[number])) begin
          elem = elem_t'(TABLE[number*DEPTH+32'(index[DEPTH_W-1:0])]);
        end else begin
          elem = end_elem();
        end
      end
    end
  end

endmodule
