// Address generator of one collar. It walks the physical row and column select of a pass in the
// element's order and drives the scrambled logical address of the op at the collar's op register.
// Two walkers hold the next coordinate on either side of the walk (the low and high ends of an
// ascending complement pass, the two halves around the middle of a descending one), so a step only
// copies one walker into the current coordinate and moves that walker by one.
// The next pass is set up from constant start points at prep and takes over at op_first.
// Beside the walk we give the neighbour of the current cell at the pass's pair relation, mapped
// through a second copy of the scramble, for the paired read of a two-port collar.
module cmb_addr_gen
  import cmb_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MUX = 2,
    parameter int unsigned ROW_TWIST = 0,
    parameter int unsigned COL_REVERSE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic   prep,
    input order_e prep_order,
    input walk_e  prep_walk,
    input logic   prep_complement,
    input pair_e  prep_pair,

    input logic op_valid,
    input logic op_first,
    input logic op_last,

    output logic              active,
    output logic [ADDR_W-1:0] addr,
    output logic [ ROW_W-1:0] row,
    output logic [ COL_W-1:0] col,

    output logic              pair_valid,
    output logic [ADDR_W-1:0] pair_addr,
    output logic [ ROW_W-1:0] pair_row,
    output logic [ COL_W-1:0] pair_col
);

  // Geometry
  localparam int unsigned ROWS = DEPTH / MUX;
  localparam int unsigned MUX_BITS = $clog2(MUX);
  localparam int unsigned COL_BITS = (MUX_BITS > 0) ? MUX_BITS : 1;
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned LEFT_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned ODD_DEPTH = DEPTH % 2;

  localparam logic [ROW_BITS-1:0] ROW_LAST = ROW_BITS'(ROWS - 1);
  localparam logic [COL_BITS-1:0] COL_LAST = COL_BITS'(MUX - 1);
  localparam logic [LEFT_BITS-1:0] LEFT_FULL = LEFT_BITS'(DEPTH - 1);

  typedef struct packed {
    logic [ROW_BITS-1:0] row;
    logic [COL_BITS-1:0] col;
  } coord_t;

  // Start of a pass: step 0, walker A after step 0, walker B before its first use
  typedef struct packed {
    coord_t start;
    coord_t walker_a;
    coord_t walker_b;
    logic   a_up;
  } plan_t;

  // Parameter checks
  if (MUX < 1 || MUX > 8 || (1 << MUX_BITS) != MUX) begin : g_bad_mux
    $error("cmb_addr_gen: MUX must be 1, 2, 4 or 8");
  end
  if (DEPTH < 1 || ROWS * MUX != DEPTH) begin : g_bad_depth
    $error("cmb_addr_gen: DEPTH must be a multiple of MUX");
  end
  if (ROW_TWIST != 0 && ROWS % 4 != 0) begin : g_bad_twist
    $error("cmb_addr_gen: row twist needs a multiple of 4 rows");
  end
  if (ROW_BITS + MUX_BITS > ADDR_W || ROW_BITS > ROW_W || COL_BITS > COL_W) begin : g_bad_width
    $error("cmb_addr_gen: geometry exceeds the address fields");
  end

  // Walk index to coordinate, for elaboration-time constants only
  function automatic coord_t coord_of(input int index, input walk_e walk_mode);
    int wrapped;
    coord_t result;
    wrapped = ((index % int'(DEPTH)) + int'(DEPTH)) % int'(DEPTH);
    if (walk_mode == WALK_FAST_COL) begin
      result.row = ROW_BITS'(unsigned'(wrapped / int'(MUX)));
      result.col = COL_BITS'(unsigned'(wrapped % int'(MUX)));
    end else begin
      result.row = ROW_BITS'(unsigned'(wrapped % int'(ROWS)));
      result.col = COL_BITS'(unsigned'(wrapped / int'(ROWS)));
    end
    return result;
  endfunction

  // Ascending passes start at both ends. A descending complement pass is the ascending one read
  // backwards, so it starts in the middle and its two walkers move apart.
  function automatic plan_t plan_of(input logic down, input logic alternate,
                                    input walk_e walk_mode);
    plan_t plan;
    if (!down) begin
      plan.start    = coord_of(0, walk_mode);
      plan.walker_a = coord_of(1, walk_mode);
      plan.walker_b = coord_of(int'(DEPTH) - 1, walk_mode);
      plan.a_up     = 1'b1;
    end else if (!alternate) begin
      plan.start    = coord_of(int'(DEPTH) - 1, walk_mode);
      plan.walker_a = coord_of(int'(DEPTH) - 2, walk_mode);
      plan.walker_b = coord_of(0, walk_mode);
      plan.a_up     = 1'b0;
    end else if (ODD_DEPTH == 0) begin
      plan.start    = coord_of(int'(HALF), walk_mode);
      plan.walker_a = coord_of(int'(HALF) + 1, walk_mode);
      plan.walker_b = coord_of(int'(HALF) - 1, walk_mode);
      plan.a_up     = 1'b1;
    end else begin
      plan.start    = coord_of(int'(HALF), walk_mode);
      plan.walker_a = coord_of(int'(HALF) - 1, walk_mode);
      plan.walker_b = coord_of(int'(HALF) + 1, walk_mode);
      plan.a_up     = 1'b0;
    end
    return plan;
  endfunction

  // One step along the walk order, with wrap at the last row and column select
  function automatic coord_t walk_step(input coord_t from, input logic up, input walk_e walk_mode);
    logic                  col_end;
    logic                  row_end;
    logic   [COL_BITS-1:0] col_next;
    logic   [ROW_BITS-1:0] row_next;
    coord_t                result;

    col_end = up ? (from.col == COL_LAST) : (from.col == '0);
    row_end = up ? (from.row == ROW_LAST) : (from.row == '0);

    if (up) begin
      col_next = col_end ? '0 : from.col + 1'b1;
      row_next = row_end ? '0 : from.row + 1'b1;
    end else begin
      col_next = col_end ? COL_LAST : from.col - 1'b1;
      row_next = row_end ? ROW_LAST : from.row - 1'b1;
    end

    result = from;
    if (walk_mode == WALK_FAST_COL) begin
      result.col = col_next;
      if (col_end) result.row = row_next;
    end else begin
      result.row = row_next;
      if (row_end) result.col = col_next;
    end
    return result;
  endfunction

  // Plans of the eight order, complement and walk cases
  plan_t plans[8];

  for (genvar mode = 0; mode < 8; mode++) begin : g_plan
    assign plans[mode] = plan_of(mode[2], mode[1], walk_e'(mode[0]));
  end

  // Prepared pass
  plan_t prep_plan;
  walk_e prep_walk_q;
  logic  prep_complement_q;
  pair_e prep_pair_q;
  logic  prep_down;

  assign prep_down = (prep_order == ORDER_DOWN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_plan         <= '0;
      prep_walk_q       <= WALK_FAST_COL;
      prep_complement_q <= 1'b0;
      prep_pair_q       <= PAIR_OFF;
    end else if (prep) begin
      prep_plan         <= plans[{prep_down, prep_complement, prep_walk}];
      prep_walk_q       <= prep_walk;
      prep_complement_q <= prep_complement;
      prep_pair_q       <= prep_pair;
    end
  end

  // Running pass
  coord_t                 current;
  coord_t                 walker_a;
  coord_t                 walker_b;
  logic                   a_up;
  walk_e                  walk;
  logic                   complement;
  pair_e                  relation;
  logic                   next_from_b;
  logic   [LEFT_BITS-1:0] steps_left;
  logic                   running;

  // State of the op in this cycle
  coord_t                 base_current;
  coord_t                 base_walker_a;
  coord_t                 base_walker_b;
  logic                   base_a_up;
  walk_e                  base_walk;
  logic                   base_complement;
  pair_e                  base_relation;
  logic                   base_next_from_b;
  logic   [LEFT_BITS-1:0] base_steps_left;
  logic                   base_running;

  always_comb begin
    if (op_first) begin
      base_current     = prep_plan.start;
      base_walker_a    = prep_plan.walker_a;
      base_walker_b    = prep_plan.walker_b;
      base_a_up        = prep_plan.a_up;
      base_walk        = prep_walk_q;
      base_complement  = prep_complement_q;
      base_relation    = prep_pair_q;
      base_next_from_b = prep_complement_q;
      base_steps_left  = LEFT_FULL;
      base_running     = 1'b1;
    end else begin
      base_current     = current;
      base_walker_a    = walker_a;
      base_walker_b    = walker_b;
      base_a_up        = a_up;
      base_walk        = walk;
      base_complement  = complement;
      base_relation    = relation;
      base_next_from_b = next_from_b;
      base_steps_left  = steps_left;
      base_running     = running;
    end
  end

  // Next step
  logic advance;
  logic last_step;

  assign advance   = op_valid && op_last && base_running;
  assign last_step = (base_steps_left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current     <= '0;
      walker_a    <= '0;
      walker_b    <= '0;
      a_up        <= 1'b1;
      walk        <= WALK_FAST_COL;
      complement  <= 1'b0;
      relation    <= PAIR_OFF;
      next_from_b <= 1'b0;
      steps_left  <= '0;
      running     <= 1'b0;
    end else if (op_valid && (op_first || advance)) begin
      current     <= base_current;
      walker_a    <= base_walker_a;
      walker_b    <= base_walker_b;
      a_up        <= base_a_up;
      walk        <= base_walk;
      complement  <= base_complement;
      relation    <= base_relation;
      next_from_b <= base_next_from_b;
      steps_left  <= base_steps_left;
      running     <= base_running;

      if (advance) begin
        if (last_step) begin
          running <= 1'b0;
        end else if (base_next_from_b) begin
          current     <= base_walker_b;
          walker_b    <= walk_step(base_walker_b, !base_a_up, base_walk);
          next_from_b <= 1'b0;
          steps_left  <= base_steps_left - 1'b1;
        end else begin
          current     <= base_walker_a;
          walker_a    <= walk_step(base_walker_a, base_a_up, base_walk);
          next_from_b <= base_complement;
          steps_left  <= base_steps_left - 1'b1;
        end
      end
    end
  end

  // Current cell
  coord_t physical;

  assign physical = op_first ? prep_plan.start : current;
  assign active   = op_first || running;

  // Neighbour at the pass's relation. It exists only inside the array, so the first and last
  // row and column select have no neighbour on their outer side, and a reserved relation has none.
  coord_t neighbour;
  logic   neighbour_exists;

  always_comb begin
    neighbour        = physical;
    neighbour_exists = 1'b0;
    case (base_relation)
      PAIR_COL_NEXT: begin
        neighbour.col    = physical.col + 1'b1;
        neighbour_exists = (physical.col != COL_LAST);
      end
      PAIR_COL_PREV: begin
        neighbour.col    = physical.col - 1'b1;
        neighbour_exists = (physical.col != '0);
      end
      PAIR_ROW_NEXT: begin
        neighbour.row    = physical.row + 1'b1;
        neighbour_exists = (physical.row != ROW_LAST);
      end
      PAIR_ROW_PREV: begin
        neighbour.row    = physical.row - 1'b1;
        neighbour_exists = (physical.row != '0);
      end
      default: ;
    endcase
  end

  // Scramble, one copy for the cell and one for its neighbour
  coord_t              map_in [2];
  logic   [ADDR_W-1:0] map_out[2];

  assign map_in[0] = physical;
  assign map_in[1] = neighbour;

  for (genvar copy = 0; copy < 2; copy++) begin : g_scramble
    logic [ROW_BITS-1:0] logical_row;

    // Row twist swaps rows 2 and 3, 6 and 7, and so on
    if (ROW_TWIST != 0 && ROW_BITS > 1) begin : g_row_twist
      assign logical_row = {
        map_in[copy].row[ROW_BITS-1:1], map_in[copy].row[0] ^ map_in[copy].row[1]
      };
    end else begin : g_row_plain
      assign logical_row = map_in[copy].row;
    end

    if (MUX_BITS > 0) begin : g_mux_addr
      logic [MUX_BITS-1:0] logical_col;

      for (genvar bit_index = 0; bit_index < MUX_BITS; bit_index++) begin : g_col_bit
        if (COL_REVERSE != 0) begin : g_reverse
          assign logical_col[bit_index] = map_in[copy].col[MUX_BITS-1-bit_index];
        end else begin : g_plain
          assign logical_col[bit_index] = map_in[copy].col[bit_index];
        end
      end

      assign map_out[copy] = ADDR_W'({logical_row, logical_col});
    end else begin : g_flat_addr
      assign map_out[copy] = ADDR_W'(logical_row);
    end
  end

  // Outputs
  assign addr       = map_out[0];
  assign row        = ROW_W'(physical.row);
  assign col        = COL_W'(physical.col);

  assign pair_valid = active && neighbour_exists;
  assign pair_addr  = map_out[1];
  assign pair_row   = ROW_W'(neighbour.row);
  assign pair_col   = COL_W'(neighbour.col);

endmodule
