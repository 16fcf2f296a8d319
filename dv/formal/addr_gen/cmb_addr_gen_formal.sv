// Proof harness: one generator on free passes, and an up and a down generator in step
module cmb_addr_gen_formal
  import cmb_pkg::*;
#(
    parameter int unsigned DEPTH = 6,
    parameter int unsigned MUX = 2,
    parameter int unsigned ROW_TWIST = 0,
    parameter int unsigned COL_REVERSE = 0
) (
    input logic   clk,
    input logic   reset_request,
    input logic   prep,
    input order_e prep_order,
    input walk_e  prep_walk,
    input logic   prep_complement,
    input pair_e  prep_pair,
    input logic   op_valid,
    input logic   op_first,
    input logic   op_last
);

  localparam int unsigned ROWS = DEPTH / MUX;
  localparam int unsigned MUX_BITS = $clog2(MUX);
  localparam int unsigned STEP_BITS = $clog2(DEPTH + 1);
  localparam logic [DEPTH-1:0] ALL_VISITED = '1;

  // Reset in the first cycle, and wherever the environment asks
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // Reference walk as constant tables, indexed by {down, complement, walk} and step
  function automatic int unsigned walk_index(input int unsigned step, input int unsigned mode);
    int unsigned ascending;
    ascending = ((mode & 4) != 0) ? DEPTH - 1 - step : step;
    if ((mode & 2) == 0) return ascending;
    if (ascending % 2 == 0) return ascending / 2;
    return DEPTH - 1 - (ascending - 1) / 2;
  endfunction

  function automatic int unsigned reference_row(input int unsigned step, input int unsigned mode);
    int unsigned index;
    index = walk_index(step, mode);
    return ((mode & 1) == 0) ? index / MUX : index % ROWS;
  endfunction

  function automatic int unsigned reference_col(input int unsigned step, input int unsigned mode);
    int unsigned index;
    index = walk_index(step, mode);
    return ((mode & 1) == 0) ? index % MUX : index / ROWS;
  endfunction

  function automatic int unsigned reference_addr(input int unsigned step, input int unsigned mode);
    int unsigned logical_row;
    int unsigned physical_col;
    int unsigned logical_col;
    logical_row = reference_row(step, mode);
    if (ROW_TWIST != 0 && (logical_row & 2) != 0) logical_row = logical_row ^ 1;
    physical_col = reference_col(step, mode);
    logical_col  = physical_col;
    if (COL_REVERSE != 0) begin
      logical_col = 0;
      for (int unsigned b = 0; b < MUX_BITS; b++) begin
        if (((physical_col >> b) & 1) != 0) logical_col |= 1 << (MUX_BITS - 1 - b);
      end
    end
    return logical_row * MUX + logical_col;
  endfunction

  logic [ ROW_W-1:0] row_table [8][DEPTH];
  logic [ COL_W-1:0] col_table [8][DEPTH];
  logic [ADDR_W-1:0] addr_table[8][DEPTH];

  for (genvar mode = 0; mode < 8; mode++) begin : g_mode
    for (genvar step = 0; step < DEPTH; step++) begin : g_step
      assign row_table[mode][step]  = ROW_W'(reference_row(step, mode));
      assign col_table[mode][step]  = COL_W'(reference_col(step, mode));
      assign addr_table[mode][step] = ADDR_W'(reference_addr(step, mode));
    end
  end

  // Caller's side: prep at least two cycles ahead of the first op it sets up
  logic armed;
  logic prep_last_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed           <= 1'b0;
      prep_last_cycle <= 1'b0;
    end else begin
      prep_last_cycle <= prep;
      if (prep) armed <= 1'b1;
      else if (op_valid && op_first) armed <= 1'b0;
    end
  end

  always_comb begin
    if (op_valid && op_first) assume (armed && !prep && !prep_last_cycle);
  end

  // Generator on free passes
  logic              active;
  logic [ADDR_W-1:0] addr;
  logic [ ROW_W-1:0] row;
  logic [ COL_W-1:0] col;
  logic              pair_valid;
  logic [ADDR_W-1:0] pair_addr;
  logic [ ROW_W-1:0] pair_row;
  logic [ COL_W-1:0] pair_col;

  cmb_addr_gen #(
      .DEPTH      (DEPTH),
      .MUX        (MUX),
      .ROW_TWIST  (ROW_TWIST),
      .COL_REVERSE(COL_REVERSE)
  ) u_dut (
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
      .pair_col       (pair_col)
  );

  // Pass state at the ports
  logic  [          2:0] prepared_mode;
  logic  [          2:0] run_mode;
  logic                  in_pass;
  logic  [STEP_BITS-1:0] step;
  logic  [    DEPTH-1:0] visited;
  logic  [          2:0] op_mode;
  logic  [STEP_BITS-1:0] op_step;
  logic                  op_in_pass;
  logic                  step_in_range;
  logic  [    DEPTH-1:0] op_visited;
  logic                  addr_in_range;
  pair_e                 prepared_pair;
  pair_e                 run_pair;
  pair_e                 op_pair;

  assign op_mode       = op_first ? prepared_mode : run_mode;
  assign op_pair       = op_first ? prepared_pair : run_pair;
  assign op_step       = op_first ? '0 : step;
  assign op_in_pass    = op_first || in_pass;
  assign op_visited    = op_first ? '0 : visited;
  assign step_in_range = (int'(op_step) < int'(DEPTH));
  assign addr_in_range = (int'(addr) < int'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prepared_mode <= '0;
      run_mode      <= '0;
      prepared_pair <= PAIR_OFF;
      run_pair      <= PAIR_OFF;
      in_pass       <= 1'b0;
      step          <= '0;
      visited       <= '0;
    end else begin
      if (prep) prepared_mode <= {prep_order == ORDER_DOWN, prep_complement, prep_walk};
      if (prep) prepared_pair <= prep_pair;
      if (op_valid && op_in_pass) begin
        run_mode <= op_mode;
        run_pair <= op_pair;
        in_pass  <= 1'b1;
        step     <= (op_last && step_in_range) ? op_step + 1'b1 : op_step;
        visited  <= op_visited;
        if (op_last && active && addr_in_range) visited <= op_visited | (DEPTH'(1) << addr);
      end
    end
  end

  // Walk order, scramble, single visits and the end of the pass
  always_comb begin
    if (rst_n && op_valid) begin
      a_idle_before_pass : assert (op_in_pass || !active);
      a_active_for_depth_steps : assert (!op_in_pass || active == step_in_range);
      if (op_in_pass && step_in_range) begin
        a_walk_order :
        assert (row == row_table[op_mode][op_step] && col == col_table[op_mode][op_step]);
        a_scramble : assert (addr == addr_table[op_mode][op_step]);
      end
      if (active) begin
        a_visit_once : assert (addr_in_range && !op_visited[addr_in_range?addr : '0]);
      end
      if (op_in_pass && !active) begin
        a_visit_all : assert (op_visited == ALL_VISITED);
      end
    end
  end

  // Neighbour at the pass's relation, from the reference cell of the step
  logic [ROW_W-1:0] cell_row;
  logic [COL_W-1:0] cell_col;
  logic             expected_exists;
  logic [ROW_W-1:0] expected_row;
  logic [COL_W-1:0] expected_col;

  assign cell_row = row_table[op_mode][step_in_range?op_step : '0];
  assign cell_col = col_table[op_mode][step_in_range?op_step : '0];

  always_comb begin
    expected_row    = cell_row;
    expected_col    = cell_col;
    expected_exists = 1'b0;
    case (op_pair)
      PAIR_COL_NEXT: begin
        expected_col    = cell_col + 1'b1;
        expected_exists = (int'(cell_col) + 1 < int'(MUX));
      end
      PAIR_COL_PREV: begin
        expected_col    = cell_col - 1'b1;
        expected_exists = (cell_col != '0);
      end
      PAIR_ROW_NEXT: begin
        expected_row    = cell_row + 1'b1;
        expected_exists = (int'(cell_row) + 1 < int'(ROWS));
      end
      PAIR_ROW_PREV: begin
        expected_row    = cell_row - 1'b1;
        expected_exists = (cell_row != '0);
      end
      default: ;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      a_pair_in_array :
      assert (!pair_valid || (active && int'(pair_row) < int'(ROWS) && int'(pair_col) < int'(MUX)
          && int'(pair_addr) < int'(DEPTH) && pair_addr != addr));
      if (op_valid && op_in_pass && step_in_range) begin
        a_pair_exists : assert (pair_valid == expected_exists);
        if (expected_exists) begin
          a_pair_relation : assert (pair_row == expected_row && pair_col == expected_col);
        end
      end
    end
  end

  // Up and down generators on the same passes
  logic              up_active;
  logic [ADDR_W-1:0] up_addr;
  logic [ ROW_W-1:0] up_row;
  logic [ COL_W-1:0] up_col;
  logic              down_active;
  logic [ADDR_W-1:0] down_addr;
  logic [ ROW_W-1:0] down_row;
  logic [ COL_W-1:0] down_col;

  cmb_addr_gen #(
      .DEPTH      (DEPTH),
      .MUX        (MUX),
      .ROW_TWIST  (ROW_TWIST),
      .COL_REVERSE(COL_REVERSE)
  ) u_up (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep           (prep),
      .prep_order     (ORDER_UP),
      .prep_walk      (prep_walk),
      .prep_complement(prep_complement),
      .prep_pair      (PAIR_OFF),
      .op_valid       (op_valid),
      .op_first       (op_first),
      .op_last        (op_last),
      .active         (up_active),
      .addr           (up_addr),
      .row            (up_row),
      .col            (up_col),
      .pair_valid     (),
      .pair_addr      (),
      .pair_row       (),
      .pair_col       ()
  );

  cmb_addr_gen #(
      .DEPTH      (DEPTH),
      .MUX        (MUX),
      .ROW_TWIST  (ROW_TWIST),
      .COL_REVERSE(COL_REVERSE)
  ) u_down (
      .clk            (clk),
      .rst_n          (rst_n),
      .prep           (prep),
      .prep_order     (ORDER_DOWN),
      .prep_walk      (prep_walk),
      .prep_complement(prep_complement),
      .prep_pair      (PAIR_OFF),
      .op_valid       (op_valid),
      .op_first       (op_first),
      .op_last        (op_last),
      .active         (down_active),
      .addr           (down_addr),
      .row            (down_row),
      .col            (down_col),
      .pair_valid     (),
      .pair_addr      (),
      .pair_row       (),
      .pair_col       ()
  );

  // Address sequences of the current pass; complete once its last step is done
  logic [DEPTH-1:0][ADDR_W-1:0] up_sequence;
  logic [DEPTH-1:0][ADDR_W-1:0] down_sequence;
  logic                         complete;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete      <= 1'b0;
      up_sequence   <= '0;
      down_sequence <= '0;
    end else if (op_valid && op_in_pass) begin
      if (op_first) complete <= 1'b0;
      if (op_last && step_in_range) begin
        up_sequence[op_step[STEP_BITS-1:0]]   <= up_addr;
        down_sequence[op_step[STEP_BITS-1:0]] <= down_addr;
        if (int'(op_step) == int'(DEPTH) - 1) complete <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < DEPTH; s++) begin : g_reverse
    always_comb begin
      if (rst_n && complete) begin
        a_down_reverses_up : assert (down_sequence[s] == up_sequence[DEPTH-1-s]);
      end
    end
  end

  always_comb begin
    if (rst_n && op_valid) begin
      a_pair_active : assert (up_active == down_active);
    end
  end

  // Reachability of a whole pass in each order
  always_comb begin
    if (rst_n) begin
      c_complete_down : cover (complete && run_mode[2] && run_mode[1]);
      c_complete_up : cover (complete && !run_mode[2] && run_mode[1]);
    end
  end

endmodule
