// Collar take-part decision, driven directly: a pass the collar sits out must
// reach no macro pin, a pass it takes part in must reach every address
module tb_collar_take_part;
  import cmb_pkg::*;

  // Test type tb: 40 x 8, no write mask, ceil(log2 8) = 3 levels
  localparam int unsigned TYPE = TYPE_TB;
  localparam int unsigned DEPTH = MEM_TYPES[TYPE].depth;
  localparam int unsigned LEVELS = 3;

  // ROM test type ra: 48 x 24, beside it on the same op stream
  localparam int unsigned ROM_TYPE = TYPE_RA;
  localparam int unsigned ROM_DEPTH = MEM_TYPES[ROM_TYPE].depth;

  localparam int unsigned WATCHDOG = 40000;

  logic clk;
  logic rst_n;
  logic test_mode;
  logic rom_test_mode;
  int   errors;
  int   writes;
  int   reads;
  int   rom_reads;
  int   rom_writes;
  int   cycles;

  cmb_op_if   op_bus ();
  cmb_mem_if  func_bus ();
  cmb_mem_if  mem_bus ();
  cmb_fail_if fail_bus ();

  cmb_op_if   rom_op_bus ();
  cmb_mem_if  rom_func_bus ();
  cmb_mem_if  rom_mem_bus ();
  cmb_fail_if rom_fail_bus ();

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
    .mem_req     (),
    .mem_grant   (1'b0),
    .chain_update(1'b0),
    .chain_value ('0),
    .repair_value()
  );

  cmb_rom_collar #(
    .TYPE  (ROM_TYPE),
    .GOLDEN('0)
  ) u_rom_collar (
    .clk         (clk),
    .rst_n       (rst_n),
    .op          (rom_op_bus.collar),
    .func        (rom_func_bus.slave),
    .mem         (rom_mem_bus.master),
    .fail        (rom_fail_bus.collar),
    .test_mode   (rom_test_mode),
    .mem_req     (),
    .mem_grant   (1'b0),
    .chain_update(1'b0),
    .chain_value ('0),
    .repair_value()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Functional side idle, macros answer zeros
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

  assign rom_func_bus.rd_en      = 1'b0;
  assign rom_func_bus.rd_addr    = '0;
  assign rom_func_bus.wr_en      = 1'b0;
  assign rom_func_bus.wr_addr    = '0;
  assign rom_func_bus.wr_data    = '0;
  assign rom_func_bus.wr_mask    = '0;
  assign rom_func_bus.rep_row_en = '0;
  assign rom_func_bus.rep_row    = '0;
  assign rom_func_bus.rep_col_en = '0;
  assign rom_func_bus.rep_col_io = '0;
  assign rom_mem_bus.rd_data     = '0;

  // Both collars see the same op stream
  assign rom_op_bus.op          = op_bus.op;
  assign rom_op_bus.desc        = op_bus.desc;
  assign rom_op_bus.desc_valid  = op_bus.desc_valid;
  assign rom_op_bus.test_en     = op_bus.test_en;
  assign rom_op_bus.session     = op_bus.session;
  assign rom_op_bus.clear       = op_bus.clear;
  assign rom_op_bus.aborting    = op_bus.aborting;
  assign rom_op_bus.repair_mode = op_bus.repair_mode;
  assign rom_op_bus.max_passes  = op_bus.max_passes;
  assign rom_op_bus.golden      = 1'b0;
  assign rom_op_bus.transparent  = 1'b0;
  assign rom_op_bus.infield      = 1'b0;
  assign rom_op_bus.grant_expire = 1'b0;
  assign op_bus.transparent      = 1'b0;
  assign op_bus.infield          = 1'b0;
  assign op_bus.grant_expire     = 1'b0;

  // The pins hold whatever the flops power up with until the first edge in reset
  always @(posedge clk) begin
    if (rst_n && mem_bus.wr_en) writes++;
    if (rst_n && test_mode && mem_bus.rd_en) reads++;
    if (rst_n && rom_mem_bus.wr_en) rom_writes++;
    if (rst_n && rom_test_mode && rom_mem_bus.rd_en) rom_reads++;
    cycles++;
    if (cycles > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
  end

  // One pass of one op per address after its descriptor, over the deeper of the two collars
  task automatic run_pass(input desc_t desc, input logic write);
    op_word_t word;
    @(posedge clk);
    op_bus.desc       <= desc;
    op_bus.desc_valid <= 1'b1;
    @(posedge clk);
    op_bus.desc_valid <= 1'b0;
    repeat (3) @(posedge clk);
    for (int step = 0; step < ROM_DEPTH; step++) begin
      word       = '0;
      word.valid = 1'b1;
      word.first = (step == 0);
      word.last  = 1'b1;
      word.write = write;
      word.src   = SRC_D;
      op_bus.op <= word;
      @(posedge clk);
    end
    op_bus.op <= '0;
    repeat (12) @(posedge clk);
  endtask

  task automatic expect_ops(input string what, input int sram_writes, input int sram_reads,
                            input int rom_expected);
    if (writes != sram_writes || reads != sram_reads) begin
      $error("%s: SRAM collar made %0d writes and %0d reads, expected %0d and %0d", what, writes,
             reads, sram_writes, sram_reads);
      errors++;
    end
    if (rom_reads != rom_expected || rom_writes != 0) begin
      $error("%s: ROM collar made %0d reads and %0d writes, expected %0d reads", what, rom_reads,
             rom_writes, rom_expected);
      errors++;
    end
    writes = 0;
    reads = 0;
    rom_reads = 0;
    rom_writes = 0;
  endtask

  initial begin
    desc_t desc;
    errors = 0;
    writes = 0;
    reads = 0;
    rom_reads = 0;
    rom_writes = 0;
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
    rom_fail_bus.diag_mode = DIAG_GONOGO;
    rom_fail_bus.pop       = 1'b0;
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
    run_pass(desc, 1'b1);
    expect_ops("iteration at own count", 0, 0, 0);

    // Last iteration below the count: takes part
    desc.iteration = ITER_W'(LEVELS - 1);
    run_pass(desc, 1'b1);
    expect_ops("iteration below own count", DEPTH, 0, 0);

    // Masked element on a type without a write mask: sits out
    desc              = '0;
    desc.has_mask     = 1'b1;
    desc.mask_pattern = 4'b0101;
    run_pass(desc, 1'b1);
    expect_ops("masked element without a write mask", 0, 0, 0);

    // Restricted intra-word class on an adjacent type: takes part
    desc       = '0;
    desc.intra = INTRA_RESTRICTED;
    run_pass(desc, 1'b1);
    expect_ops("restricted class on an adjacent type", DEPTH, 0, 0);

    // Plain read element: the SRAM takes part, the ROM sits out
    desc = '0;
    run_pass(desc, 1'b0);
    expect_ops("read element without the signature flag", 0, DEPTH, 0);

    // Signature element: only the ROM takes part
    desc           = '0;
    desc.signature = 1'b1;
    run_pass(desc, 1'b0);
    expect_ops("signature element", 0, 0, ROM_DEPTH);

    // Signature element in a class that skips adjacent types: the ROM still takes part
    desc              = '0;
    desc.signature    = 1'b1;
    desc.intra        = INTRA_RESTRICTED;
    desc.intra_invert = 1'b1;
    run_pass(desc, 1'b0);
    expect_ops("signature element with an inverted class", 0, 0, ROM_DEPTH);

    // Signature element in a loop, at and below the ROM's own count of 2
    desc            = '0;
    desc.signature  = 1'b1;
    desc.in_loop    = 1'b1;
    desc.loop_mode  = LOOP_FIXED;
    desc.loop_count = 8'd2;
    desc.iteration  = ITER_W'(2);
    run_pass(desc, 1'b0);
    expect_ops("signature iteration at own count", 0, 0, 0);

    desc.iteration = ITER_W'(1);
    run_pass(desc, 1'b0);
    expect_ops("signature iteration below own count", 0, 0, ROM_DEPTH);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
