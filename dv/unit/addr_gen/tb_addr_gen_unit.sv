// One address generator under random passes, checked against a reference walk and neighbour
module tb_addr_gen_unit
  import cmb_pkg::*;
  import cmb_dv_pkg::*;
#(
    parameter string       NAME        = "td",
    parameter int unsigned DEPTH       = 16,
    parameter int unsigned MUX         = 2,
    parameter int unsigned ROW_TWIST   = 0,
    parameter int unsigned COL_REVERSE = 0
) (
    input  logic        clk,
    input  logic        enable,
    input  int unsigned seed,
    input  int unsigned rounds,
    input  logic        pair_cross,
    output logic        done,
    output int unsigned errors,
    output int unsigned checked
);

  int unsigned error_count = 0;
  int unsigned example_errors = 0;
  int unsigned check_count = 0;

  assign errors  = error_count + example_errors;
  assign checked = check_count;

  localparam int unsigned ROWS = DEPTH / MUX;
  localparam geometry_t GEOMETRY = '{
      mux: MUX,
      rows: ROWS,
      row_twist: ROW_TWIST,
      col_reverse: COL_REVERSE
  };
  localparam int unsigned MODES = 12;
  localparam int unsigned RELATIONS = 6;
  localparam int unsigned MAX_REPORTS = 10;

  logic                rst_n;
  logic                prep;
  order_e              prep_order;
  walk_e               prep_walk;
  logic                prep_complement;
  pair_e               prep_pair;
  logic                op_valid;
  logic                op_first;
  logic                op_last;
  logic                active;
  logic   [ADDR_W-1:0] addr;
  logic   [ ROW_W-1:0] row;
  logic   [ COL_W-1:0] col;
  logic                pair_valid;
  logic   [ADDR_W-1:0] pair_addr;
  logic   [ ROW_W-1:0] pair_row;
  logic   [ COL_W-1:0] pair_col;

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

  // Reference walk
  function automatic int unsigned walk_index(input int unsigned step, input logic down,
                                             input logic alternate);
    int unsigned s;
    s = down ? DEPTH - 1 - step : step;
    if (!alternate) return s;
    if (s % 2 == 0) return s / 2;
    return DEPTH - 1 - (s - 1) / 2;
  endfunction

  // Expected values of the op driven this cycle
  logic        expect_op;
  logic        expect_active;
  int unsigned expect_row;
  int unsigned expect_col;
  int unsigned expect_addr;
  int unsigned expect_step;
  logic        expect_pair_valid;
  int unsigned expect_pair_row;
  int unsigned expect_pair_col;
  int unsigned expect_pair_addr;
  pair_e       expect_relation;

  always @(negedge clk) begin
    if (rst_n && op_valid && expect_op && expect_active) begin
      if (pair_valid !== expect_pair_valid ||
          (expect_pair_valid && (int'(pair_row) != expect_pair_row ||
                                 int'(pair_col) != expect_pair_col ||
                                 int'(pair_addr) != expect_pair_addr))) begin
        error_count <= error_count + 1;
        if (error_count < MAX_REPORTS) begin
          $display("TEST FAILED");
          $error("%s step %0d relation %0d: neighbour %b %0d %0d %0d, expected %b %0d %0d %0d",
                 NAME, expect_step, expect_relation, pair_valid, pair_row, pair_col, pair_addr,
                 expect_pair_valid, expect_pair_row, expect_pair_col, expect_pair_addr);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && op_valid && expect_op) begin
      check_count <= check_count + 1;
      if (active !== expect_active ||
          (expect_active && (int'(row) != expect_row || int'(col) != expect_col ||
                             int'(addr) != expect_addr))) begin
        error_count <= error_count + 1;
        if (error_count < MAX_REPORTS) begin
          $display("TEST FAILED");
          $error("%s step %0d: got active %b row %0d col %0d addr %0d, expected %b %0d %0d %0d",
                 NAME, expect_step, active, row, col, addr, expect_active, expect_row, expect_col,
                 expect_addr);
        end
      end
    end
  end

  // Stimulus state
  int unsigned since_prep;
  logic        prep_pending;
  order_e      next_order;
  walk_e       next_walk;
  logic        next_complement;
  pair_e       next_pair;

  task automatic drive_idle(input logic with_prep);
    op_valid  <= 1'b0;
    op_first  <= 1'($urandom_range(0, 1));
    op_last   <= 1'($urandom_range(0, 1));
    expect_op <= 1'b0;
    drive_prep(with_prep);
    @(posedge clk);
  endtask

  task automatic drive_prep(input logic with_prep);
    if (with_prep) begin
      prep            <= 1'b1;
      prep_order      <= next_order;
      prep_walk       <= next_walk;
      prep_complement <= next_complement;
      prep_pair       <= next_pair;
      prep_pending = 1'b0;
      since_prep   = 0;
    end else begin
      prep            <= 1'b0;
      prep_order      <= order_e'($urandom_range(0, 3));
      prep_walk       <= walk_e'($urandom_range(0, 1));
      prep_complement <= 1'($urandom_range(0, 1));
      prep_pair       <= pair_e'($urandom_range(0, 7));
      since_prep = since_prep + 1;
    end
  endtask

  task automatic drive_op(input logic first, input logic last, input logic with_prep,
                          input int unsigned step, input order_e order, input walk_e walk,
                          input logic alternate, input pair_e relation);
    int unsigned index;
    int unsigned r;
    int unsigned c;
    neighbour_t  neighbour;
    op_valid <= 1'b1;
    op_first <= first;
    op_last  <= last;
    drive_prep(with_prep);

    index = walk_index((step < DEPTH) ? step : 0, order == ORDER_DOWN, alternate);
    if (walk == WALK_FAST_COL) begin
      r = index / MUX;
      c = index % MUX;
    end else begin
      r = index % ROWS;
      c = index / ROWS;
    end
    expect_op     <= 1'b1;
    expect_active <= (step < DEPTH);
    expect_row    <= r;
    expect_col    <= c;
    expect_addr   <= scramble(GEOMETRY, r * MUX + c);
    expect_step   <= step;

    neighbour = neighbour_at(GEOMETRY, relation, r, c);
    expect_pair_valid <= neighbour.exists && (step < DEPTH);
    expect_pair_row   <= neighbour.row;
    expect_pair_col   <= neighbour.col;
    expect_pair_addr  <= neighbour.addr;
    expect_relation   <= relation;
    @(posedge clk);
  endtask

  // A plan entry holds the mode in its low digit (base 12) and the relation above it; the last
  // relation number stands for a reserved value
  task automatic choose_next(input int unsigned entry);
    int unsigned mode;
    int unsigned relation;
    mode = entry % MODES;
    relation = entry / MODES;
    next_order = order_e'(mode / 4);
    next_walk = walk_e'(mode % 2);
    next_complement = 1'((mode / 2) % 2);
    next_pair = (relation + 1 < RELATIONS) ? pair_e'(relation) : pair_e'($urandom_range(5, 7));
    prep_pending = 1'b1;
  endtask

  // A context runs each pass for the deepest collar, so some passes run past this depth
  task automatic run_pass(input order_e order, input walk_e walk, input logic alternate,
                          input pair_e relation, input int unsigned next_mode,
                          input logic have_next, input int unsigned reset_step);
    int unsigned extra;
    int unsigned steps;
    int unsigned ops;
    logic        first;
    logic        send;

    extra = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 3);
    steps = DEPTH + extra;
    first = 1'b1;
    if (have_next) choose_next(next_mode);

    for (int unsigned step = 0; step < steps; step++) begin
      ops = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 4) : 1;
      for (int unsigned op = 0; op < ops; op++) begin
        while ($urandom_range(0, 9) == 0) drive_idle(1'b0);
        send = !first && prep_pending &&
            ($urandom_range(0, steps) == 0 || (step == steps - 1 && op == ops - 1));
        drive_op(first, op == ops - 1, send, step, order, walk, alternate, relation);
        first = 1'b0;
      end

      // Reset in mid-pass, then ops in the first cycles after it
      if (step == reset_step) begin
        op_valid  <= 1'b0;
        expect_op <= 1'b0;
        prep      <= 1'b0;
        rst_n     <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        rst_n <= 1'b1;
        for (int unsigned idle_op = 0; idle_op < 3; idle_op++) begin
          drive_op(1'b0, 1'($urandom_range(0, 1)), 1'b0, DEPTH, order, walk, alternate, relation);
        end
        if (have_next) choose_next(next_mode);
        break;
      end
    end
    while (prep_pending && have_next) drive_idle(1'b1);
  endtask

  // The walk examples of the address walk section, for a depth of 1,536
  task automatic check_examples();
    int unsigned up_first  [4];
    int unsigned down_first[4];
    if (DEPTH == 1536) begin
      up_first   = '{0, 1535, 1, 1534};
      down_first = '{768, 767, 769, 766};
      for (int unsigned step = 0; step < 4; step++) begin
        if (walk_index(
                step, 1'b0, 1'b1
            ) != up_first[step] || walk_index(
                step, 1'b1, 1'b1
            ) != down_first[step]) begin
          $display("TEST FAILED");
          $error("%s: reference walk differs from the example at step %0d", NAME, step);
          example_errors++;
        end
      end
      if (walk_index(
              1534, 1'b0, 1'b1
          ) != 767 || walk_index(
              1535, 1'b0, 1'b1
          ) != 768 || walk_index(
              1534, 1'b1, 1'b1
          ) != 1535 || walk_index(
              1535, 1'b1, 1'b1
          ) != 0) begin
        $display("TEST FAILED");
        $error("%s: reference walk differs from the example at its end", NAME);
        example_errors++;
      end
    end
  endtask

  // Passes: every mode once per round, shuffled, and one reset in mid-traffic. The relation of a
  // pass is random, or with pair_cross every mode runs with every relation.
  initial begin
    int unsigned modes[$];
    int unsigned entries;
    int unsigned plan[$];
    int unsigned reset_pass;
    int unsigned reset_step;

    rst_n             = 1'b0;
    prep              = 1'b0;
    prep_order        = ORDER_UP;
    prep_walk         = WALK_FAST_COL;
    prep_complement   = 1'b0;
    prep_pair         = PAIR_OFF;
    next_pair         = PAIR_OFF;
    op_valid          = 1'b0;
    op_first          = 1'b0;
    op_last           = 1'b0;
    expect_op         = 1'b0;
    expect_active     = 1'b0;
    expect_row        = 0;
    expect_col        = 0;
    expect_addr       = 0;
    expect_step       = 0;
    expect_pair_valid = 1'b0;
    expect_pair_row   = 0;
    expect_pair_col   = 0;
    expect_pair_addr  = 0;
    expect_relation   = PAIR_OFF;
    done              = 1'b0;
    since_prep        = 0;
    prep_pending      = 1'b0;

    @(posedge clk);
    if (enable) begin
      void'($urandom(seed));
      check_examples();
      entries = pair_cross ? MODES * RELATIONS : MODES;
      for (int unsigned round = 0; round < rounds; round++) begin
        modes.delete();
        for (int unsigned entry = 0; entry < entries; entry++) begin
          modes.push_back(pair_cross ? entry : entry + MODES * $urandom_range(0, RELATIONS - 1));
        end
        modes.shuffle();
        for (int unsigned entry = 0; entry < entries; entry++) plan.push_back(modes[entry]);
      end
      reset_pass = $urandom_range(1, plan.size() - 1);
      reset_step = $urandom_range(0, DEPTH - 1);

      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);

      // Ops before any pass
      for (int unsigned op = 0; op < 2; op++) begin
        drive_op(1'b0, 1'b1, 1'b0, DEPTH, ORDER_UP, WALK_FAST_COL, 1'b0, PAIR_OFF);
      end

      choose_next(plan[0]);
      drive_idle(1'b1);
      for (int unsigned pass = 0; pass < plan.size(); pass++) begin
        order_e order;
        walk_e  walk;
        logic   alternate;
        pair_e  relation;
        logic   have_next;
        order     = next_order;
        walk      = next_walk;
        alternate = next_complement;
        relation  = next_pair;
        have_next = (pass + 1 < plan.size());
        while (since_prep < 1) drive_idle(1'b0);
        run_pass(order, walk, alternate, relation, have_next ? plan[pass+1] : 0, have_next,
                 (pass == reset_pass) ? reset_step : DEPTH + 8);
      end
      drive_idle(1'b0);
      drive_idle(1'b0);
    end
    done = 1'b1;
  end

endmodule
