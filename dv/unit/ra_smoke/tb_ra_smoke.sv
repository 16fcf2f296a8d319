// Directed passes: the chapter's two examples, a faulty spare row, must-repair
// on uncovered bits, retired spares and the repair register's writes
module tb_ra_smoke;
  import cmb_pkg::*;

  logic clk;
  logic rst_n;

  tb_ra_smoke_unit #(
      .TYPE(TYPE_TA)
  ) u_ta (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_ra_smoke_unit #(
      .TYPE(TYPE_SPAD)
  ) u_spad (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_ra_smoke_unit #(
      .TYPE(TYPE_CACHE)
  ) u_cache (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Repair register of a spad
  logic    soft_load;
  repair_t soft_value;
  logic    chain_update;
  repair_t chain_value;
  repair_t value;
  int      reg_errors;

  cmb_repair_reg #(
      .TYPE(TYPE_SPAD)
  ) u_repair_reg (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_load   (soft_load),
      .soft_value  (soft_value),
      .chain_update(chain_update),
      .chain_value (chain_value),
      .value       (value)
  );

  task automatic check_value(input string name, input repair_t expected_value);
    if (value !== expected_value) begin
      $error("%s: repair register %h, expected %h", name, value, expected_value);
      reg_errors++;
    end else begin
      $display("%s: passed", name);
    end
  endtask

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [DATA_W-1:0] bits(input int unsigned a, input int unsigned b = 999,
                                             input int unsigned c = 999);
    logic [DATA_W-1:0] vector;
    vector = '0;
    vector[a] = 1'b1;
    if (b != 999) vector[b] = 1'b1;
    if (c != 999) vector[c] = 1'b1;
    return vector;
  endfunction

  function automatic spare_row_t row_spare(input logic enable, input logic retired,
                                           input int unsigned row);
    return '{retired: retired, enable: enable, row: ROW_W'(row)};
  endfunction

  function automatic spare_col_t col_spare(input logic enable, input logic retired,
                                           input int unsigned io);
    return '{retired: retired, enable: enable, io: IO_W'(io)};
  endfunction

  repair_t live;
  repair_t expected;

  initial begin
    rst_n = 1'b0;
    soft_load = 1'b0;
    soft_value = '0;
    chain_update = 1'b0;
    chain_value = '0;
    reg_errors = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Fresh memory: sub-analyzer 1 (RCRC) wins
    expected = '0;
    expected.rows[0] = row_spare(1, 0, 3);
    expected.rows[1] = row_spare(1, 0, 12);
    expected.cols[0] = col_spare(1, 0, 5);
    u_ta.begin_pass('0);
    u_ta.fail(3, bits(5));
    u_ta.fail(9, bits(5));
    u_ta.fail(12, bits(1, 2, 3));
    u_ta.end_pass("example_fresh", 1, 0, expected);

    // The same with start and finish sharing the cycles of the first and last fails
    u_ta.begin_pass_with_fail('0, 3, bits(5));
    u_ta.fail(9, bits(5));
    u_ta.last_fail(12, bits(1, 2, 3));
    u_ta.end_pass("example_fresh_shared_cycles", 1, 0, expected);

    // Faulty live spare row and column: both retired and replaced
    live = '0;
    live.rows[0] = row_spare(1, 0, 4);
    live.cols[0] = col_spare(1, 0, 6);
    expected = '0;
    expected.rows[0] = row_spare(0, 1, 4);
    expected.rows[1] = row_spare(1, 0, 4);
    expected.cols[0] = col_spare(0, 1, 6);
    expected.cols[1] = col_spare(1, 0, 6);
    u_ta.begin_pass(live);
    u_ta.fail(4, bits(2, 7, 8));
    u_ta.fail(10, bits(6));
    u_ta.end_pass("example_faulty_spares", 1, 0, expected);

    // Re-test without fails
    u_ta.begin_pass(expected);
    u_ta.end_pass("clean_retest", 0, 0, expected);

    // Spad with both spare rows live; spare row 1 stuck at IO 9 in every
    // column select: a spare column on IO 9 covers it
    live = '0;
    live.rows[0] = row_spare(1, 0, 17);
    live.rows[1] = row_spare(1, 0, 300);
    expected = live;
    expected.cols[0] = col_spare(1, 0, 9);
    u_spad.begin_pass(live);
    for (int c = 0; c < 4; c++) u_spad.fail(300, bits(9));
    u_spad.end_pass("faulty_spare_row_by_column", 1, 0, expected);

    // A retired spare row is never allocated again
    live = '0;
    live.rows[0] = row_spare(0, 1, 40);
    live.rows[1] = row_spare(1, 0, 5);
    u_spad.begin_pass(live);
    u_spad.fail(5, bits(1, 2, 3));
    u_spad.end_pass("retired_spare_unrepairable", 0, 1, live);

    live.rows[1] = row_spare(0, 0, 0);
    expected = live;
    expected.rows[1] = row_spare(1, 0, 5);
    u_spad.begin_pass(live);
    u_spad.fail(5, bits(1, 2, 3));
    u_spad.end_pass("retired_spare_skipped", 1, 0, expected);

    // Cache: IO 10 fails in every word, IO 20 in rows 100 to 105. Counting
    // only uncovered bits, RRRRCC takes rows 0 to 3 and columns 10 and 20.
    expected = '0;
    for (int i = 0; i < 4; i++) expected.rows[i] = row_spare(1, 0, i);
    expected.cols[0] = col_spare(1, 0, 10);
    expected.cols[1] = col_spare(1, 0, 20);
    u_cache.begin_pass('0);
    for (int row = 0; row < 1024; row++) begin
      for (int c = 0; c < 8; c++) begin
        u_cache.fail(row, (row >= 100 && row <= 105) ? bits(10, 20) : bits(10));
      end
    end
    u_cache.end_pass("must_repair_uncovered", 1, 0, expected);

    // Repair register: reset, soft load, merge, both in one cycle
    check_value("repair_reg_reset", '0);
    soft_value = '0;
    soft_value.rows[0] = row_spare(1, 0, 33);
    soft_value.rows[1] = row_spare(1, 1, 44);
    soft_value.rows[2] = row_spare(1, 0, 55);
    soft_value.cols[1] = col_spare(1, 0, 7);
    soft_load = 1'b1;
    @(negedge clk);
    soft_load = 1'b0;
    expected = '0;
    expected.rows[0] = row_spare(1, 0, 33);
    expected.rows[1] = row_spare(0, 1, 44);
    expected.cols[1] = col_spare(1, 0, 7);
    check_value("repair_reg_soft_load", expected);

    chain_value = '0;
    chain_value.rows[0] = row_spare(0, 0, 99);
    chain_value.rows[1] = row_spare(1, 0, 60);
    chain_value.cols[0] = col_spare(0, 1, 3);
    chain_update = 1'b1;
    @(negedge clk);
    chain_update = 1'b0;
    expected.rows[1] = row_spare(1, 0, 60);
    expected.cols[0] = col_spare(0, 1, 3);
    check_value("repair_reg_merge", expected);

    soft_value = '0;
    soft_value.rows[0] = row_spare(1, 0, 1);
    soft_value.cols[1] = col_spare(1, 0, 2);
    chain_value = '0;
    chain_value.cols[1] = col_spare(1, 0, 8);
    soft_load = 1'b1;
    chain_update = 1'b1;
    @(negedge clk);
    soft_load = 1'b0;
    chain_update = 1'b0;
    expected = '0;
    expected.rows[0] = row_spare(1, 0, 1);
    expected.cols[1] = col_spare(1, 0, 8);
    check_value("repair_reg_soft_and_merge", expected);

    if (u_ta.errors + u_spad.errors + u_cache.errors + reg_errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    #5ms;
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
