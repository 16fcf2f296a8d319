// Register block testbench: cmb_regs on APB, with stubs for the scheduler, the
// readback buses, the log and the fuse controller
module tb_regs;
  timeunit 1ns;
  timeprecision 1ps;

  import cmb_pkg::*;
  import cmb_cfg_pkg::*;
  import cmb_regs_pkg::*;

  localparam realtime CLK_HALF = 1.1765;
  localparam int unsigned UNIT = 65536;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned RUN_CYCLES = 20;

  localparam logic [REG_ADDR_W-1:0] A_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] A_CTRL = 12'h004;
  localparam logic [REG_ADDR_W-1:0] A_STATUS = 12'h008;
  localparam logic [REG_ADDR_W-1:0] A_ERROR = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] A_MODE = 12'h010;
  localparam logic [REG_ADDR_W-1:0] A_BUDGET = 12'h014;
  localparam logic [REG_ADDR_W-1:0] A_IRQ_EN = 12'h01C;
  localparam logic [REG_ADDR_W-1:0] A_IRQ_STATUS = 12'h020;
  localparam logic [REG_ADDR_W-1:0] A_PERIOD = 12'h034;
  localparam logic [REG_ADDR_W-1:0] A_TIMER_RUNS = 12'h038;
  localparam logic [REG_ADDR_W-1:0] A_TIMER_OVERRUNS = 12'h03C;
  localparam logic [REG_ADDR_W-1:0] A_LOG_STATUS = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] A_GRANT_TIMEOUT = 12'h074;
  localparam logic [REG_ADDR_W-1:0] A_GRANT_ERRS = 12'h078;
  localparam logic [REG_ADDR_W-1:0] A_RESULT_SEL = 12'h080;
  localparam logic [REG_ADDR_W-1:0] A_RESULT_STATUS = 12'h084;
  localparam logic [REG_ADDR_W-1:0] A_RESULT_COL = 12'h090;
  localparam logic [REG_ADDR_W-1:0] A_RESULT_ECC0 = 12'h094;
  localparam logic [REG_ADDR_W-1:0] A_RESULT_ECC1 = 12'h098;
  localparam logic [REG_ADDR_W-1:0] A_UNMAPPED = 12'h09C;

  localparam logic [REG_DATA_W-1:0] START = 32'h01;
  localparam logic [REG_DATA_W-1:0] ABORT = 32'h02;
  localparam logic [REG_DATA_W-1:0] PAUSE = 32'h04;
  localparam logic [REG_DATA_W-1:0] BURN = 32'h20;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_PASS = 4;
  localparam int unsigned STATUS_ERROR = 9;
  localparam int unsigned MODE_ECC_LOG = 7;

  typedef enum {
    OUTCOME_RUN,
    OUTCOME_PROG_ERR,
    OUTCOME_MODE_ERR,
    OUTCOME_BOTH_ERR
  } outcome_e;

  logic clk;
  logic rst_n;
  logic repair_ready;
  logic irq;

  cmb_reg_if apb ();
  cmb_reg_if jtag ();
  cmb_ctrl_if ctrl ();
  cmb_prog_host_if prog ();
  cmb_rb_if readback[NUM_GROUPS] ();
  cmb_diag_if diag ();
  cmb_fuse_if fuse ();

  cmb_regs dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .repair_ready(repair_ready),
    .irq         (irq),
    .apb         (apb.slave),
    .jtag        (jtag.slave),
    .ctrl        (ctrl.regs),
    .prog        (prog.regs),
    .readback    (readback),
    .diag        (diag.regs),
    .fuse        (fuse.regs)
  );

  // Clock, cycle count and watchdog
  int unsigned cycle;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $error("%s", message);
  endfunction

  // Scheduler stub. A START runs for RUN_CYCLES, or as long as hold_run is
  // set, or until DONE can rise in cycle done_at, or answers with the error of
  // the chosen outcome.
  outcome_e    outcome;
  bit          hold_run;
  int unsigned done_at;
  int unsigned starts;
  int unsigned start_cycle;
  bit          start_seen[int unsigned];
  int unsigned remaining;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl.busy       <= 1'b0;
      ctrl.done       <= 1'b0;
      ctrl.aborted    <= 1'b0;
      ctrl.done_pulse <= 1'b0;
      ctrl.prog_err   <= 1'b0;
      ctrl.budget_err <= 1'b0;
      ctrl.mode_err   <= 1'b0;
      ctrl.any_fail   <= 1'b0;
      starts          <= 0;
    end else begin
      ctrl.done_pulse <= 1'b0;
      ctrl.prog_err   <= 1'b0;
      ctrl.mode_err   <= 1'b0;
      if (ctrl.start) begin
        starts      <= starts + 1;
        start_cycle <= cycle;
        start_seen[cycle] = 1'b1;
        ctrl.done   <= 1'b0;
        case (outcome)
          OUTCOME_PROG_ERR: ctrl.prog_err <= 1'b1;
          OUTCOME_MODE_ERR: ctrl.mode_err <= 1'b1;
          OUTCOME_BOTH_ERR: begin
            ctrl.prog_err <= 1'b1;
            ctrl.mode_err <= 1'b1;
          end
          default: begin
            ctrl.busy <= 1'b1;
            remaining <= RUN_CYCLES;
          end
        endcase
      end else if (ctrl.busy) begin
        if (remaining != 0) begin
          remaining <= remaining - 1;
        end else if (!hold_run && (done_at == 0 || cycle + 1 == done_at)) begin
          ctrl.busy       <= 1'b0;
          ctrl.done       <= 1'b1;
          ctrl.done_pulse <= 1'b1;
        end
      end
    end
  end

  assign ctrl.paused = 1'b0;
  assign ctrl.group_fail = '0;
  assign ctrl.cycles = '0;
  assign ctrl.sessions = '0;

  // Readback stub: each collar's result, answered two cycles after the request
  result_t stub_result[NUM_COLLARS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_readback
    logic [1:0] delay;
    always @(posedge clk) begin
      if (!rst_n) begin
        delay <= '0;
        readback[g].rsp_valid <= 1'b0;
        readback[g].rsp <= '0;
      end else begin
        delay <= {delay[0], readback[g].req};
        readback[g].rsp_valid <= delay[1];
        readback[g].rsp <= stub_result[readback[g].collar];
      end
    end
  end

  // Log, fuse, program RAM and the idle JTAG port
  assign diag.head = '0;
  assign diag.drained = 1'b1;
  assign diag.full = 1'b0;
  assign diag.full_event = 1'b0;
  assign diag.clearing = 1'b0;
  assign fuse.ready = repair_ready;
  assign fuse.burning = 1'b0;
  assign fuse.images = '0;
  assign fuse.bad_images = '0;
  assign fuse.next_word = '0;
  assign fuse.burn_result = '0;
  assign fuse.burn_err = 1'b0;
  assign prog.rdata = '0;
  assign jtag.req = 1'b0;
  assign jtag.write = 1'b0;
  assign jtag.addr = '0;
  assign jtag.wdata = '0;
  assign jtag.strb = '0;

  // Driven by the tests at falling edges
  initial begin
    diag.count = '0;
    fuse.busy = 1'b0;
    fuse.image_err = 1'b0;
    ctrl.grant_events = '0;
  end

  // APB-side accesses. A request raised at the falling edge of cycle c is
  // granted in c, decoded in c + 1 and answered in c + 2 (or later for a
  // fetch). It drops in the cycle after the answer, and the next one is
  // raised a cycle later.
  int unsigned last_ack;

  task automatic access(input int unsigned decode, input bit write, input logic [REG_ADDR_W-1:0] addr,
                        input logic [REG_DATA_W-1:0] wdata, output logic [REG_DATA_W-1:0] rdata,
                        output bit err);
    @(negedge clk);
    while (cycle < last_ack + 2) @(negedge clk);
    if (decode != 0) begin
      if (cycle > decode - 1) begin
        fail($sformatf("access to 0x%03h cannot be decoded in cycle %0d", addr, decode));
      end
      while (cycle < decode - 1) @(negedge clk);
    end
    apb.req   = 1'b1;
    apb.write = write;
    apb.addr  = addr;
    apb.wdata = wdata;
    apb.strb  = 4'hF;
    do @(negedge clk); while (!apb.ack);
    rdata    = apb.rdata;
    err      = apb.err;
    last_ack = cycle;
    @(negedge clk);
    apb.req = 1'b0;
  endtask

  task automatic write_reg(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] wdata,
                           input bit expect_err = 1'b0, input int unsigned decode = 0);
    logic [REG_DATA_W-1:0] rdata;
    bit err;
    access(decode, 1'b1, addr, wdata, rdata, err);
    if (err != expect_err) begin
      fail($sformatf("write 0x%08h to 0x%03h: err %0b, expected %0b", wdata, addr, err,
                     expect_err));
    end
  endtask

  task automatic read_reg(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] rdata,
                          input int unsigned decode = 0);
    bit err;
    access(decode, 1'b0, addr, '0, rdata, err);
    if (err) begin
      fail($sformatf("read of 0x%03h refused", addr));
    end
  endtask

  task automatic check_reg(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] expected,
                           input string what, input int unsigned decode = 0);
    logic [REG_DATA_W-1:0] rdata;
    read_reg(addr, rdata, decode);
    if (rdata !== expected) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, rdata, expected));
    end
  endtask

  task automatic check_bit(input logic [REG_ADDR_W-1:0] addr, input int unsigned position,
                           input bit expected, input string what);
    logic [REG_DATA_W-1:0] rdata;
    read_reg(addr, rdata);
    if (rdata[position] !== expected) begin
      fail($sformatf("%s: 0x%03h bit %0d reads %0b", what, addr, position, rdata[position]));
    end
  endtask

  // Stub helpers
  task automatic wait_cycle(input int unsigned target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic wait_idle();
    logic [REG_DATA_W-1:0] status;
    do begin
      read_reg(A_STATUS, status);
    end while (status[STATUS_BUSY]);
  endtask

  task automatic grant_pulse(input int unsigned count, input int unsigned at = 0);
    @(negedge clk);
    if (at != 0) begin
      while (cycle < at) @(negedge clk);
    end
    ctrl.grant_events = (MEM_W + 1)'(count);
    @(negedge clk);
    ctrl.grant_events = '0;
  endtask

  task automatic finish_run();
    wait_idle();
    write_reg(A_IRQ_STATUS, 32'h1);
  endtask

  task automatic clear_status();
    write_reg(A_ERROR, '1);
    write_reg(A_IRQ_STATUS, '1);
  endtask

  // Timer helpers: the period write's decode cycle, and the checks after an
  // expiry in cycle at
  int unsigned period_cycle;

  task automatic write_period(input logic [REG_DATA_W-1:0] value);
    write_reg(A_PERIOD, value);
    period_cycle = last_ack - 1;
  endtask

  task automatic check_expiry(input int unsigned at, input bit expect_run, input int unsigned runs,
                              input int unsigned overruns, input string what);
    wait_cycle(at + 3);
    if (expect_run != start_seen.exists(at + 1)) begin
      fail($sformatf("%s: START pulse in cycle %0d %0s", what, at + 1,
                     expect_run ? "missing" : "not expected"));
    end
    check_reg(A_TIMER_RUNS, runs, {what, ", TIMER_RUNS"});
    check_reg(A_TIMER_OVERRUNS, overruns, {what, ", TIMER_OVERRUNS"});
  endtask

  // Tests
  task automatic test_mode_fields();
    check_reg(A_MODE, 32'h0000_0300, "MODE reset");
    check_reg(A_GRANT_TIMEOUT, 32'h0000_1000, "GRANT_TIMEOUT reset");
    check_reg(A_GRANT_ERRS, 0, "GRANT_ERRS reset");
    check_reg(A_PERIOD, 0, "PERIOD reset");
    check_reg(A_TIMER_RUNS, 0, "TIMER_RUNS reset");
    check_reg(A_TIMER_OVERRUNS, 0, "TIMER_OVERRUNS reset");
    if (ctrl.transparent !== 1'b0 || ctrl.infield !== 1'b0 || ctrl.grant_timeout !== 16'h1000) begin
      fail("transparent, infield or grant_timeout wrong after reset");
    end

    write_reg(A_MODE, 32'hFFFF_FF20);
    check_reg(A_MODE, 32'h0000_0F20, "MODE with TRANSPARENT");
    if (ctrl.transparent !== 1'b1 || ctrl.infield !== 1'b0) begin
      fail("ctrl.transparent does not follow MODE[5]");
    end
    write_reg(A_MODE, 32'h0000_0041);
    check_reg(A_MODE, 32'h0000_0041, "MODE with INFIELD");
    if (ctrl.transparent !== 1'b0 || ctrl.infield !== 1'b1 || ctrl.diag_mode !== DIAG_FIRST_FAIL) begin
      fail("ctrl.infield does not follow MODE[6]");
    end
    write_reg(A_GRANT_TIMEOUT, 32'hABCD_0007);
    check_reg(A_GRANT_TIMEOUT, 32'h0000_0007, "GRANT_TIMEOUT");
    if (ctrl.grant_timeout !== 16'h0007) begin
      fail("ctrl.grant_timeout does not follow GRANT_TIMEOUT");
    end
    write_reg(A_PERIOD, 32'hFFFF_0000);
    check_reg(A_PERIOD, 0, "PERIOD upper bits");

    // Read-only registers
    write_reg(A_TIMER_RUNS, 32'h1, 1'b1);
    write_reg(A_TIMER_OVERRUNS, 32'h1, 1'b1);
    write_reg(A_GRANT_ERRS, 32'h1, 1'b1);
    check_reg(A_TIMER_RUNS, 0, "TIMER_RUNS after a refused write");
    check_reg(A_TIMER_OVERRUNS, 0, "TIMER_OVERRUNS after a refused write");
    check_reg(A_GRANT_ERRS, 0, "GRANT_ERRS after a refused write");

    // While busy: MODE and GRANT_TIMEOUT refused, PERIOD accepted
    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    write_reg(A_MODE, 32'h0000_0060, 1'b1);
    write_reg(A_GRANT_TIMEOUT, 32'h0000_0100, 1'b1);
    write_reg(A_PERIOD, 32'h0000_0003);
    check_reg(A_MODE, 32'h0000_0041, "MODE after a refused write");
    check_reg(A_GRANT_TIMEOUT, 32'h0000_0007, "GRANT_TIMEOUT after a refused write");
    check_reg(A_PERIOD, 32'h0000_0003, "PERIOD written while busy");
    if (ctrl.transparent !== 1'b0 || ctrl.infield !== 1'b1 || ctrl.grant_timeout !== 16'h0007) begin
      fail("held configuration changed during the run");
    end
    write_reg(A_PERIOD, 32'h0);
    hold_run = 1'b0;
    wait_idle();
    write_reg(A_MODE, 32'h0000_0160);
    check_reg(A_MODE, 32'h0000_0160, "MODE after the run");
    write_reg(A_GRANT_TIMEOUT, 32'h0);
    check_reg(A_GRANT_TIMEOUT, 32'h0, "GRANT_TIMEOUT of 0");
  endtask

  task automatic test_error_bits();
    logic [REG_DATA_W-1:0] rdata;

    // A START refused for its mode
    outcome = OUTCOME_MODE_ERR;
    write_reg(A_CTRL, START);
    wait_idle();
    check_reg(A_ERROR, 32'h40, "ERROR after a mode error");
    check_reg(A_IRQ_STATUS, 32'h4, "IRQ_STATUS after a mode error");
    check_bit(A_STATUS, STATUS_ERROR, 1'b1, "STATUS.ERROR after a mode error");
    check_bit(A_STATUS, STATUS_DONE, 1'b0, "STATUS.DONE after a mode error");
    write_reg(A_ERROR, 32'h40);
    check_reg(A_ERROR, 0, "ERROR after clearing MODE_ERR");
    write_reg(A_IRQ_STATUS, 32'h4);

    // Mode and program errors together
    outcome = OUTCOME_BOTH_ERR;
    write_reg(A_CTRL, START);
    wait_idle();
    check_reg(A_ERROR, 32'h41, "ERROR after mode and program errors");
    clear_status();
    outcome = OUTCOME_RUN;

    // A grant event
    grant_pulse(1);
    check_reg(A_ERROR, 32'h80, "ERROR after a grant event");
    check_reg(A_IRQ_STATUS, 32'h4, "IRQ_STATUS after a grant event");
    write_reg(A_IRQ_STATUS, 32'h4);
    check_reg(A_ERROR, 32'h80, "GRANT_ERR stays until cleared");
    write_reg(A_ERROR, 32'h80);
    check_reg(A_ERROR, 0, "ERROR after clearing GRANT_ERR");

    // An event wins over a clear in the same cycle, and a read includes it
    grant_pulse(1);
    fork
      write_reg(A_ERROR, 32'hFF, 1'b0, cycle + 6);
      grant_pulse(2, cycle + 6);
    join
    check_reg(A_ERROR, 32'h80, "GRANT_ERR set in the cycle of its clear");
    write_reg(A_ERROR, 32'hFF);
    check_reg(A_ERROR, 0, "ERROR after a clear");

    fork
      write_reg(A_ERROR, 32'h40, 1'b0, cycle + 6);
      begin
        wait_cycle(cycle + 6);
        force ctrl.mode_err = 1'b1;
        @(negedge clk);
        force ctrl.mode_err = 1'b0;
        @(negedge clk);
        release ctrl.mode_err;
      end
    join
    check_reg(A_ERROR, 32'h40, "MODE_ERR set in the cycle of its clear");
    clear_status();

    fork
      begin
        read_reg(A_STATUS, rdata, cycle + 6);
        if (!rdata[STATUS_ERROR]) begin
          fail("STATUS read in the cycle of a grant event shows no ERROR");
        end
      end
      grant_pulse(1, cycle + 6);
    join
    clear_status();
    fork
      begin
        read_reg(A_IRQ_STATUS, rdata, cycle + 6);
        if (rdata !== 32'h4) begin
          fail("IRQ_STATUS read in the cycle of a grant event shows no ERROR");
        end
      end
      grant_pulse(1, cycle + 6);
    join
    clear_status();
  endtask

  task automatic test_grant_errs();
    logic [REG_DATA_W-1:0] rdata;
    logic [REG_DATA_W-1:0] previous;

    // Counted in a run, PASS clear at its end
    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    grant_pulse(1);
    grant_pulse(2);
    @(negedge clk);
    ctrl.grant_events = 3'd3;
    @(negedge clk);
    ctrl.grant_events = 3'd1;
    @(negedge clk);
    ctrl.grant_events = '0;
    check_reg(A_GRANT_ERRS, 7, "GRANT_ERRS after four events");

    // A refused START and an ERROR clear leave it
    write_reg(A_CTRL, START, 1'b1);
    clear_status();
    check_reg(A_GRANT_ERRS, 7, "GRANT_ERRS after a refused START and an ERROR clear");

    // Saturation, never decreasing on the way
    previous = 7;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      ctrl.grant_events = 3'd4;
      repeat (10) @(negedge clk);
      ctrl.grant_events = '0;
      read_reg(A_GRANT_ERRS, rdata);
      if (rdata < previous || rdata > 255) begin
        fail($sformatf("GRANT_ERRS went from %0d to %0d", previous, rdata));
      end
      previous = rdata;
    end
    check_reg(A_GRANT_ERRS, 255, "GRANT_ERRS saturated");
    grant_pulse(4);
    check_reg(A_GRANT_ERRS, 255, "GRANT_ERRS past saturation");
    hold_run = 1'b0;
    wait_idle();
    check_reg(A_STATUS, 32'h0000_0282, "STATUS after a run with grant events");

    // Cleared at the next START; a run without events passes
    hold_run = 1'b1;
    clear_status();
    write_reg(A_CTRL, START);
    check_reg(A_GRANT_ERRS, 0, "GRANT_ERRS after START");
    hold_run = 1'b0;
    wait_idle();
    check_reg(A_STATUS, 32'h0000_0092, "STATUS after a run without grant events");
    check_reg(A_GRANT_ERRS, 0, "GRANT_ERRS after a run without events");
    clear_status();
  endtask

  task automatic test_results_grant();
    for (int c = 0; c < NUM_COLLARS; c++) begin
      stub_result[c] = '0;
      stub_result[c].tested = (c == 3);
      stub_result[c].passes = PASS_W'(c + 1);
      stub_result[c].grant_timeout = (c == 0 || c == 2);
      stub_result[c].grant_lost = (c == 1 || c == 2);
    end
    write_reg(A_RESULT_SEL, 0);
    check_reg(A_RESULT_STATUS, 32'h0000_0110, "RESULT_STATUS of a timed-out memory");
    write_reg(A_RESULT_SEL, 1);
    check_reg(A_RESULT_STATUS, 32'h0000_0220, "RESULT_STATUS of a memory that lost its grant");
    write_reg(A_RESULT_SEL, 2);
    check_reg(A_RESULT_STATUS, 32'h0000_0330, "RESULT_STATUS with both grant bits");
    write_reg(A_RESULT_SEL, 3);
    check_reg(A_RESULT_STATUS, 32'h0000_0041, "RESULT_STATUS without grant bits");
    write_reg(A_RESULT_SEL, 2);
    write_reg(A_CTRL, START);
    check_reg(A_RESULT_STATUS, 0, "RESULT_STATUS after START");
    wait_idle();
    clear_status();
  endtask

  // MODE.ECC_LOG: reset, write and read back, its own bit only, held while busy
  task automatic check_ecc_log(input bit expected, input string what);
    if (diag.ecc_log !== expected) begin
      fail($sformatf("%s: diag.ecc_log %b, expected %0b", what, diag.ecc_log, expected));
    end
  endtask

  task automatic test_mode_ecc_log();
    check_reg(A_MODE, 32'h0000_0300, "MODE reset");
    check_ecc_log(1'b0, "after reset");

    write_reg(A_MODE, 32'h0000_0080);
    check_reg(A_MODE, 32'h0000_0080, "MODE with ECC_LOG alone");
    check_ecc_log(1'b1, "ECC_LOG set");
    if (ctrl.diag_mode !== DIAG_GONOGO || ctrl.repair_mode !== 1'b0 || ctrl.transparent !== 1'b0 ||
        ctrl.infield !== 1'b0 || ctrl.max_passes !== 4'h0) begin
      fail("ECC_LOG write moved another MODE field");
    end
    write_reg(A_MODE, 32'hFFFF_FF7F);
    check_reg(A_MODE, 32'h0000_0F73, "MODE with every field but ECC_LOG");
    check_ecc_log(1'b0, "ECC_LOG cleared by a write of the other fields");
    write_reg(A_MODE, 32'hFFFF_FFFF);
    check_reg(A_MODE, 32'h0000_0FF3, "MODE with every field");
    check_ecc_log(1'b1, "every MODE bit written");
    write_reg(A_MODE, 32'h0000_0082);
    check_reg(A_MODE, 32'h0000_0082, "MODE with full log and ECC_LOG");
    if (ctrl.diag_mode !== DIAG_FULL_LOG || diag.diag_mode !== DIAG_FULL_LOG) begin
      fail("diagnosis mode wrong beside ECC_LOG");
    end

    // Refused while busy in both directions, then free again after the run
    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    write_reg(A_MODE, 32'h0000_0002, 1'b1);
    check_reg(A_MODE, 32'h0000_0082, "MODE after a refused clear of ECC_LOG");
    check_ecc_log(1'b1, "refused clear while busy");
    hold_run = 1'b0;
    wait_idle();
    write_reg(A_MODE, 32'h0000_0002);
    check_reg(A_MODE, 32'h0000_0002, "MODE after the run");
    check_ecc_log(1'b0, "cleared after the run");
    write_reg(A_IRQ_STATUS, 32'h1);

    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    write_reg(A_MODE, 32'h0000_0082, 1'b1);
    check_reg(A_MODE, 32'h0000_0002, "MODE after a refused set of ECC_LOG");
    check_ecc_log(1'b0, "refused set while busy");
    hold_run = 1'b0;
    wait_idle();
    clear_status();
  endtask

  // RESULT_ECC[0] and [1] of fetched results, beside the other window words,
  // read-only, and 0 from an accepted START to the next fetch
  task automatic test_results_ecc();
    for (int c = 0; c < NUM_COLLARS; c++) begin
      stub_result[c] = '0;
      stub_result[c].tested = 1'b1;
      stub_result[c].ecc.ce = ECC_COUNT_W'(16'h0101 * (c + 1));
      stub_result[c].ecc.due = ECC_COUNT_W'(16'h1010 * (c + 1));
      stub_result[c].ecc.mis = ECC_COUNT_W'(16'h0202 * (c + 1));
      stub_result[c].ecc.und = ECC_COUNT_W'(16'h2020 * (c + 1));
    end
    stub_result[3].ecc = '1;
    stub_result[3].repair.cols[0].io = 8'h5A;

    check_reg(A_RESULT_ECC0, 0, "RESULT_ECC[0] before a fetch");
    check_reg(A_RESULT_ECC1, 0, "RESULT_ECC[1] before a fetch");
    for (int c = 0; c < 3; c++) begin
      write_reg(A_RESULT_SEL, c);
      check_reg(A_RESULT_ECC0, {16'h1010 * 16'(c + 1), 16'h0101 * 16'(c + 1)},
                $sformatf("RESULT_ECC[0] of memory %0d", c));
      check_reg(A_RESULT_ECC1, {16'h2020 * 16'(c + 1), 16'h0202 * 16'(c + 1)},
                $sformatf("RESULT_ECC[1] of memory %0d", c));
      check_reg(A_RESULT_STATUS, 32'h0000_0001, $sformatf("RESULT_STATUS of memory %0d", c));
    end
    write_reg(A_RESULT_SEL, 3);
    check_reg(A_RESULT_ECC0, 32'hFFFF_FFFF, "RESULT_ECC[0] at the counters' limit");
    check_reg(A_RESULT_ECC1, 32'hFFFF_FFFF, "RESULT_ECC[1] at the counters' limit");
    check_reg(A_RESULT_COL, 32'h0000_005A, "RESULT_REPAIR_COL beside RESULT_ECC");
    check_reg(A_RESULT_STATUS, 32'h0000_0001, "RESULT_STATUS beside saturated counters");

    // One class at a time, so a swapped half shows
    stub_result[0].ecc = '0;
    stub_result[0].ecc.und = 16'h0001;
    write_reg(A_RESULT_SEL, 0);
    check_reg(A_RESULT_ECC0, 32'h0000_0000, "RESULT_ECC[0] with UNDETECTED only");
    check_reg(A_RESULT_ECC1, 32'h0001_0000, "RESULT_ECC[1] with UNDETECTED only");
    stub_result[0].ecc = '0;
    stub_result[0].ecc.mis = 16'h0002;
    write_reg(A_RESULT_SEL, 0);
    check_reg(A_RESULT_ECC0, 32'h0000_0000, "RESULT_ECC[0] with MISCORRECTED only");
    check_reg(A_RESULT_ECC1, 32'h0000_0002, "RESULT_ECC[1] with MISCORRECTED only");
    stub_result[0].ecc = '0;
    stub_result[0].ecc.due = 16'h0003;
    write_reg(A_RESULT_SEL, 0);
    check_reg(A_RESULT_ECC0, 32'h0003_0000, "RESULT_ECC[0] with DUE only");
    check_reg(A_RESULT_ECC1, 32'h0000_0000, "RESULT_ECC[1] with DUE only");
    stub_result[0].ecc = '0;
    stub_result[0].ecc.ce = 16'h0004;
    write_reg(A_RESULT_SEL, 0);
    check_reg(A_RESULT_ECC0, 32'h0000_0004, "RESULT_ECC[0] with CE only");
    check_reg(A_RESULT_ECC1, 32'h0000_0000, "RESULT_ECC[1] with CE only");

    // Read-only, and the word after them is still outside the map
    write_reg(A_RESULT_ECC0, 32'h1234_5678, 1'b1);
    write_reg(A_RESULT_ECC1, 32'h1234_5678, 1'b1);
    check_reg(A_RESULT_ECC0, 32'h0000_0004, "RESULT_ECC[0] after a refused write");
    check_reg(A_RESULT_ECC1, 32'h0000_0000, "RESULT_ECC[1] after a refused write");
    begin
      logic [REG_DATA_W-1:0] rdata;
      bit err;
      access(0, 1'b0, A_UNMAPPED, '0, rdata, err);
      if (!err || rdata !== '0) begin
        fail($sformatf("read of 0x%03h: err %0b, data 0x%08h", A_UNMAPPED, err, rdata));
      end
    end

    // Cleared at START, filled again by a fetch during the run
    write_reg(A_RESULT_SEL, 3);
    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    check_reg(A_RESULT_ECC0, 0, "RESULT_ECC[0] after START");
    check_reg(A_RESULT_ECC1, 0, "RESULT_ECC[1] after START");
    check_reg(A_RESULT_COL, 0, "RESULT_REPAIR_COL after START");
    stub_result[3].ecc.due = 16'h0042;
    write_reg(A_RESULT_SEL, 3);
    check_reg(A_RESULT_ECC0, 32'h0042_FFFF, "RESULT_ECC[0] fetched while busy");
    check_reg(A_RESULT_ECC1, 32'hFFFF_FFFF, "RESULT_ECC[1] fetched while busy");
    hold_run = 1'b0;
    wait_idle();
    clear_status();
  endtask

  // Expiries every unit after the write, DONE turning one into an overrun,
  // a new period restarting the count, and 0 stopping it
  task automatic test_timer_period();
    int unsigned write_at;
    int unsigned old_expiry;
    write_period(1);
    check_reg(A_PERIOD, 1, "PERIOD");
    write_at = period_cycle;
    check_expiry(write_at + UNIT, 1'b1, 1, 0, "first expiry");
    wait_idle();
    check_expiry(write_at + 2 * UNIT, 1'b0, 1, 1, "expiry with DONE set");
    write_reg(A_IRQ_STATUS, 32'h1);
    check_expiry(write_at + 3 * UNIT, 1'b1, 2, 1, "expiry after DONE cleared");
    finish_run();

    wait_cycle(write_at + 3 * UNIT + 1000);
    write_period(2);
    write_at = period_cycle;
    check_expiry(write_at + UNIT, 1'b0, 2, 1, "one unit into a period of two");
    check_expiry(write_at + 2 * UNIT, 1'b1, 3, 1, "period of two");
    finish_run();

    // A rewrite of the same value restarts the count
    old_expiry = write_at + 4 * UNIT;
    wait_cycle(write_at + 3 * UNIT);
    write_period(2);
    write_at = period_cycle;
    check_expiry(old_expiry, 1'b0, 3, 1, "old schedule after a rewrite");
    check_expiry(write_at + 2 * UNIT, 1'b1, 4, 1, "period of two after a rewrite");
    finish_run();

    write_period(0);
    write_at = period_cycle;
    check_expiry(write_at + 2 * UNIT, 1'b0, 4, 1, "period of 0");
    if (starts != 4) begin
      fail($sformatf("%0d START pulses, expected 4", starts));
    end
  endtask

  // Each condition that turns an expiry into an overrun
  task automatic test_timer_overruns();
    int unsigned write_at;
    write_period(1);
    write_at = period_cycle;

    // BUSY: a host run held over the expiry, then DONE left set
    hold_run = 1'b1;
    write_reg(A_CTRL, START);
    check_expiry(write_at + UNIT, 1'b0, 0, 1, "expiry while busy");
    hold_run = 1'b0;
    wait_idle();
    check_expiry(write_at + 2 * UNIT, 1'b0, 0, 2, "expiry with DONE set");
    write_reg(A_IRQ_STATUS, 32'h1);

    // FUSE_BUSY
    wait_cycle(write_at + 3 * UNIT - 10);
    fuse.busy = 1'b1;
    check_expiry(write_at + 3 * UNIT, 1'b0, 0, 3, "expiry with FUSE_BUSY");
    fuse.busy = 1'b0;

    // STATUS.ERROR from a bad command
    write_reg(A_CTRL, 32'h3, 1'b1);
    check_expiry(write_at + 4 * UNIT, 1'b0, 0, 4, "expiry with STATUS.ERROR");
    clear_status();

    // STATUS.ERROR from an event in the expiry cycle itself
    wait_cycle(write_at + 5 * UNIT);
    fuse.image_err = 1'b1;
    @(negedge clk);
    fuse.image_err = 1'b0;
    check_expiry(write_at + 5 * UNIT, 1'b0, 0, 5, "expiry with an error event");
    clear_status();

    // Records in the log
    diag.count = 6'd2;
    check_reg(A_LOG_STATUS, 32'h0000_0102, "LOG_STATUS with two records");
    check_expiry(write_at + 6 * UNIT, 1'b0, 0, 6, "expiry with records in the log");
    diag.count = '0;

    // DONE rising in the expiry cycle, with BUSY already low there
    done_at = write_at + 7 * UNIT;
    write_reg(A_CTRL, START);
    check_expiry(write_at + 7 * UNIT, 1'b0, 0, 7, "expiry in the cycle of DONE");
    done_at = 0;
    write_reg(A_IRQ_STATUS, 32'h1);

    // All clear
    check_expiry(write_at + 8 * UNIT, 1'b1, 1, 7, "expiry when idle");
    wait_idle();
    check_bit(A_STATUS, STATUS_DONE, 1'b1, "DONE after a timed run");
    check_bit(A_IRQ_STATUS, 0, 1'b1, "IRQ_STATUS.DONE after a timed run");
    write_period(0);
    clear_status();
  endtask

  // Host commands decoded next to an expiry
  task automatic test_timer_collide();
    int unsigned write_at;
    int unsigned expiry_at;
    write_period(1);
    write_at = period_cycle;

    // START decoded the cycle before: BUSY reads 1 at the expiry
    expiry_at = write_at + UNIT;
    write_reg(A_CTRL, START, 1'b0, expiry_at - 1);
    check_expiry(expiry_at, 1'b0, 0, 1, "START the cycle before the expiry");
    if (!start_seen.exists(expiry_at)) begin
      fail("host START pulse not in the expiry cycle");
    end
    wait_idle();
    write_reg(A_IRQ_STATUS, 32'h1);

    // START decoded in the expiry cycle: the host's run, and an overrun
    expiry_at = write_at + 2 * UNIT;
    write_reg(A_CTRL, START, 1'b0, expiry_at);
    check_expiry(expiry_at, 1'b1, 0, 2, "START in the expiry cycle");
    if (starts != 2) begin
      fail($sformatf("%0d START pulses after a START in the expiry cycle", starts));
    end
    wait_idle();
    write_reg(A_IRQ_STATUS, 32'h1);

    // START decoded the cycle after: the timer's run, and the host is refused
    expiry_at = write_at + 3 * UNIT;
    write_reg(A_CTRL, START, 1'b1, expiry_at + 1);
    check_expiry(expiry_at, 1'b1, 1, 2, "START the cycle after the expiry");
    wait_idle();
    write_reg(A_IRQ_STATUS, 32'h1);

    // Other commands in the expiry cycle
    expiry_at = write_at + 4 * UNIT;
    write_reg(A_CTRL, ABORT, 1'b0, expiry_at);
    check_expiry(expiry_at, 1'b0, 1, 3, "ABORT in the expiry cycle");
    expiry_at = write_at + 5 * UNIT;
    write_reg(A_CTRL, PAUSE, 1'b0, expiry_at);
    check_expiry(expiry_at, 1'b0, 1, 4, "PAUSE in the expiry cycle");
    expiry_at = write_at + 6 * UNIT;
    write_reg(A_CTRL, BURN, 1'b0, expiry_at);
    check_expiry(expiry_at, 1'b0, 1, 5, "BURN in the expiry cycle");

    // A plain register write there does not stop the run
    expiry_at = write_at + 7 * UNIT;
    write_reg(A_BUDGET, 32'h55, 1'b0, expiry_at);
    check_expiry(expiry_at, 1'b1, 2, 5, "BUDGET write in the expiry cycle");
    wait_idle();
    write_period(0);
    clear_status();
  endtask

  // A timed START takes the host START's path: results window and GRANT_ERRS
  // clear, and the scheduler's mode error is reported
  task automatic test_timer_path();
    int unsigned write_at;
    stub_result[1] = '0;
    stub_result[1].tested = 1'b1;
    stub_result[1].grant_lost = 1'b1;
    write_reg(A_RESULT_SEL, 1);
    check_reg(A_RESULT_STATUS, 32'h0000_0201, "RESULT_STATUS before the timed START");
    grant_pulse(3);
    check_reg(A_GRANT_ERRS, 3, "GRANT_ERRS before the timed START");
    clear_status();

    outcome = OUTCOME_MODE_ERR;
    write_period(1);
    write_at = period_cycle;
    check_expiry(write_at + UNIT, 1'b1, 1, 0, "timed START with a mode error");
    check_reg(A_ERROR, 32'h40, "ERROR after a timed START with a mode error");
    check_reg(A_IRQ_STATUS, 32'h4, "IRQ_STATUS after a timed START with a mode error");
    check_bit(A_STATUS, STATUS_BUSY, 1'b0, "BUSY after a timed START with a mode error");
    check_reg(A_RESULT_STATUS, 0, "RESULT_STATUS after the timed START");
    check_reg(A_GRANT_ERRS, 0, "GRANT_ERRS after the timed START");
    check_expiry(write_at + 2 * UNIT, 1'b0, 1, 1, "expiry with MODE_ERR set");
    outcome = OUTCOME_RUN;
    write_period(0);
    clear_status();
  endtask

  // Both counts stop at 65,535. They are forced close to it, since counting
  // there takes 2^32 cycles, and the timer's checker is off while they jump.
  task automatic test_timer_saturate();
    int unsigned write_at;
    write_period(1);
    write_at = period_cycle;
    $assertoff(0, dut.u_control.u_timer.u_checker);
    force dut.u_control.u_timer.runs = 16'hFFFE;
    force dut.u_control.u_timer.overruns = 16'hFFFE;
    @(negedge clk);
    release dut.u_control.u_timer.runs;
    release dut.u_control.u_timer.overruns;
    repeat (2) @(negedge clk);
    $asserton(0, dut.u_control.u_timer.u_checker);
    check_expiry(write_at + UNIT, 1'b1, 16'hFFFF, 16'hFFFE, "run count to 65,535");
    finish_run();
    check_expiry(write_at + 2 * UNIT, 1'b1, 16'hFFFF, 16'hFFFE, "run count saturated");
    wait_idle();
    check_expiry(write_at + 3 * UNIT, 1'b0, 16'hFFFF, 16'hFFFF, "overrun count to 65,535");
    check_expiry(write_at + 4 * UNIT, 1'b0, 16'hFFFF, 16'hFFFF, "overrun count saturated");
    write_period(0);
    clear_status();
  endtask

  // Main
  initial begin
    string test;
    errors = 0;
    cycle = 0;
    last_ack = 0;
    outcome = OUTCOME_RUN;
    hold_run = 1'b0;
    done_at = 0;
    apb.req = 1'b0;
    apb.write = 1'b0;
    apb.addr = '0;
    apb.wdata = '0;
    apb.strb = '0;
    for (int c = 0; c < NUM_COLLARS; c++) begin
      stub_result[c] = '0;
    end
    repair_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    repair_ready = 1'b1;
    check_reg(A_ID, 32'h434D_0100, "ID");

    if (!$value$plusargs("test=%s", test)) begin
      test = "mode_fields";
    end
    case (test)
      "mode_fields": test_mode_fields();
      "error_bits": test_error_bits();
      "grant_errs": test_grant_errs();
      "results_grant": test_results_grant();
      "mode_ecc_log": test_mode_ecc_log();
      "results_ecc": test_results_ecc();
      "timer_period": test_timer_period();
      "timer_overruns": test_timer_overruns();
      "timer_collide": test_timer_collide();
      "timer_path": test_timer_path();
      "timer_saturate": test_timer_saturate();
      default: fail({"unknown test ", test});
    endcase

    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
