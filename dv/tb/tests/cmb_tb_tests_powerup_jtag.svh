// JTAG access after a power-up that kept TCK stopped through the system reset

// Polls allowed for an answer, of which the second normally finds it
localparam int POWERUP_JTAG_POLLS = 20;

// First Capture-DR after a TAP reset with no access open
task automatic powerup_jtag_first_capture(input string what, input logic [REG_ADDR_W-1:0] address,
                                          input logic [31:0] data, output bit ok);
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           read_data;
  jtag.regacc_scan(JCMD_WRITE, address, data, status, captured, read_data);
  ok = status == JST_NONE && captured == '0 && read_data == '0;
  if (!ok) begin
    fail($sformatf("%s: first capture %s address %03h data %h, expected NONE with address and data 0",
                   what, status.name(), captured, read_data));
  end
endtask

// Polls behind a request whose update went out in the scan before
task automatic powerup_jtag_answer(input string what, input logic [REG_ADDR_W-1:0] address,
                                   input logic [31:0] expected, output bit ok);
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           read_data;
  int                    polls;

  jtag.regacc_scan(JCMD_NOP, '0, '0, status, captured, read_data);
  polls = 1;
  if (status != JST_PENDING) begin
    fail($sformatf("%s: poll right behind the request captured %s, expected PENDING", what,
                   status.name()));
  end
  while (status == JST_PENDING && polls < POWERUP_JTAG_POLLS) begin
    jtag.regacc_scan(JCMD_NOP, '0, '0, status, captured, read_data);
    polls++;
  end

  ok = status == JST_OK && captured == address && read_data == expected;
  if (!ok) begin
    fail($sformatf("%s: after %0d polls status %s address %03h data %h, expected OK %03h %h", what,
                   polls, status.name(), captured, read_data, address, expected));
  end
endtask

// Answer of a BUDGET write, then read-backs over JTAG and APB
task automatic powerup_jtag_budget(input string what, input logic [31:0] value, output bit ok);
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           read_data;
  logic                  error;

  powerup_jtag_answer({what, ", write"}, REG_BUDGET, 32'h0, ok);
  if (!ok) return;
  budget_shadow = int'(value);

  jtag.regacc_scan(JCMD_READ, REG_BUDGET, '0, status, captured, read_data);
  if (status != JST_OK || captured != REG_BUDGET || read_data != '0) begin
    fail($sformatf("%s: read request captured %s %03h %h, expected the write's OK %03h 0", what,
                   status.name(), captured, read_data, REG_BUDGET));
  end
  powerup_jtag_answer({what, ", JTAG read"}, REG_BUDGET, value, ok);

  apb.read(REG_BUDGET, read_data, error);
  if (read_data !== value || error !== 1'b0) begin
    fail($sformatf("%s: APB read of BUDGET %h error %b, expected %h", what, read_data, error, value));
    ok = 1'b0;
  end
endtask

task automatic powerup_jtag_write(input string what, input logic [31:0] value, output bit ok);
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           read_data;
  jtag.regacc_scan(JCMD_WRITE, REG_BUDGET, value, status, captured, read_data);
  if (status != JST_OK || captured != REG_BUDGET) begin
    fail($sformatf("%s: write request captured %s %03h, expected the last read's OK %03h", what,
                   status.name(), captured, REG_BUDGET));
  end
  powerup_jtag_budget(what, value, ok);
endtask

task automatic test_powerup_jtag(input int seed);
  logic [31:0] data;
  logic        error;
  logic [15:0] budget_one, budget_two, budget_three;
  bit          ok;
  budget_one   = 16'($urandom_range(16'hFFFE, 1));
  budget_two   = ~budget_one;
  budget_three = 16'($urandom_range(16'hFFFE, 1));

  // Power-up with TCK held low and TMS high: TRST pulse, then the system reset
  if (tck !== 1'b0 || tms !== 1'b1) fail($sformatf("TCK %b TMS %b at power-up", tck, tms));
  rst_n = 1'b0;
  jtag.pulse_trst(40.0);
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check_en = 1'b1;
  wait_repair_ready();
  if (jtag.scans != 0 || tck !== 1'b0) fail("TCK ran before repair_ready");
  apb.read(REG_BUDGET, data, error);
  if (data !== 32'h0000_FFFF || error !== 1'b0) fail($sformatf("BUDGET %h after reset", data));

  // TCK starts: Test-Logic-Reset, REGACC, then a write and a second one
  jtag.reset_tap();
  jtag.select_regacc();
  powerup_jtag_first_capture("power-up", REG_BUDGET, 32'(budget_one), ok);
  powerup_jtag_budget("power-up", 32'(budget_one), ok);
  if (ok) powerup_jtag_write("power-up, second access", 32'(budget_two), ok);

  // TRST with TCK running, then an access
  jtag.pulse_trst_clocked(4);
  jtag.select_regacc();
  powerup_jtag_first_capture("TRST with TCK running", REG_BUDGET, 32'(budget_three), ok);
  powerup_jtag_budget("TRST with TCK running", 32'(budget_three), ok);
  $display("powerup_jtag: %0d scans", jtag.scans);
endtask
