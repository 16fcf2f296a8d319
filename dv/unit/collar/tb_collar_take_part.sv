// Collar take-part decision, driven directly: a pass the collar sits out must
// reach no macro pin, a pass it takes part in must reach every address
module tb_collar_take_part;
  import cmb_pkg::*;

  // Test type tb: 40 x 8, no write mask, ceil(log2 8) = 3 levels
  localparam int unsigned TYPE = TYPE_TB;
  localparam int unsigned DEPTH = MEM_TYPES[TYPE].depth;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned WATCHDOG = 20000;

  logic clk;
  logic rst_n;
  logic test_mode;
  int   errors;
  int   writes;
  int   cycles;

  cmb_op_if  op_bus ();
  cmb_mem_if func_bus ();
  cmb_mem_if mem_bus ();
  cmb_fail_if fail_bus ();

  cmb_collar #(
    .TYPE(TYPE)
  ) u_collar (
    .clk      (clk),
    .rst_n    (rst_n),
    .op       (op_bus.collar),
    .func     (func_bus.slave),
    .mem      (mem_bus.master),
    .fail        (fail_bus.collar),
    .test_mode   (test_mode),
    .chain_update(1'b0),
    .chain_value ('0),
    .repair_value()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Functional side idle, macro answers zeros
  assign func_bus.rd_en      = 1'b0;
  assign func_bus.rd_addr    = '0;
  assign func_bus.wr_en      = 1'b0;
  assign func_bus.wr_addr    = '0;
  assign func_bus.wr_data    = '0;
  assign func_bus.wr_mask    = '0;
  assign func_bus.rep_row_en = '0;
  assign func_bus.rep_row    = '0;
  assign func_bus.rep_col_en = '0;
  assign func_bus.rep_col_io = '0;
  assign mem_bus.rd_data     = '0;

  always @(posedge clk) begin
    if (mem_bus.wr_en) writes++;
    cycles++;
    if (cycles > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
  end

  // One pass of one write per address after its descriptor
  task automatic run_pass(input desc_t desc);
    op_word_t word;
    @(posedge clk);
    op_bus.desc       <= desc;
    op_bus.desc_valid <= 1'b1;
    @(posedge clk);
    op_bus.desc_valid <= 1'b0;
    repeat (3) @(posedge clk);
    for (int step = 0; step < DEPTH; step++) begin
      word       = '0;
      word.valid = 1'b1;
      word.first = (step == 0);
      word.last  = 1'b1;
      word.write = 1'b1;
      word.src   = SRC_D;
      op_bus.op <= word;
      @(posedge clk);
    end
    op_bus.op <= '0;
    repeat (12) @(posedge clk);
  endtask

  task automatic expect_writes(input string what, input int expected);
    if (writes != expected) begin
      $error("%s: %0d macro writes, expected %0d", what, writes, expected);
      errors++;
    end
    writes = 0;
  endtask

  initial begin
    desc_t desc;
    errors = 0;
    writes = 0;
    cycles = 0;
    rst_n = 1'b1;
    op_bus.op         = '0;
    op_bus.desc       = '0;
    op_bus.desc_valid = 1'b0;
    op_bus.test_en    = 1'b0;
    op_bus.session    = '0;
    op_bus.clear      = 1'b0;
    op_bus.aborting    = 1'b0;
    op_bus.repair_mode = 1'b0;
    op_bus.max_passes  = '0;
    fail_bus.diag_mode = DIAG_GONOGO;
    fail_bus.pop       = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    op_bus.test_en <= 1'b1;
    repeat (4) @(posedge clk);

    // Loop iteration at the collar's own count: sits out
    desc           = '0;
    desc.in_loop   = 1'b1;
    desc.loop_mode = LOOP_LOG2B;
    desc.iteration = ITER_W'(LEVELS);
    run_pass(desc);
    expect_writes("iteration at own count", 0);

    // Last iteration below the count: takes part
    desc.iteration = ITER_W'(LEVELS - 1);
    run_pass(desc);
    expect_writes("iteration below own count", DEPTH);

    // Masked element on a type without a write mask: sits out
    desc              = '0;
    desc.has_mask     = 1'b1;
    desc.mask_pattern = 4'b0101;
    run_pass(desc);
    expect_writes("masked element without a write mask", 0);

    // Restricted intra-word class on an adjacent type: takes part
    desc       = '0;
    desc.intra = INTRA_RESTRICTED;
    run_pass(desc);
    expect_writes("restricted class on an adjacent type", DEPTH);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
