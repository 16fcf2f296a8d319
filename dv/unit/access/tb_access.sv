// Access path testbench: TAP, JTAG bridge and APB slave on a register-block model
module tb_access;
  timeunit 1ns;
  timeprecision 1ps;

  import cmb_pkg::*;
  import tb_access_pkg::*;

  localparam realtime CLK_HALF = 1.1765;
  localparam realtime TCK_HALF = 10.0;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned PENDING_LIMIT = 200;
  localparam logic [3:0] IR_IDCODE = 4'h1;
  localparam logic [3:0] IR_REGACC = 4'h8;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam int unsigned REGACC_W = 50;

  // Address ranges kept apart so each master predicts its own reads
  localparam logic [REG_ADDR_W-1:0] APB_BASE = 12'h000;
  localparam logic [REG_ADDR_W-1:0] JTAG_BASE = 12'h080;

  logic                  clk;
  logic                  rst_n;
  logic                  sys_rst_n;
  logic                  tck;
  logic                  trst_n;
  logic                  tms;
  logic                  tdi;
  logic                  tdo;
  logic                  tdo_en;
  logic [REG_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [REG_DATA_W-1:0] prdata;
  logic                  pslverr;

  logic                  upd_valid;
  jtag_cmd_e             upd_cmd;
  logic [REG_ADDR_W-1:0] upd_addr;
  logic [REG_DATA_W-1:0] upd_wdata;
  jtag_status_e          cap_status;
  logic [REG_ADDR_W-1:0] cap_addr;
  logic [REG_DATA_W-1:0] cap_rdata;

  cmb_reg_if apb_bus ();
  cmb_reg_if jtag_bus ();

  // Design
  cmb_reset_sync u_reset_sync (
    .clk      (clk),
    .rst_in_n (rst_n),
    .rst_out_n(sys_rst_n)
  );

  cmb_tap u_tap (
    .tck       (tck),
    .trst_n    (trst_n),
    .tms       (tms),
    .tdi       (tdi),
    .tdo       (tdo),
    .tdo_en    (tdo_en),
    .upd_valid (upd_valid),
    .upd_cmd   (upd_cmd),
    .upd_addr  (upd_addr),
    .upd_wdata (upd_wdata),
    .cap_status(cap_status),
    .cap_addr  (cap_addr),
    .cap_rdata (cap_rdata)
  );

  cmb_jtag_bridge u_bridge (
    .tck       (tck),
    .trst_n    (trst_n),
    .clk       (clk),
    .rst_n     (sys_rst_n),
    .upd_valid (upd_valid),
    .upd_cmd   (upd_cmd),
    .upd_addr  (upd_addr),
    .upd_wdata (upd_wdata),
    .cap_status(cap_status),
    .cap_addr  (cap_addr),
    .cap_rdata (cap_rdata),
    .bus       (jtag_bus.master)
  );

  cmb_apb_slave u_apb (
    .clk    (clk),
    .rst_n  (sys_rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr),
    .bus    (apb_bus.master)
  );

  tb_access_regs u_regs (
    .clk  (clk),
    .rst_n(sys_rst_n),
    .apb  (apb_bus.slave),
    .jtag (jtag_bus.slave)
  );

  // Clock and watchdog
  int unsigned cycles;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $display("TEST FAILED");
      $finish;
    end
  end

  // pready must stay low while the system side is in reset
  always @(posedge clk) begin
    if (!sys_rst_n && pready) begin
      fail("pready high during system reset");
    end
  end

  always @(negedge rst_n) begin
    #0.01;
    if (pready) begin
      fail("pready high as the system reset asserts");
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("TEST FAILED: %s", message);
    $error("%s", message);
  endfunction

  // Expected state, kept by the testbench from the specification
  logic [REG_DATA_W-1:0] apb_shadow [REG_WORDS];
  logic [REG_DATA_W-1:0] jtag_shadow [REG_WORDS];
  int unsigned           apb_checked;
  int unsigned           jtag_checked;
  bit                    jtag_outstanding;
  access_t               jtag_request;
  jtag_status_e          idle_status;
  logic [REG_ADDR_W-1:0] idle_addr;
  logic [REG_DATA_W-1:0] idle_rdata;
  int unsigned           jtag_scans;
  int unsigned           jtag_pending_scans;
  int unsigned           log_at_capture;
  logic                  tdo_en_bit;
  int                    pause_at;

  task automatic clear_shadows();
    for (int i = 0; i < REG_WORDS; i++) begin
      apb_shadow[i]  = '0;
      jtag_shadow[i] = '0;
    end
  endtask

  // What a capture shows when no access is outstanding
  task automatic expect_idle(input jtag_status_e status, input logic [REG_ADDR_W-1:0] addr,
                             input logic [REG_DATA_W-1:0] rdata);
    jtag_outstanding = 1'b0;
    idle_status      = status;
    idle_addr        = addr;
    idle_rdata       = rdata;
  endtask

  // Reset drivers
  task automatic system_reset(input realtime width);
    rst_n = 1'b0;
    clear_shadows();
    #(width);
    rst_n = 1'b1;
  endtask

  // JTAG driver: one TCK period, TDO sampled just before the rising edge
  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(TCK_HALF);
    tdo_value  = tdo;
    tdo_en_bit = tdo_en;
    tck = 1'b1;
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic tck_idle(input int unsigned count);
    logic unused;
    for (int i = 0; i < count; i++) begin
      tck_cycle(1'b0, 1'b0, unused);
    end
  endtask

  task automatic tap_reset_by_tms();
    logic unused;
    for (int i = 0; i < 5; i++) begin
      tck_cycle(1'b1, 1'b0, unused);
    end
    tck_cycle(1'b0, 1'b0, unused);
  endtask

  task automatic trst_pulse(input realtime width);
    tms    = 1'b1;
    trst_n = 1'b0;
    #(width);
    trst_n = 1'b1;
  endtask

  // From Exit1 through Pause and Exit2, back to Shift; TDO stays off meanwhile
  task automatic pause_and_shift();
    logic unused;
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    if (tdo_en_bit !== 1'b0) begin
      fail("tdo_en high in Pause");
    end
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    if (tdo_en_bit !== 1'b0) begin
      fail("tdo_en high in Exit2");
    end
  endtask

  // From Exit1 to Update, through Pause and Exit2 while pause_at is set
  task automatic leave_exit1();
    logic unused;
    if (pause_at >= 0) begin
      tck_cycle(1'b0, 1'b0, unused);
      tck_cycle(1'b1, 1'b0, unused);
    end
    tck_cycle(1'b1, 1'b0, unused);
  endtask

  // From Run-Test/Idle to Run-Test/Idle
  task automatic ir_scan(input logic [3:0] code, output logic [3:0] captured);
    logic unused;
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < 4; i++) begin
      tck_cycle(i == 3 || i == pause_at, code[i], captured[i]);
      if (tdo_en_bit !== 1'b1) begin
        fail("tdo_en low in Shift-IR");
      end
      if (i == pause_at && i != 3) begin
        pause_and_shift();
      end
    end
    leave_exit1();
    tck_cycle(1'b0, 1'b0, unused);
  endtask

  task automatic select_instruction(input logic [3:0] code);
    logic [3:0] captured;
    ir_scan(code, captured);
    if (captured != 4'b0001) begin
      fail($sformatf("Capture-IR gave %b", captured));
    end
  endtask

  // From Run-Test/Idle or Update-DR; stays in Update-DR when back_to_back is set,
  // so the update takes place on the first edge of the next scan
  task automatic dr_scan(input int unsigned width, input logic [63:0] data_in,
                         input bit back_to_back, output logic [63:0] data_out);
    logic unused;
    data_out = '0;
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    log_at_capture = u_regs.jtag_log.size();
    for (int i = 0; i < width; i++) begin
      tck_cycle(i == width - 1 || i == pause_at, data_in[i], data_out[i]);
      if (tdo_en_bit !== 1'b1) begin
        fail("tdo_en low in Shift-DR");
      end
      if (i == pause_at && i != width - 1) begin
        pause_and_shift();
      end
    end
    leave_exit1();
    if (!back_to_back) begin
      tck_cycle(1'b0, 1'b0, unused);
    end
  endtask

  task automatic regacc_scan(input jtag_cmd_e cmd, input logic [REG_ADDR_W-1:0] addr,
                             input logic [REG_DATA_W-1:0] wdata, input bit back_to_back,
                             output jtag_status_e status, output logic [REG_ADDR_W-1:0] cap_address,
                             output logic [REG_DATA_W-1:0] cap_data);
    logic [63:0] data_in;
    logic [63:0] data_out;
    data_in = 64'({cmd, 4'b0000, addr, wdata});
    dr_scan(REGACC_W, data_in, back_to_back, data_out);
    status      = jtag_status_e'(data_out[49:48]);
    cap_address = data_out[43:32];
    cap_data    = data_out[31:0];
    jtag_scans++;
    if (data_out[47:44] != 4'b0000) begin
      fail("REGACC bits 47:44 not zero");
    end
  endtask

  // Checks a captured answer against the outstanding access, or the idle view
  task automatic check_answer(input jtag_status_e status, input logic [REG_ADDR_W-1:0] cap_address,
                              input logic [REG_DATA_W-1:0] cap_data);
    jtag_status_e          want_status;
    logic [REG_ADDR_W-1:0] want_addr;
    logic [REG_DATA_W-1:0] want_data;
    if (jtag_outstanding) begin
      access_t done;
      want_status = refused(jtag_request.write, jtag_request.addr, 4'hF) ? JST_ERR : JST_OK;
      want_addr   = jtag_request.addr;
      want_data   = '0;
      if (want_status == JST_OK && !jtag_request.write) begin
        want_data = jtag_shadow[word_index(jtag_request.addr)];
      end
      if (log_at_capture != jtag_checked + 1) begin
        fail($sformatf("JTAG access executed %0d times", log_at_capture - jtag_checked));
      end else begin
        done = u_regs.jtag_log[jtag_checked];
        if (done.write != jtag_request.write || done.addr != jtag_request.addr ||
            done.strb != 4'hF || (done.write && done.wdata != jtag_request.wdata)) begin
          fail("JTAG access executed with other fields");
        end
      end
      jtag_checked = log_at_capture;
      if (want_status == JST_OK && jtag_request.write) begin
        jtag_shadow[word_index(jtag_request.addr)] = jtag_request.wdata;
      end
      expect_idle(want_status, want_addr, want_data);
    end else begin
      want_status = idle_status;
      want_addr   = idle_addr;
      want_data   = idle_rdata;
      if (log_at_capture != jtag_checked) begin
        fail("JTAG access executed that no scan handed over");
        jtag_checked = log_at_capture;
      end
    end
    if (status != want_status || cap_address != want_addr || cap_data != want_data) begin
      fail($sformatf("capture %s %h %h, expected %s %h %h", status.name(), cap_address,
                     cap_data, want_status.name(), want_addr, want_data));
    end
  endtask

  // One host access: repeats the scan while it captures pending, then checks the
  // answer of the access before it
  task automatic jtag_access(input jtag_cmd_e cmd, input logic [REG_ADDR_W-1:0] addr,
                             input logic [REG_DATA_W-1:0] wdata, input bit back_to_back);
    jtag_status_e          status;
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    int unsigned           repeats;
    repeats = 0;
    regacc_scan(cmd, addr, wdata, back_to_back, status, cap_address, cap_data);
    while (status == JST_PENDING) begin
      jtag_pending_scans++;
      repeats++;
      if (repeats == PENDING_LIMIT) begin
        fail("REGACC pending without end");
        return;
      end
      regacc_scan(cmd, addr, wdata, back_to_back, status, cap_address, cap_data);
    end
    check_answer(status, cap_address, cap_data);
    if (cmd == JCMD_READ || cmd == JCMD_WRITE) begin
      jtag_outstanding = 1'b1;
      jtag_request     = '{cmd == JCMD_WRITE, addr, wdata, 4'hF, '0, 1'b0};
    end
  endtask

  task automatic jtag_poll();
    jtag_access(JCMD_NOP, '0, '0, 1'b0);
  endtask

  // Hands one access over and leaves TCK stopped in Run-Test/Idle with req high
  task automatic jtag_start_and_stop(input jtag_cmd_e cmd, input logic [REG_ADDR_W-1:0] addr,
                                     input logic [REG_DATA_W-1:0] wdata);
    jtag_status_e          status;
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    regacc_scan(cmd, addr, wdata, 1'b0, status, cap_address, cap_data);
    if (status == JST_PENDING) begin
      fail("setup scan captured pending");
    end
    check_answer(status, cap_address, cap_data);
    if (!u_bridge.tck_req) begin
      fail("no request after Update-DR");
    end
  endtask

  // APB driver; called and returning at a falling edge of clk
  task automatic apb_transfer(input bit write, input logic [REG_ADDR_W-1:0] addr,
                              input logic [REG_DATA_W-1:0] wdata, input logic [3:0] strb,
                              output logic [REG_DATA_W-1:0] rdata, output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'($urandom_range(7, 0));
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(negedge clk);
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [REG_DATA_W-1:0] wdata, input logic [3:0] strb);
    logic [REG_DATA_W-1:0] rdata;
    bit                    err;
    bit                    want_err;
    int unsigned           index;
    index    = word_index(addr);
    want_err = refused(write, addr, strb);
    apb_transfer(write, addr, wdata, strb, rdata, err);
    if (err != want_err) begin
      fail($sformatf("APB %s %h: pslverr %0d", write ? "write" : "read", addr, err));
    end
    if (!write && !want_err && rdata != apb_shadow[index]) begin
      fail($sformatf("APB read %h gave %h, expected %h", addr, rdata, apb_shadow[index]));
    end
    if (u_regs.apb_log.size() != apb_checked + 1) begin
      fail($sformatf("APB access executed %0d times", u_regs.apb_log.size() - apb_checked));
    end else if (u_regs.apb_log[apb_checked].addr != addr ||
                 u_regs.apb_log[apb_checked].write != write) begin
      fail("APB access executed with other fields");
    end
    apb_checked = u_regs.apb_log.size();
    if (write && !want_err) begin
      apb_shadow[index] = wdata;
    end
  endtask

  function automatic logic [REG_ADDR_W-1:0] random_addr(input logic [REG_ADDR_W-1:0] base);
    if ($urandom_range(15, 0) == 0) begin
      return ERR_ADDR;
    end
    return base + REG_ADDR_W'($urandom_range(31, 0) * 4);
  endfunction

  // Pins idle, resets high, TCK low with TMS high, no access expected
  task automatic idle_pins();
    rst_n   = 1'b1;
    trst_n  = 1'b1;
    tck     = 1'b0;
    tms     = 1'b1;
    tdi     = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    clear_shadows();
    expect_idle(JST_NONE, '0, '0);
  endtask

  // Start: both resets, TAP in Run-Test/Idle with REGACC selected
  task automatic start_up();
    logic unused;
    // Both resets fall after time 0, so the asynchronous resets see an edge
    idle_pins();
    #0.1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #50;
    trst_n = 1'b1;
    tck_idle(4);
    rst_n = 1'b1;
    tck_cycle(1'b0, 1'b0, unused);
    repeat (10) @(negedge clk);
    select_instruction(IR_REGACC);
  endtask

  // Power-up with TCK stopped through both resets, then TAP reset by TMS and REGACC
  task automatic power_up_tck_stopped();
    idle_pins();
    #0.1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #50;
    trst_n = 1'b1;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    repeat (200) @(negedge clk);
    tap_reset_by_tms();
    select_instruction(IR_REGACC);
  endtask

  // Tests
  task automatic test_idcode_bypass();
    logic [63:0] data_out;
    logic [63:0] pattern;
    logic [3:0]  captured;
    tap_reset_by_tms();
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE %h", data_out[31:0]));
    end
    pattern = 64'hA5C3_0F96;
    for (int code = 0; code < 16; code++) begin
      if (code == IR_IDCODE || code == IR_REGACC) begin
        continue;
      end
      ir_scan(4'(code), captured);
      if (captured != 4'b0001) begin
        fail($sformatf("Capture-IR gave %b", captured));
      end
      dr_scan(33, pattern, 1'b0, data_out);
      if (data_out[32:0] != {pattern[31:0], 1'b0}) begin
        fail($sformatf("BYPASS code %h shifted %h", code, data_out[32:0]));
      end
    end
    select_instruction(IR_IDCODE);
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE after IR scan %h", data_out[31:0]));
    end
    trst_pulse(30);
    tck_idle(1);
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE after TRST %h", data_out[31:0]));
    end
  endtask

  task automatic test_jtag_basic();
    jtag_poll();
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h10, 32'hDEAD_BEEF, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h10, '0, 1'b0);
    jtag_access(JCMD_WRITE, ERR_ADDR, 32'h1234_5678, 1'b0);
    jtag_access(JCMD_READ, ERR_ADDR, '0, 1'b0);
    jtag_access(JCMD_NOP3, JTAG_BASE, 32'h5555_5555, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h10, '0, 1'b0);
    // A long answer, polled
    u_regs.jtag_delay_max = 300;
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h20, 32'h0BAD_F00D, 1'b0);
    jtag_poll();
    jtag_poll();
    u_regs.jtag_delay_max = 4;
    jtag_access(JCMD_READ, JTAG_BASE + 12'h20, '0, 1'b0);
    jtag_poll();
  endtask

  task automatic test_apb_basic();
    @(negedge clk);
    for (int delay = 0; delay < 12; delay += 3) begin
      u_regs.apb_delay_max = delay;
      apb_access(1'b1, APB_BASE + 12'h04, 32'h1111_0000 + delay, 4'hF);
      apb_access(1'b0, APB_BASE + 12'h04, '0, 4'h0);
      apb_access(1'b1, ERR_ADDR, 32'hFFFF_FFFF, 4'hF);
      apb_access(1'b0, ERR_ADDR, '0, 4'h0);
      apb_access(1'b1, APB_BASE + 12'h08, 32'h2222_2222, 4'h3);
      apb_access(1'b0, APB_BASE + 12'h08, '0, 4'h0);
    end
    // System reset during an access phase: pready stays low, the transfer runs after it
    u_regs.apb_delay_max = 2;
    u_regs.stall_apb = 1'b1;
    fork
      apb_access(1'b1, APB_BASE + 12'h0C, 32'h3333_3333, 4'hF);
      begin
        wait (apb_bus.req);
        repeat (5) @(negedge clk);
        rst_n = 1'b0;
        clear_shadows();
        repeat (6) @(negedge clk);
        u_regs.stall_apb = 1'b0;
        rst_n = 1'b1;
      end
    join
    apb_access(1'b0, APB_BASE + 12'h0C, '0, 4'h0);
    apb_access(1'b0, APB_BASE + 12'h04, '0, 4'h0);

    // System reset asserted in the cycle pready is high: pready must drop at once
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = APB_BASE + 12'h18;
    pwdata  = 32'h1818_1818;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    wait (pready === 1'b1);
    #0.2;
    rst_n = 1'b0;
    clear_shadows();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    apb_checked = u_regs.apb_log.size();
    apb_access(1'b0, APB_BASE + 12'h18, '0, 4'h0);
  endtask

  // After a TAP reset the waiting access completes once, and its answer stays hidden
  task automatic expect_hidden_answer();
    select_instruction(IR_REGACC);
    fork
      jtag_poll_raw(JST_NONE);
      begin
        #3000;
        u_regs.stall_jtag = 1'b0;
      end
    join
    consume_hidden(JTAG_BASE + 12'h34, 32'hCAFE_0002);
  endtask

  // Reset hits an access waiting for its answer (req and bus request high)
  task automatic test_reset_waiting(input int unsigned kind);
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h30, 32'hCAFE_0001, 1'b0);
    jtag_poll();
    u_regs.stall_jtag = 1'b1;
    jtag_start_and_stop(JCMD_WRITE, JTAG_BASE + 12'h34, 32'hCAFE_0002);
    wait (jtag_bus.req);
    repeat (20) @(negedge clk);
    case (kind)
      0: begin
        // System reset, polled with TCK running: dropped, not done, never run
        fork
          jtag_poll_raw(JST_NONE);
          begin
            system_reset(25);
            repeat (10) @(negedge clk);
            u_regs.stall_jtag = 1'b0;
          end
        join
        if (u_regs.jtag_log.size() != jtag_checked) begin
          fail("access dropped by system reset was executed");
        end
        expect_idle(JST_NONE, '0, '0);
      end
      1: begin
        // TRST with TCK stopped: the access completes once, its answer is hidden
        trst_pulse(40);
        tck_idle(1);
        expect_hidden_answer();
      end
      default: begin
        // Test-Logic-Reset by TMS
        tap_reset_by_tms();
        expect_hidden_answer();
      end
    endcase
    jtag_access(JCMD_READ, JTAG_BASE + 12'h34, '0, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h30, '0, 1'b0);
    jtag_poll();
  endtask

  // Reset hits an access whose answer is up (ack high, waiting for req low)
  task automatic test_reset_answered(input int unsigned kind);
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h40, 32'hBEEF_0001, 1'b0);
    jtag_poll();
    jtag_start_and_stop(JCMD_WRITE, JTAG_BASE + 12'h44, 32'hBEEF_0002);
    wait (u_bridge.sys_ack);
    repeat (20) @(negedge clk);
    if (!u_bridge.tck_req) begin
      fail("request dropped with TCK stopped");
    end
    case (kind)
      0: begin
        system_reset(25);
        repeat (10) @(negedge clk);
        jtag_poll_raw(JST_NONE);
        consume_executed(JTAG_BASE + 12'h44, 32'hBEEF_0002);
        clear_shadows();
        expect_idle(JST_NONE, '0, '0);
      end
      1: begin
        trst_pulse(40);
        tck_idle(1);
        select_instruction(IR_REGACC);
        jtag_poll_raw(JST_NONE);
        consume_hidden(JTAG_BASE + 12'h44, 32'hBEEF_0002);
      end
      default: begin
        tap_reset_by_tms();
        select_instruction(IR_REGACC);
        jtag_poll_raw(JST_NONE);
        consume_hidden(JTAG_BASE + 12'h44, 32'hBEEF_0002);
      end
    endcase
    jtag_access(JCMD_READ, JTAG_BASE + 12'h44, '0, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h40, '0, 1'b0);
    jtag_poll();
  endtask

  // Polls with NOP scans until the capture is not pending, and checks it shows status
  task automatic jtag_poll_raw(input jtag_status_e want);
    jtag_status_e          status;
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    int unsigned           repeats;
    repeats = 0;
    do begin
      regacc_scan(JCMD_NOP, '0, '0, 1'b0, status, cap_address, cap_data);
      repeats++;
    end while (status == JST_PENDING && repeats < PENDING_LIMIT);
    if (status != want || cap_address != '0 || cap_data != '0) begin
      fail($sformatf("after reset: capture %s %h %h, expected %s 0 0", status.name(), cap_address,
                     cap_data, want.name()));
    end
  endtask

  // An access executed once before a reset took its answer
  task automatic consume_executed(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] wdata);
    if (u_regs.jtag_log.size() != jtag_checked + 1) begin
      fail($sformatf("access in flight executed %0d times", u_regs.jtag_log.size() - jtag_checked));
    end else if (u_regs.jtag_log[jtag_checked].addr != addr ||
                 u_regs.jtag_log[jtag_checked].wdata != wdata) begin
      fail("access in flight executed with other fields");
    end
    jtag_checked = u_regs.jtag_log.size();
  endtask

  // After a TAP reset the access completes, and its effect stays
  task automatic consume_hidden(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] wdata);
    consume_executed(addr, wdata);
    jtag_shadow[word_index(addr)] = wdata;
    expect_idle(JST_NONE, '0, '0);
  endtask

  // System reset with TCK stopped and req high, then TCK restarted
  task automatic test_reset_tck_stopped();
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h50, 32'h5050_5050, 1'b0);
    jtag_poll();
    u_regs.jtag_delay_max = 40;
    jtag_start_and_stop(JCMD_READ, JTAG_BASE + 12'h50, '0);
    repeat (3) @(negedge clk);
    system_reset(0.5);
    repeat (400) @(negedge clk);
    if (u_bridge.sys_blocked !== 1'b1) begin
      fail("system side released its reset indication with req high");
    end
    jtag_poll_raw(JST_NONE);
    if (u_regs.jtag_log.size() > jtag_checked + 1) begin
      fail("read executed twice");
    end
    jtag_checked = u_regs.jtag_log.size();
    expect_idle(JST_NONE, '0, '0);
    u_regs.jtag_delay_max = 4;
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h54, 32'h5454_5454, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h54, '0, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h50, '0, 1'b0);
    jtag_poll();
  endtask

  // An access at the first edge or cycle after each reset ends
  task automatic test_first_cycle();
    logic [63:0]           data_out;
    jtag_status_e          status;
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    logic                  unused;
    int unsigned           executed_before;

    // APB setup phase in the first cycle after the reset pin rises
    @(negedge clk);
    rst_n = 1'b0;
    clear_shadows();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    apb_access(1'b1, APB_BASE + 12'h10, 32'h0101_0101, 4'hF);
    apb_access(1'b0, APB_BASE + 12'h10, '0, 4'h0);
    // and in the first cycle the logic is out of reset
    rst_n = 1'b0;
    clear_shadows();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (sys_rst_n);
    @(negedge clk);
    apb_access(1'b1, APB_BASE + 12'h14, 32'h0202_0202, 4'hF);
    apb_access(1'b0, APB_BASE + 12'h14, '0, 4'h0);
    expect_idle(JST_NONE, '0, '0);

    // Update-DR on the first TCK edge after the system reset pin rises
    rst_n = 1'b0;
    clear_shadows();
    tck_idle(4);
    regacc_scan(JCMD_WRITE, JTAG_BASE + 12'h60, 32'h6060_6060, 1'b1, status, cap_address, cap_data);
    executed_before = u_regs.jtag_log.size();
    rst_n = 1'b1;
    tck_cycle(1'b0, 1'b0, unused);
    jtag_poll_raw_any(status);
    $display("first edge after system reset: %s, %0d executed", status.name(),
             u_regs.jtag_log.size() - executed_before);
    if (status == JST_NONE) begin
      if (u_regs.jtag_log.size() != executed_before) begin
        fail("access reported not done was executed");
      end
      expect_idle(JST_NONE, '0, '0);
    end else begin
      jtag_outstanding = 1'b1;
      jtag_request = '{1'b1, JTAG_BASE + 12'h60, 32'h6060_6060, 4'hF, '0, 1'b0};
      jtag_checked = executed_before;
      check_answer(status, JTAG_BASE + 12'h60, '0);
    end
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h64, 32'h6464_6464, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h64, '0, 1'b0);
    jtag_poll();

    // TRST released, then the IR scan from the first edge and an access
    trst_pulse(40);
    expect_idle(JST_NONE, '0, '0);
    tck_cycle(1'b0, 1'b0, unused);
    select_instruction(IR_REGACC);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h64, '0, 1'b0);
    jtag_poll();

    // Test-Logic-Reset, left on the first edge
    for (int i = 0; i < 5; i++) begin
      tck_cycle(1'b1, 1'b0, unused);
    end
    expect_idle(JST_NONE, '0, '0);
    tck_cycle(1'b0, 1'b0, unused);
    select_instruction(IR_REGACC);
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h68, 32'h6868_6868, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h68, '0, 1'b0);
    jtag_poll();

    // IDCODE straight after TRST
    trst_pulse(40);
    expect_idle(JST_NONE, '0, '0);
    tck_idle(1);
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE after TRST %h", data_out[31:0]));
    end
    select_instruction(IR_REGACC);
  endtask

  task automatic jtag_poll_raw_any(output jtag_status_e status);
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    int unsigned           repeats;
    repeats = 0;
    do begin
      regacc_scan(JCMD_NOP, '0, '0, 1'b0, status, cap_address, cap_data);
      repeats++;
    end while (status == JST_PENDING && repeats < PENDING_LIMIT);
  endtask

  // TRST with TCK stopped and TMS high; TMS 0,1,1,0,0 must reach Shift-IR
  task automatic test_trst_shift_ir();
    logic [3:0] captured;
    logic       unused;
    tms = 1'b1;
    #15;
    trst_n = 1'b0;
    #25;
    trst_n = 1'b1;
    #3;
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    #1;
    if (tdo_en !== 1'b1) begin
      fail("not in Shift-IR after TMS 0,1,1,0,0");
    end
    for (int i = 0; i < 4; i++) begin
      tck_cycle(i == 3, IR_REGACC[i], captured[i]);
    end
    if (captured != 4'b0001) begin
      fail($sformatf("Capture-IR after TRST gave %b", captured));
    end
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    expect_idle(JST_NONE, '0, '0);
    jtag_access(JCMD_WRITE, JTAG_BASE + 12'h70, 32'h7070_7070, 1'b0);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h70, '0, 1'b0);
    jtag_poll();
  endtask

  // Random APB traffic until stopped
  bit apb_traffic_on;

  task automatic apb_traffic();
    @(negedge clk);
    while (apb_traffic_on) begin
      bit                    write;
      logic [REG_ADDR_W-1:0] addr;
      write = $urandom_range(1, 0) == 1;
      addr  = random_addr(APB_BASE);
      apb_access(write, addr, $urandom(), ($urandom_range(7, 0) == 0) ? 4'h7 : 4'hF);
      repeat ($urandom_range(3, 0)) @(negedge clk);
    end
  endtask

  task automatic random_jtag(input int unsigned count, input bit all_back_to_back);
    for (int i = 0; i < count; i++) begin
      jtag_cmd_e cmd;
      unique case ($urandom_range(5, 0))
        0, 1:    cmd = JCMD_WRITE;
        2, 3:    cmd = JCMD_READ;
        4:       cmd = JCMD_NOP;
        default: cmd = JCMD_NOP3;
      endcase
      jtag_access(cmd, random_addr(JTAG_BASE), $urandom(),
                  all_back_to_back || $urandom_range(1, 0) == 1);
      if (!all_back_to_back && $urandom_range(3, 0) == 0) begin
        tck_idle($urandom_range(20, 1));
      end
    end
    jtag_poll();
  endtask

  // Back-to-back scans at full TCK rate while APB traffic delays the register block
  task automatic test_back_to_back();
    u_regs.apb_delay_max  = 30;
    u_regs.jtag_delay_max = 60;
    apb_traffic_on = 1'b1;
    fork
      apb_traffic();
      begin
        random_jtag(150, 1'b1);
        apb_traffic_on = 1'b0;
      end
    join
    if (jtag_pending_scans == 0) begin
      fail("no scan captured pending, so the repeat path was not exercised");
    end
  endtask

  // TAP arcs that the plain scans leave out: Pause and Exit2 on both paths, a
  // capture with no shift, and Update-IR straight into Select-DR
  task automatic test_tap_paths();
    logic [63:0] data_out;
    logic        unused;
    pause_at = 1;
    select_instruction(IR_IDCODE);
    pause_at = 13;
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE through Pause-DR %h", data_out[31:0]));
    end
    select_instruction(IR_REGACC);
    pause_at = 20;
    test_jtag_basic();
    pause_at = -1;

    // Capture-IR to Exit1-IR keeps the captured 0001, which is IDCODE
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE after an empty IR scan %h", data_out[31:0]));
    end

    // Capture-DR to Exit1-DR
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    dr_scan(32, '0, 1'b0, data_out);
    if (data_out[31:0] != IDCODE) begin
      fail($sformatf("IDCODE after an empty DR scan %h", data_out[31:0]));
    end
    select_instruction(IR_REGACC);
    jtag_access(JCMD_READ, JTAG_BASE + 12'h10, '0, 1'b0);
    jtag_poll();
  endtask

  // The first capture after the power-up shows not done, and the first write runs
  task automatic test_powerup_tck_stopped();
    jtag_status_e          status;
    logic [REG_ADDR_W-1:0] cap_address;
    logic [REG_DATA_W-1:0] cap_data;
    regacc_scan(JCMD_WRITE, JTAG_BASE + 12'h14, 32'h1414_1414, 1'b0, status, cap_address, cap_data);
    if (status != JST_NONE || cap_address != '0 || cap_data != '0) begin
      fail($sformatf("first capture after power-up %s %h %h, expected JST_NONE 0 0", status.name(),
                     cap_address, cap_data));
    end
    check_answer(status, cap_address, cap_data);
    jtag_outstanding = 1'b1;
    jtag_request     = '{1'b1, JTAG_BASE + 12'h14, 32'h1414_1414, 4'hF, '0, 1'b0};
    jtag_poll();
    jtag_access(JCMD_READ, JTAG_BASE + 12'h14, '0, 1'b0);
    jtag_poll();
  endtask

  task automatic test_random_mix();
    u_regs.apb_delay_max  = $urandom_range(20, 0);
    u_regs.jtag_delay_max = $urandom_range(80, 0);
    apb_traffic_on = 1'b1;
    fork
      apb_traffic();
      begin
        random_jtag(250, 1'b0);
        apb_traffic_on = 1'b0;
      end
    join
  endtask

  // Main
  initial begin
    string       name;
    int unsigned seed;
    cycles = 0;
    errors = 0;
    apb_checked = 0;
    jtag_checked = 0;
    jtag_scans = 0;
    jtag_pending_scans = 0;
    pause_at = -1;
    apb_traffic_on = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) begin
      name = "random_mix";
    end
    if (name == "powerup_tck_stopped") begin
      power_up_tck_stopped();
    end else begin
      start_up();
    end
    case (name)
      "idcode_bypass":       test_idcode_bypass();
      "jtag_basic":          test_jtag_basic();
      "apb_basic":           test_apb_basic();
      "sys_reset_waiting":   test_reset_waiting(0);
      "trst_waiting":        test_reset_waiting(1);
      "tlr_waiting":         test_reset_waiting(2);
      "sys_reset_answered":  test_reset_answered(0);
      "trst_answered":       test_reset_answered(1);
      "tlr_answered":        test_reset_answered(2);
      "reset_tck_stopped":   test_reset_tck_stopped();
      "first_cycle":         test_first_cycle();
      "trst_shift_ir":       test_trst_shift_ir();
      "back_to_back":        test_back_to_back();
      "tap_paths":           test_tap_paths();
      "random_mix":          test_random_mix();
      "powerup_tck_stopped": test_powerup_tck_stopped();
      default:               fail($sformatf("unknown test %s", name));
    endcase
    repeat (20) @(negedge clk);
    $display("%0d JTAG scans (%0d pending), %0d JTAG and %0d APB accesses executed", jtag_scans,
             jtag_pending_scans, u_regs.jtag_log.size(), u_regs.apb_log.size());
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
