// Built-in march programs as a constant table of elements: MATS+, March C-, March LR, their
// word-oriented conversions, the ROM signature test, the inter-port test of two-port memories and
// transparent March C-, March LR and March C- with uCFst, each closed by an END element. An index past a program's end
// reads END, and a select with no program reads a reserved-kind element that the check refuses.
module cmb_prog_rom
  import cmb_pkg::*;
(
    input  logic  [PROG_SEL_W-1:0] prog_sel,
    input  logic  [ELEM_IDX_W-1:0] index,
    output elem_t                  elem
);

  localparam int unsigned NUM_PROGS = int'(PROG_SEL_MAX);
  localparam int unsigned DEPTH = 32;
  localparam int unsigned DEPTH_W = $clog2(DEPTH);

  // Elements used per program, END included
  localparam int unsigned LENGTH[NUM_PROGS] = '{4, 7, 7, 10, 8, 8, 8, 8, 10, 3, 19, 8, 8, 9};

  // Writing elements 2 to 5 of transparent March C- that end with a verify read, bit 0 for
  // element 2
  localparam logic [3:0] VERIFY_READS = 4'b0011;

  // Neighbour relations of the inter-port test in program order, and the data each paired read
  // expects in the four March C- steps. A neighbour the walk has not reached still holds the
  // value from before the element, and one it has passed holds the element's written value.
  localparam pair_e RELATION[4] = '{PAIR_COL_NEXT, PAIR_COL_PREV, PAIR_ROW_NEXT, PAIR_ROW_PREV};
  localparam src_e NEXT_SOURCE[4] = '{SRC_D, SRC_ND, SRC_ND, SRC_D};
  localparam src_e PREV_SOURCE[4] = '{SRC_ND, SRC_D, SRC_D, SRC_ND};

  localparam op_t OP_NONE = '0;
  localparam op_t W_D = '{mask: 1'b0, hammer: 1'b0, src: SRC_D, write: 1'b1};
  localparam op_t W_ND = '{mask: 1'b0, hammer: 1'b0, src: SRC_ND, write: 1'b1};
  localparam op_t R_D = '{mask: 1'b0, hammer: 1'b0, src: SRC_D, write: 1'b0};
  localparam op_t R_ND = '{mask: 1'b0, hammer: 1'b0, src: SRC_ND, write: 1'b0};
  localparam op_t R_P = '{mask: 1'b0, hammer: 1'b0, src: SRC_P, write: 1'b0};

  typedef op_t [MAX_OPS-1:0] ops_t;

  // Element builders
  function automatic elem_t end_elem();
    elem_t result;
    result = '0;
    result.kind = KIND_END;
    return result;
  endfunction

  function automatic ops_t seq(input op_t op0, input op_t op1 = OP_NONE, input op_t op2 = OP_NONE,
                               input op_t op3 = OP_NONE, input op_t op4 = OP_NONE);
    ops_t result;
    result = '0;
    result[0] = op0;
    result[1] = op1;
    result[2] = op2;
    result[3] = op3;
    result[4] = op4;
    return result;
  endfunction

  // Solid background, index 0, fast column, no complement, no loop
  function automatic elem_t march(input order_e order, input logic [3:0] count, input ops_t ops);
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
    result.ops = ops;
    return result;
  endfunction

  // Background and intra-word class of a word-oriented element
  function automatic elem_t word(input elem_t base, input bg_set_e set, input bg_mode_e mode,
                                 input logic [BG_INDEX_W-1:0] bg_index, input intra_e intra,
                                 input logic invert = 1'b0);
    elem_t result;
    result = base;
    result.bg_set = set;
    result.bg_mode = mode;
    result.bg_index = bg_index;
    result.intra = intra;
    result.intra_invert = invert;
    return result;
  endfunction

  // Loop marks and count
  function automatic elem_t looped(input elem_t base, input logic loop_begin, input logic loop_end,
                                   input loop_mode_e mode, input logic [7:0] count);
    elem_t result;
    result = base;
    result.loop_begin = loop_begin;
    result.loop_end = loop_end;
    result.loop_mode = mode;
    result.loop_count = count;
    return result;
  endfunction

  // March C-, the first six elements of selects 2 and 5 to 8
  function automatic elem_t march_cm(input int unsigned position);
    case (position)
      0: return march(ORDER_EITHER, 4'd1, seq(W_D));
      1: return march(ORDER_UP, 4'd2, seq(R_D, W_ND));
      2: return march(ORDER_UP, 4'd2, seq(R_ND, W_D));
      3: return march(ORDER_DOWN, 4'd2, seq(R_D, W_ND));
      4: return march(ORDER_DOWN, 4'd2, seq(R_ND, W_D));
      5: return march(ORDER_EITHER, 4'd1, seq(R_D));
      default: return end_elem();
    endcase
  endfunction

  // March LR with its two added reads, the first five elements of selects 4 and 9
  function automatic elem_t march_lr_word(input int unsigned position);
    case (position)
      0: return march(ORDER_EITHER, 4'd1, seq(W_D));
      1: return march(ORDER_DOWN, 4'd2, seq(R_D, W_ND));
      2: return march(ORDER_UP, 4'd5, seq(R_ND, W_D, R_D, R_D, W_ND));
      3: return march(ORDER_UP, 4'd2, seq(R_ND, W_D));
      4: return march(ORDER_UP, 4'd5, seq(R_D, W_ND, R_ND, R_ND, W_D));
      default: return end_elem();
    endcase
  endfunction

  // Intra-word state test of the March C- conversions
  function automatic elem_t state_pass(input bg_set_e set, input bg_mode_e mode,
                                       input intra_e intra);
    return word(march(ORDER_EITHER, 4'd4, seq(W_D, R_D, W_ND, R_ND)), set, mode, 1, intra);
  endfunction

  // Read-only element whose reads go into the ROM signatures
  function automatic elem_t signature(input order_e order);
    elem_t result;
    result = march(order, 4'd1, seq(R_D));
    result.signature = 1'b1;
    return result;
  endfunction

  // Transparent March C-, elements 0 to 6 of selects 12 and 14
  function automatic elem_t trans_cm(input int unsigned position);
    elem_t result;
    case (position)
      0: result = signature(ORDER_UP);
      1: result = signature(ORDER_DOWN);
      2: result = march(ORDER_UP, 4'd2, seq(R_D, W_ND));
      3: result = march(ORDER_UP, 4'd2, seq(R_ND, W_D));
      4: result = march(ORDER_DOWN, 4'd2, seq(R_D, W_ND));
      5: result = march(ORDER_DOWN, 4'd2, seq(R_ND, W_D));
      6: result = march(ORDER_EITHER, 4'd1, seq(R_D));
      default: result = end_elem();
    endcase

    // Verify read of the value just written
    if ((position >= 2) && (position <= 5) && VERIFY_READS[position-2]) begin
      result.op_count = 4'd3;
      result.ops[2] = result.ops[1];
      result.ops[2].write = 1'b0;
    end
    return result;
  endfunction

  // Inter-port elements 1 to 16: the middle of March C- once per relation
  function automatic elem_t inter_port(input int unsigned position);
    elem_t result;
    logic [1:0] relation;
    logic [1:0] step;
    relation = 2'((position - 1) >> 2);
    step = 2'(position - 1);
    result = march_cm(32'(step) + 1);
    result.pair = RELATION[relation];
    if (RELATION[relation] inside {PAIR_COL_NEXT, PAIR_ROW_NEXT}) begin
      result.pair_src = NEXT_SOURCE[step];
    end else begin
      result.pair_src = PREV_SOURCE[step];
    end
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
          0: result = march(ORDER_EITHER, 4'd1, seq(W_D));
          1: result = march(ORDER_UP, 4'd2, seq(R_D, W_ND));
          2: result = march(ORDER_DOWN, 4'd2, seq(R_ND, W_D));
          default: result = end_elem();
        endcase
      end

      // March C-
      1: result = march_cm(position);

      // March LR
      2: begin
        case (position)
          0: result = march(ORDER_EITHER, 4'd1, seq(W_D));
          1: result = march(ORDER_DOWN, 4'd2, seq(R_D, W_ND));
          2: result = march(ORDER_UP, 4'd4, seq(R_ND, W_D, R_D, W_ND));
          3: result = march(ORDER_UP, 4'd2, seq(R_ND, W_D));
          4: result = march(ORDER_UP, 4'd4, seq(R_D, W_ND, R_ND, W_D));
          5: result = march(ORDER_EITHER, 4'd1, seq(R_D));
          default: result = end_elem();
        endcase
      end

      // March LR, uCFdst word test
      3: begin
        case (position)
          5:
          result = looped(
              word(
                  march(
                      ORDER_UP, 4'd4, seq(R_P, W_D, W_ND, R_ND)
                  ),
                  BG_UCFDST,
                  BGM_LOOP,
                  1,
                  INTRA_UNRESTRICTED
              ),
              1'b1,
              1'b0,
              LOOP_LOG2B,
              0
          );
          6:
          result = looped(
              word(
                  march(
                      ORDER_DOWN, 4'd3, seq(R_ND, W_D, R_D)
                  ),
                  BG_UCFDST,
                  BGM_LOOP,
                  1,
                  INTRA_UNRESTRICTED
              ),
              1'b0,
              1'b1,
              LOOP_FIXED,
              0
          );
          7:
          result = looped(
              word(
                  march(ORDER_UP, 4'd1, seq(R_D)), BG_UCFDST, BGM_LAST, 0, INTRA_UNRESTRICTED
              ),
              1'b0,
              1'b0,
              LOOP_LOG2B,
              1
          );
          8:
          result = word(march(ORDER_EITHER, 4'd1, seq(R_D)), BG_SOLID, BGM_FIXED, 0,
                        INTRA_UNRESTRICTED, 1'b1);
          9: result = end_elem();
          default: result = march_lr_word(position);
        endcase
      end

      // March C- conversions for the state coupling sets
      4, 5, 6, 7: begin
        case (position)
          6: begin
            case (number)
              4:
              result = looped(state_pass(BG_UCFST, BGM_LOOP, INTRA_UNRESTRICTED), 1'b1, 1'b1,
                              LOOP_LOG2B, 0);
              5: result = state_pass(BG_RCFST, BGM_FIXED, INTRA_RESTRICTED);
              6:
              result = looped(state_pass(BG_CRCFST, BGM_LOOP, INTRA_RESTRICTED), 1'b1, 1'b1,
                              LOOP_FIXED, 3);
              default:
              result =
                  looped(state_pass(BG_CCFST, BGM_LOOP, INTRA_UNRESTRICTED), 1'b1, 1'b1, LOOP_B, 0);
            endcase
          end
          7: result = end_elem();
          default: result = march_cm(position);
        endcase
      end

      // March LR, crCFdst
      8: begin
        case (position)
          5:
          result = looped(
              word(
                  march(
                      ORDER_UP, 4'd4, seq(R_P, W_D, W_ND, R_ND)
                  ),
                  BG_CRCFDST,
                  BGM_LOOP,
                  1,
                  INTRA_RESTRICTED
              ),
              1'b1,
              1'b0,
              LOOP_FIXED,
              3
          );
          6:
          result = looped(
              word(
                  march(
                      ORDER_DOWN, 4'd3, seq(R_ND, W_D, R_D)
                  ),
                  BG_CRCFDST,
                  BGM_LOOP,
                  1,
                  INTRA_RESTRICTED
              ),
              1'b0,
              1'b1,
              LOOP_FIXED,
              0
          );
          7:
          result =
              word(march(ORDER_UP, 4'd1, seq(R_D)), BG_CRCFDST, BGM_FIXED, 3, INTRA_RESTRICTED);
          8:
          result = word(march(ORDER_EITHER, 4'd1, seq(R_D)), BG_SOLID, BGM_FIXED, 0,
                        INTRA_RESTRICTED, 1'b1);
          9: result = end_elem();
          default: result = march_lr_word(position);
        endcase
      end

      // ROM signature
      9: begin
        case (position)
          0: result = signature(ORDER_UP);
          1: result = signature(ORDER_DOWN);
          default: result = end_elem();
        endcase
      end

      // Inter-port test of two-port memories
      10: begin
        case (position)
          0:  result = march(ORDER_EITHER, 4'd1, seq(W_D));
          17: result = march(ORDER_EITHER, 4'd1, seq(R_D));
          default: begin
            if (position < 17) begin
              result = inter_port(position);
            end else begin
              result = end_elem();
            end
          end
        endcase
      end

      // Transparent March C- with verify reads
      11: result = trans_cm(position);

      // Transparent March LR
      12: begin
        case (position)
          0: result = signature(ORDER_UP);
          1: result = signature(ORDER_DOWN);
          2: result = march(ORDER_DOWN, 4'd2, seq(R_D, W_ND));
          3: result = march(ORDER_UP, 4'd4, seq(R_ND, W_D, R_D, W_ND));
          4: result = march(ORDER_UP, 4'd2, seq(R_ND, W_D));
          5: result = march(ORDER_UP, 4'd4, seq(R_D, W_ND, R_ND, W_D));
          6: result = march(ORDER_EITHER, 4'd1, seq(R_D));
          default: result = end_elem();
        endcase
      end

      // Transparent March C- with the uCFst levels in one loop
      13: begin
        case (position)
          7:
          result = looped(
              word(
                  march(
                      ORDER_EITHER, 4'd5, seq(R_P, W_ND, R_ND, W_D, R_D)
                  ),
                  BG_UCFST,
                  BGM_LOOP,
                  1,
                  INTRA_UNRESTRICTED
              ),
              1'b1,
              1'b1,
              LOOP_LOG2B,
              1
          );
          default: result = trans_cm(position);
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
