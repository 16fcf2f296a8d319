// Walk checks for every cmb_addr_gen instance
module cmb_addr_gen_checker
  import cmb_pkg::*;
  import cmb_dv_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MUX = 2,
    parameter int unsigned ROW_TWIST = 0,
    parameter int unsigned COL_REVERSE = 0,
    parameter int unsigned LEFT_BITS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   prep,
    input order_e                 prep_order,
    input walk_e                  prep_walk,
    input logic                   prep_complement,
    input pair_e                  prep_pair,
    input logic                   op_valid,
    input logic                   op_first,
    input logic                   op_last,
    input logic                   active,
    input logic   [   ADDR_W-1:0] addr,
    input logic   [    ROW_W-1:0] row,
    input logic   [    COL_W-1:0] col,
    input logic                   pair_valid,
    input logic   [   ADDR_W-1:0] pair_addr,
    input logic   [    ROW_W-1:0] pair_row,
    input logic   [    COL_W-1:0] pair_col,
    input logic   [LEFT_BITS-1:0] steps_left
);

  localparam int unsigned ROWS = DEPTH / MUX;
  localparam geometry_t GEOMETRY = '{
      mux: MUX,
      rows: ROWS,
      row_twist: ROW_TWIST,
      col_reverse: COL_REVERSE
  };

  // Reference walk, straight from the formulas
  function automatic int unsigned walk_index(input int unsigned step, input logic down,
                                             input logic alternate);
    int unsigned ascending;
    ascending = down ? DEPTH - 1 - step : step;
    if (!alternate) return ascending;
    if (ascending % 2 == 0) return ascending / 2;
    return DEPTH - 1 - (ascending - 1) / 2;
  endfunction

  // Passes as seen at the ports
  logic        armed;
  logic        prep_last_cycle;
  logic        prepared_down;
  walk_e       prepared_walk;
  logic        prepared_complement;
  pair_e       prepared_pair;
  pair_e       run_pair;
  logic        in_pass;
  logic        run_down;
  walk_e       run_walk;
  logic        run_complement;
  int unsigned step;
  int unsigned visits;
  logic        visited             [DEPTH];

  // Step and mode of the op in this cycle
  int unsigned op_step;
  logic        op_down;
  walk_e       op_walk;
  logic        op_complement;
  pair_e       op_pair;
  logic        op_in_pass;
  int unsigned expected_index;
  int unsigned expected_row;
  int unsigned expected_col;
  int unsigned expected_addr;
  logic        addr_in_range;
  logic        new_visit;

  // Neighbour expected for the op in this cycle
  neighbour_t  expected_pair;

  always_comb begin
    op_step        = op_first ? 0 : step;
    op_down        = op_first ? prepared_down : run_down;
    op_walk        = op_first ? prepared_walk : run_walk;
    op_complement  = op_first ? prepared_complement : run_complement;
    op_pair        = op_first ? prepared_pair : run_pair;
    op_in_pass     = op_first || in_pass;

    expected_index = walk_index((op_step < DEPTH) ? op_step : 0, op_down, op_complement);
    if (op_walk == WALK_FAST_COL) begin
      expected_row = expected_index / MUX;
      expected_col = expected_index % MUX;
    end else begin
      expected_row = expected_index % ROWS;
      expected_col = expected_index / ROWS;
    end
    expected_addr = scramble(GEOMETRY, expected_row * MUX + expected_col);
    expected_pair = neighbour_at(GEOMETRY, op_pair, expected_row, expected_col);

    addr_in_range = (int'(addr) < int'(DEPTH));
    new_visit     = addr_in_range && (op_first || !visited[addr_in_range?int'(addr) : 0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed               <= 1'b0;
      prep_last_cycle     <= 1'b0;
      prepared_down       <= 1'b0;
      prepared_walk       <= WALK_FAST_COL;
      prepared_complement <= 1'b0;
      prepared_pair       <= PAIR_OFF;
      run_pair            <= PAIR_OFF;
      in_pass             <= 1'b0;
      run_down            <= 1'b0;
      run_walk            <= WALK_FAST_COL;
      run_complement      <= 1'b0;
      step                <= 0;
      visits              <= 0;
    end else begin
      prep_last_cycle <= prep;

      if (prep) begin
        armed               <= 1'b1;
        prepared_down       <= (prep_order == ORDER_DOWN);
        prepared_walk       <= prep_walk;
        prepared_complement <= prep_complement;
        prepared_pair       <= prep_pair;
      end

      if (op_valid && op_in_pass) begin
        if (op_first) begin
          armed          <= prep;
          in_pass        <= 1'b1;
          run_down       <= prepared_down;
          run_walk       <= prepared_walk;
          run_complement <= prepared_complement;
          run_pair       <= prepared_pair;
        end
        step   <= (op_last && op_step < DEPTH) ? op_step + 1 : op_step;
        visits <= (op_first ? 0 : visits) + ((op_last && active) ? 1 : 0);
      end
    end
  end

  // Visited map, cleared at each first op
  always_ff @(posedge clk) begin
    if (op_valid && op_first) begin
      for (int unsigned a = 0; a < DEPTH; a++) visited[a] <= 1'b0;
    end
    if (op_valid && op_last && active && addr_in_range) visited[int'(addr)] <= 1'b1;
  end

  // Addresses of the last whole up pass, for the down pass of the same walk
  int unsigned up_recording        [DEPTH];
  int unsigned up_reference        [DEPTH];
  logic        reference_valid;
  walk_e       reference_walk;
  logic        reference_complement;
  logic        reverse_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_valid      <= 1'b0;
      reference_walk       <= WALK_FAST_COL;
      reference_complement <= 1'b0;
    end else if (op_valid && op_last && active && !op_down && op_step < DEPTH) begin
      up_recording[op_step] <= int'(addr);
      if (op_step == DEPTH - 1) begin
        for (int unsigned s = 0; s + 1 < DEPTH; s++) up_reference[s] <= up_recording[s];
        up_reference[DEPTH-1] <= int'(addr);
        reference_valid      <= 1'b1;
        reference_walk       <= op_walk;
        reference_complement <= op_complement;
      end
    end
  end

  assign reverse_due = op_valid && active && op_down && op_step < DEPTH && reference_valid
      && op_walk == reference_walk && op_complement == reference_complement;

  // Caller's side: prep at least two cycles ahead of the first op it sets up
  a_prep_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op_first |-> armed && !prep
      && !prep_last_cycle);

  // Steps of the pass
  a_steps_left_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(steps_left) < int'(DEPTH));

  a_idle_before_pass :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op_in_pass |-> !active);

  a_active_for_depth_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_in_pass |-> active == (op_step < DEPTH));

  // Order, scramble and single visits
  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && active |-> int'(row) == int'(expected_row) && int'(col) == int'(expected_col));

  a_scramble :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && active |-> int'(addr) == int'(expected_addr));

  a_visit_once :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && active |-> new_visit);

  a_visit_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && in_pass && !op_first && !active |-> visits == DEPTH);

  a_down_reverses_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      reverse_due |-> int'(addr) == up_reference[DEPTH-1-op_step]);

  // Neighbour: inside the array, apart from the cell, and at the pass's relation
  a_pair_needs_active :
  assert property (@(posedge clk) disable iff (!rst_n) pair_valid |-> active);

  a_pair_in_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> int'(pair_row) < int'(ROWS) && int'(pair_col) < int'(MUX)
      && int'(pair_addr) < int'(DEPTH));

  a_pair_scramble :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid |-> int'(pair_addr) == int'(scramble(GEOMETRY, pair_row * MUX + pair_col))
      && pair_addr != addr);

  a_pair_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && active |-> pair_valid == expected_pair.exists);

  a_pair_relation :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && pair_valid |-> int'(pair_row) == int'(expected_pair.row)
      && int'(pair_col) == int'(expected_pair.col));

  // Modes seen
  c_down_reverse_checked :
  cover property (@(posedge clk) disable iff (!rst_n) reverse_due && op_last && op_step == DEPTH - 1);
  c_down_complement_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_last && active && run_down && run_complement && op_step == DEPTH - 1);
  c_pair_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_valid && active && op_pair != PAIR_OFF && !pair_valid);
  c_up_fast_row_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_last && active && !run_down && run_walk == WALK_FAST_ROW
      && op_step == DEPTH - 1);

endmodule

bind cmb_addr_gen cmb_addr_gen_checker #(
    .DEPTH      (DEPTH),
    .MUX        (MUX),
    .ROW_TWIST  (ROW_TWIST),
    .COL_REVERSE(COL_REVERSE),
    .LEFT_BITS  (LEFT_BITS)
) u_addr_gen_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .prep           (prep),
    .prep_order     (prep_order),
    .prep_walk      (prep_walk),
    .prep_complement(prep_complement),
    .prep_pair      (prep_pair),
    .op_valid       (op_valid),
    .op_first       (op_first),
    .op_last        (op_last),
    .active         (active),
    .addr           (addr),
    .row            (row),
    .col            (col),
    .pair_valid     (pair_valid),
    .pair_addr      (pair_addr),
    .pair_row       (pair_row),
    .pair_col       (pair_col),
    .steps_left     (steps_left)
);
