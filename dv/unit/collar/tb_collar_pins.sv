// Unused bits at the macro pins in test mode: SRAM collars of several shapes and a ROM collar
// run a read-only pass first, then writes, and every bit above a memory's own width must be 0
module tb_collar_pins;
  import cmb_pkg::*;

  // ta (64 x 16), tb (no write mask, L = 3), te (two-port), ea (ECC), rf (the full 256 bits)
  localparam int unsigned NUM_SRAMS = 5;
  localparam int unsigned SRAM_TYPES[NUM_SRAMS] = '{TYPE_TA, TYPE_TB, TYPE_TE, TYPE_EA, TYPE_RF};
  localparam int unsigned ROM_TYPE = TYPE_RA;
  localparam int unsigned STEPS = 256;
  localparam int unsigned WATCHDOG = 20000;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  // Op stream, the same for every collar
  op_word_t    op_word;
  desc_t       desc;
  logic        desc_valid;
  logic        test_en;

  int unsigned bad          [NUM_SRAMS+1];
  int unsigned test_cycles  [NUM_SRAMS+1];
  int unsigned writes       [NUM_SRAMS+1];
  int unsigned before_write [NUM_SRAMS+1];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Bits that a memory leaves unused in a field of the given width
  function automatic logic [DATA_W-1:0] above(input int unsigned used);
    return (used >= DATA_W) ? '0 : ~((DATA_W'(1) << used) - DATA_W'(1));
  endfunction

  function automatic int unsigned address_bits(input int unsigned depth);
    return $clog2(depth);
  endfunction

  for (genvar i = 0; i < NUM_SRAMS; i++) begin : g_sram
    localparam int unsigned TYPE = SRAM_TYPES[i];
    localparam mem_type_t MT = MEM_TYPES[TYPE];

    logic test_mode;

    cmb_op_if op_bus ();
    cmb_mem_if func_bus ();
    cmb_mem_if mem_bus ();
    cmb_fail_if fail_bus ();

    cmb_collar #(
        .TYPE(TYPE)
    ) u_collar (
        .clk         (clk),
        .rst_n       (rst_n),
        .op          (op_bus.collar),
        .func        (func_bus.slave),
        .mem         (mem_bus.master),
        .fail        (fail_bus.collar),
        .test_mode   (test_mode),
        .mem_req     (),
        .mem_grant   (1'b0),
        .chain_update(1'b0),
        .chain_value ('0),
        .repair_value()
    );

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
    assign fail_bus.diag_mode  = DIAG_GONOGO;
    assign fail_bus.pop        = fail_bus.valid;

    assign op_bus.op           = op_word;
    assign op_bus.desc         = desc;
    assign op_bus.desc_valid   = desc_valid;
    assign op_bus.test_en      = test_en;
    assign op_bus.session      = '0;
    assign op_bus.clear        = 1'b0;
    assign op_bus.aborting     = 1'b0;
    assign op_bus.repair_mode  = 1'b0;
    assign op_bus.max_passes   = '0;
    assign op_bus.golden       = 1'b0;
    assign op_bus.transparent  = 1'b0;
    assign op_bus.infield      = 1'b0;
    assign op_bus.grant_expire = 1'b0;

    // Every field at the pins in each test-mode cycle, X counting as nonzero
    always @(posedge clk) begin
      logic [DATA_W-1:0] data_high;
      logic [MASK_W-1:0] mask_high;
      logic [ADDR_W-1:0] addr_high;
      logic              repair_unused;
      if (!rst_n) begin
        bad[i]          = 0;
        test_cycles[i]  = 0;
        writes[i]       = 0;
        before_write[i] = 0;
      end else if (test_mode) begin
        data_high = mem_bus.wr_data & above(MT.width);
        mask_high = mem_bus.wr_mask & MASK_W'(above(MT.mask_bytes));
        addr_high = ADDR_W'(above(address_bits(MT.depth)));
        repair_unused = 1'b0;
        for (int r = MT.spare_rows; r < MAX_SPARE_ROWS; r++) begin
          if (mem_bus.rep_row_en[r] !== 1'b0 || mem_bus.rep_row[r] !== '0) repair_unused = 1'b1;
        end
        for (int c = MT.spare_cols; c < MAX_SPARE_COLS; c++) begin
          if (mem_bus.rep_col_en[c] !== 1'b0 || mem_bus.rep_col_io[c] !== '0) repair_unused = 1'b1;
        end
        test_cycles[i]++;
        if (mem_bus.wr_en === 1'b1) writes[i]++;
        if (writes[i] == 0) before_write[i]++;
        if (data_high !== '0 || mask_high !== '0 || (mem_bus.rd_addr & addr_high) !== '0 ||
            (mem_bus.wr_addr & addr_high) !== '0 || repair_unused ||
            $isunknown({mem_bus.rd_en, mem_bus.wr_en, mem_bus.rd_addr, mem_bus.wr_addr,
                        mem_bus.wr_mask, mem_bus.rep_row_en, mem_bus.rep_row,
                        mem_bus.rep_col_en, mem_bus.rep_col_io})) begin
          if (bad[i] < 4) begin
            $error("type %0d cycle %0d: unused bits set, wr_data %h, wr_mask %h, rd_addr %h, wr_addr %h",
                   TYPE, cycle, data_high, mem_bus.wr_mask, mem_bus.rd_addr, mem_bus.wr_addr);
          end
          bad[i]++;
        end
      end
    end
  end

  // ROM: the write port and the repair port are 0, the read address stays within the depth
  logic rom_test_mode;

  cmb_op_if rom_bus ();
  cmb_mem_if rom_func_bus ();
  cmb_mem_if rom_mem_bus ();
  cmb_fail_if rom_fail_bus ();

  cmb_rom_collar #(
      .TYPE  (ROM_TYPE),
      .GOLDEN('0)
  ) u_rom_collar (
      .clk         (clk),
      .rst_n       (rst_n),
      .op          (rom_bus.collar),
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
  assign rom_fail_bus.diag_mode  = DIAG_GONOGO;
  assign rom_fail_bus.pop        = rom_fail_bus.valid;

  always_comb begin
    rom_bus.desc           = desc;
    rom_bus.desc.signature = 1'b1;
  end

  assign rom_bus.op           = op_word;
  assign rom_bus.desc_valid   = desc_valid;
  assign rom_bus.test_en      = test_en;
  assign rom_bus.session      = '0;
  assign rom_bus.clear        = 1'b0;
  assign rom_bus.aborting     = 1'b0;
  assign rom_bus.repair_mode  = 1'b0;
  assign rom_bus.max_passes   = '0;
  assign rom_bus.golden       = 1'b0;
  assign rom_bus.transparent  = 1'b0;
  assign rom_bus.infield      = 1'b0;
  assign rom_bus.grant_expire = 1'b0;

  always @(posedge clk) begin
    logic [ADDR_W-1:0] addr_high;
    if (!rst_n) begin
      bad[NUM_SRAMS]         = 0;
      test_cycles[NUM_SRAMS] = 0;
    end else if (rom_test_mode) begin
      addr_high = ADDR_W'(above(address_bits(MEM_TYPES[ROM_TYPE].depth)));
      test_cycles[NUM_SRAMS]++;
      if (rom_mem_bus.wr_en !== 1'b0 || rom_mem_bus.wr_addr !== '0 || rom_mem_bus.wr_data !== '0 ||
          rom_mem_bus.wr_mask !== '0 || rom_mem_bus.rep_row_en !== '0 || rom_mem_bus.rep_row !== '0 ||
          rom_mem_bus.rep_col_en !== '0 || rom_mem_bus.rep_col_io !== '0 ||
          (rom_mem_bus.rd_addr & addr_high) !== '0 || $isunknown(rom_mem_bus.rd_en)) begin
        if (bad[NUM_SRAMS] < 4) $error("ROM cycle %0d: write, repair or unused address bits set", cycle);
        bad[NUM_SRAMS]++;
      end
    end
  end

  // One op per step over the deepest collar, after its descriptor
  task automatic run_pass(input desc_t pass, input logic write, input logic mask, input src_e src);
    op_word_t word;
    @(posedge clk);
    desc       <= pass;
    desc_valid <= 1'b1;
    @(posedge clk);
    desc_valid <= 1'b0;
    repeat (3) @(posedge clk);
    for (int step = 0; step < STEPS; step++) begin
      word       = '0;
      word.valid = 1'b1;
      word.first = (step == 0);
      word.lead  = !write;
      word.last  = 1'b1;
      word.write = write;
      word.mask  = mask;
      word.src   = src;
      op_word <= word;
      @(posedge clk);
    end
    op_word <= '0;
    repeat (12) @(posedge clk);
  endtask

  initial begin
    desc_t pass;
    int    errors;

    errors     = 0;
    cycle      = 0;
    rst_n      = 1'b0;
    op_word    = '0;
    desc       = '0;
    desc_valid = 1'b0;
    test_en    = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    test_en <= 1'b1;

    // Read-only pass first, so the write data register has never been loaded
    pass        = '0;
    pass.order  = ORDER_UP;
    pass.bg_set = BG_SOLID;
    run_pass(pass, 1'b0, 1'b0, SRC_D);

    // Plain writes, masked writes on the types with a mask, and a read
    run_pass(pass, 1'b1, 1'b0, SRC_ND);
    pass.has_mask     = 1'b1;
    pass.mask_pattern = 4'b0101;
    run_pass(pass, 1'b1, 1'b1, SRC_D);
    pass.has_mask = 1'b0;
    run_pass(pass, 1'b0, 1'b0, SRC_D);

    test_en <= 1'b0;
    repeat (16) @(posedge clk);

    for (int i = 0; i <= NUM_SRAMS; i++) begin
      $display("collar %0d: %0d test-mode cycles, %0d before the first write, %0d writes, %0d bad",
               i, test_cycles[i], before_write[i], writes[i], bad[i]);
      if (bad[i] != 0) errors++;
      if (test_cycles[i] < 4 * STEPS) begin
        $error("collar %0d: only %0d test-mode cycles", i, test_cycles[i]);
        errors++;
      end
      if (i < NUM_SRAMS && (before_write[i] < STEPS || writes[i] == 0)) begin
        $error("collar %0d: %0d cycles before the first write and %0d writes", i,
               before_write[i], writes[i]);
        errors++;
      end
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
