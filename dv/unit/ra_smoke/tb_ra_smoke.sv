// Directed passes: the chapter's two examples, a faulty spare row, must-repair
// on uncovered bits and retired spares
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

    if (u_ta.errors + u_spad.errors + u_cache.errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  initial begin
    #5ms;
    $error("TEST FAILED: watchdog");
    $finish;
  end

endmodule
