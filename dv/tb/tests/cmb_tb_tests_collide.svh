// Requests that meet on one register or resource, each swept over the cycles around the meeting

// Edges at which irq and repair_ready were first seen changed. An edge number is the
// value of cycle that a process woken by that rising edge reads.
longint irq_rise_edges [$];
longint irq_fall_edges [$];
longint ready_rise_edges [$];
logic   irq_before = 1'b0;
logic   ready_before = 1'b0;

always @(posedge clk) begin
  if (irq === 1'b1 && irq_before !== 1'b1) irq_rise_edges.push_back(cycle);
  if (irq !== 1'b1 && irq_before === 1'b1) irq_fall_edges.push_back(cycle);
  if (repair_ready === 1'b1 && ready_before !== 1'b1) ready_rise_edges.push_back(cycle);
  irq_before   = irq;
  ready_before = repair_ready;
end

// Host timing, measured once per test. A write called at edge E shows at irq at
// edge E + apb_effect (APB) or E + jtag_effect (a REGACC write scan), so it was
// decided in the cycle that ends one edge earlier. We take every access of a
// master to be decided in the same cycle of its transfer, whatever its register
// and direction, and call E + apb_effect the access's landing edge. An event
// that irq shows at edge V was decided in the same cycle as an access landing
// at V. The two masters meet in one cycle when the APB call follows the scan's
// start by host_tie edges.
int apb_effect = 0;
int apb_complete = 0;
int jtag_effect = 0;
int host_tie = 0;

// First change of a kind after an edge: 0 irq rise, 1 irq fall, 2 repair_ready rise
function automatic longint change_after(input int kind, input longint after);
  if (kind == 0) begin
    foreach (irq_rise_edges[i]) if (irq_rise_edges[i] > after) return irq_rise_edges[i];
  end else if (kind == 1) begin
    foreach (irq_fall_edges[i]) if (irq_fall_edges[i] > after) return irq_fall_edges[i];
  end else begin
    foreach (ready_rise_edges[i]) if (ready_rise_edges[i] > after) return ready_rise_edges[i];
  end
  return -1;
endfunction

function automatic int changes_between(input int kind, input longint after, input longint upto);
  int count;
  count = 0;
  if (kind == 0) begin
    foreach (irq_rise_edges[i]) if (irq_rise_edges[i] > after && irq_rise_edges[i] <= upto) count++;
  end else begin
    foreach (irq_fall_edges[i]) if (irq_fall_edges[i] > after && irq_fall_edges[i] <= upto) count++;
  end
  return count;
endfunction

task automatic wait_change(input int kind, input longint after, input int limit,
                           output longint at_edge, input string what);
  at_edge = change_after(kind, after);
  for (int n = 0; n < limit && at_edge < 0; n++) begin
    // A little past the edge, so that the recorder above has seen it
    @(posedge clk);
    #0.1;
    at_edge = change_after(kind, after);
  end
  if (at_edge < 0) begin
    fail($sformatf("%s: no %s after edge %0d", what,
                   kind == 0 ? "irq rise" : kind == 1 ? "irq fall" : "repair_ready rise", after));
  end
endtask

// Polls REGACC with command none until the answer is no longer pending
task automatic jtag_answer(output jtag_status_e status, output logic [31:0] data);
  logic [11:0] captured;
  int          polls;
  polls = 0;
  do begin
    jtag.regacc_scan(JCMD_NOP, '0, '0, status, captured, data);
    polls++;
  end while (status == JST_PENDING && polls < 200);
endtask

// Latencies of a lone write from each master, through irq. IRQ_STATUS.ERROR is
// raised by a refused CTRL value and stays set, so IRQ_EN.ERROR drives irq.
task automatic collide_calibrate();
  longint       start;
  longint       at_edge;
  logic         error;
  logic [31:0]  data;
  logic [11:0]  captured;
  jtag_status_e status;

  apb.idle_max = 0;
  jtag.gap_max = 0.0;
  reg_write(REG_IRQ_EN, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'h3F);
  reg_write(REG_CTRL, 32'h3, 1'b1);
  reg_expect(REG_IRQ_STATUS, 32'h4, '1, "IRQ_STATUS after a refused command");
  repeat (5) @(posedge clk);

  // APB
  @(posedge clk);
  start = cycle;
  apb.write(REG_IRQ_EN, 32'h4, error);
  apb_complete = int'(cycle - start);
  wait_change(0, start, 100, at_edge, "APB calibration");
  apb_effect = int'(at_edge - start);
  reg_write(REG_IRQ_EN, 32'h0);

  // Clearing write, which must land as fast
  reg_write(REG_IRQ_EN, 32'h4);
  repeat (5) @(posedge clk);
  @(posedge clk);
  start = cycle;
  apb.write(REG_IRQ_STATUS, 32'h4, error);
  wait_change(1, start, 100, at_edge, "APB clear calibration");
  if (int'(at_edge - start) != apb_effect) begin
    fail($sformatf("a W1C write shows at irq after %0d edges, an IRQ_EN write after %0d",
                   at_edge - start, apb_effect));
  end
  reg_write(REG_IRQ_EN, 32'h0);
  reg_write(REG_CTRL, 32'h3, 1'b1);

  // JTAG, once the answer of the last JTAG access is in
  jtag_answer(status, data);
  repeat (5) @(posedge clk);
  @(posedge clk);
  start = cycle;
  jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h4, status, captured, data);
  wait_change(0, start, 2000, at_edge, "JTAG calibration");
  jtag_effect = int'(at_edge - start);
  jtag_answer(status, data);
  if (status != JST_OK) fail($sformatf("JTAG calibration write: %s", status.name()));
  reg_write(REG_IRQ_EN, 32'h0);

  host_tie = jtag_effect - apb_effect;
  $display("collide: an APB write completes %0d and shows %0d edges after its call", apb_complete,
           apb_effect);
  $display("collide: a JTAG write shows %0d edges after its scan starts, tie at %0d", jtag_effect,
           host_tie);
endtask

// Short user program on one memory: a write pass and a read pass of D (or not D)
task automatic collide_program(input bit failing);
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1,
                         op_r(failing ? SRC_ND : SRC_D)));
  program_add(end_elem());
endtask

// A JTAG write scan started at a clock edge
task automatic jtag_at_edge(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                            output longint start);
  logic [31:0]  unused;
  logic [11:0]  captured;
  jtag_status_e status;
  @(posedge clk);
  start = cycle;
  jtag.regacc_scan(JCMD_WRITE, addr, data, status, captured, unused);
endtask

// A timed JTAG write and an APB access called k edges after the scan starts
task automatic meet(input logic [REG_ADDR_W-1:0] jtag_addr, input logic [31:0] jtag_data,
                    input bit apb_write, input logic [REG_ADDR_W-1:0] apb_addr,
                    input logic [31:0] apb_data, input int k, output longint start,
                    output logic apb_error, output logic [31:0] apb_rdata,
                    output longint apb_done);
  logic [31:0]  data;
  logic [11:0]  captured;
  jtag_status_e status;
  @(posedge clk);
  start = cycle;
  fork
    jtag.regacc_scan(JCMD_WRITE, jtag_addr, jtag_data, status, captured, data);
    begin
      repeat (k) @(posedge clk);
      if (apb_write) apb.write(apb_addr, apb_data, apb_error);
      else apb.read(apb_addr, apb_rdata, apb_error);
      apb_done = cycle;
    end
  join
endtask

// APB and JTAG write one register around the cycle they meet in: the later
// write stays, and in one cycle APB goes first
task automatic test_collide_hosts(input int seed);
  power_up();
  collide_calibrate();
  for (int k = host_tie - 4; k <= host_tie + 4; k++) begin
    longint       start;
    longint       apb_at;
    longint       jtag_at;
    longint       rise;
    longint       fall;
    longint       done;
    logic         error;
    logic [31:0]  value;
    logic [31:0]  unused;
    logic [31:0]  expected;
    jtag_status_e status;
    string        what;
    what = $sformatf("IRQ_EN by APB at %0d from the tie", k - host_tie);

    reg_write(REG_IRQ_EN, 32'h0);
    repeat (10) @(posedge clk);
    meet(REG_IRQ_EN, 32'h1, 1'b1, REG_IRQ_EN, 32'h4, k, start, error, unused, done);
    jtag_answer(status, unused);
    reg_read(REG_IRQ_EN, value);
    apb_at   = start + k + apb_effect;
    jtag_at  = start + jtag_effect;
    expected = apb_at <= jtag_at ? 32'h1 : 32'h4;
    rise     = change_after(0, start);
    fall     = change_after(1, start);
    $display("%s: APB due at %0d, JTAG at %0d, irq rose at %0d and fell at %0d, IRQ_EN %h", what,
             apb_at - start, jtag_at - start, rise - start, fall < 0 ? -1 : fall - start, value);

    if (error !== 1'b0) fail($sformatf("%s: APB error", what));
    if (status != JST_OK) fail($sformatf("%s: JTAG %s", what, status.name()));
    if (value !== expected) fail($sformatf("%s: IRQ_EN %h, expected %h", what, value, expected));

    // APB first: irq pulses from the APB write to the JTAG one, which waits
    // at most one APB access
    if (apb_at <= jtag_at) begin
      if (rise != apb_at) fail($sformatf("%s: APB write shown at %0d, due at %0d",
                                         what, rise - start, apb_at - start));
      if (fall < jtag_at + (apb_at == jtag_at ? 1 : 0) || fall > jtag_at + apb_effect) begin
        fail($sformatf("%s: JTAG write shown at %0d, due at %0d", what, fall - start, jtag_at - start));
      end
    end else if (rise < apb_at || (fall > 0 && fall > rise)) begin
      fail($sformatf("%s: irq rose at %0d and fell at %0d, so JTAG did not go first",
                     what, rise - start, fall - start));
    end
  end

  // Two APB writes back to back (4, then 5) and a JTAG write of 1 that arrives
  // from the cycle of the second to the cycle of the first: a waiting JTAG
  // request goes before the second APB access
  for (int k = host_tie - apb_complete - 1; k <= host_tie; k++) begin
    longint       start;
    longint       second_at;
    longint       jtag_at;
    longint       fall;
    logic         error;
    logic [31:0]  value;
    logic [31:0]  data;
    logic [31:0]  expected;
    logic [11:0]  captured;
    jtag_status_e status;
    string        what;
    what = $sformatf("IRQ_EN by two APB writes, the first at %0d from the tie", k - host_tie);

    reg_write(REG_IRQ_EN, 32'h0);
    repeat (10) @(posedge clk);
    @(posedge clk);
    start = cycle;
    fork
      jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h1, status, captured, data);
      begin
        repeat (k) @(posedge clk);
        apb.write(REG_IRQ_EN, 32'h4, error);
        apb.write(REG_IRQ_EN, 32'h5, error);
      end
    join
    jtag_answer(status, data);
    reg_read(REG_IRQ_EN, value);
    second_at = start + k + apb_complete + apb_effect;
    jtag_at   = start + jtag_effect;
    expected  = second_at <= jtag_at ? 32'h1 : 32'h5;
    fall      = change_after(1, start);
    $display("%s: second APB due at %0d, JTAG at %0d, irq fell at %0d, IRQ_EN %h", what, second_at - start,
             jtag_at - start, fall < 0 ? -1 : fall - start, value);
    if (status != JST_OK) fail($sformatf("%s: JTAG %s", what, status.name()));
    if (value !== expected) fail($sformatf("%s: IRQ_EN %h, expected %h", what, value, expected));
    if (expected == 32'h5 && (fall < jtag_at || fall >= second_at + apb_effect)) begin
      fail($sformatf("%s: JTAG write shown at %0d, not between the APB writes", what, fall - start));
    end
  end
endtask

// Drains the log and continues after every fill, until DONE
task automatic collide_drain_to_done(input string what);
  logic [31:0] status;
  longint      start;
  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[ST_LOG_FULL] === 1'b1) begin
      diag_drain_now(what);
      reg_write(REG_CTRL, CMD_CONTINUE);
    end else if (status[ST_DONE] === 1'b1) begin
      diag_drain_now(what);
      break;
    end
    if (cycle - start > 400000) begin
      fail($sformatf("%s: not done after %0d cycles (STATUS %h)", what, cycle - start, status));
      break;
    end
  end
endtask

// A clearing write to IRQ_STATUS or ERROR around the event that sets the bit,
// and reads of STATUS and IRQ_STATUS around it
task automatic test_collide_w1c(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [31:0]         value;
  logic [31:0]         unused;
  logic                error;
  longint              start;
  longint              done;
  longint              at_edge;
  int                  done_at;
  int                  error_at;
  int                  full_at;
  jtag_status_e        status;
  elem_t               elem;

  power_up();
  collide_calibrate();
  enables = NUM_MEMS'(1);
  collide_program(1'b0);
  model_setup(0);
  host_setup(0, enables);
  reg_write(REG_IRQ_EN, 32'h1);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'h3F);

  // DONE of a lone run, started by JTAG
  predict_and_arm(enables, 1'b0);
  jtag_at_edge(REG_CTRL, CMD_START, start);
  wait_change(0, start, 5000, at_edge, "DONE calibration");
  done_at = int'(at_edge - start);
  jtag_answer(status, unused);
  check_results(enables, 1'b0, "W1C calibration run");
  $display("collide: DONE shows at irq %0d edges after the START scan starts", done_at);

  // Clearing write to IRQ_STATUS.DONE, set by the run before
  for (int k = done_at - apb_effect - 3; k <= done_at - apb_effect + 3; k++) begin
    longint clear_at;
    string  what;
    what = $sformatf("IRQ_STATUS clear at %0d from DONE", k + apb_effect - done_at);
    reg_expect(REG_IRQ_STATUS, 32'h1, 32'h1, {what, ": DONE set before"});
    predict_and_arm(enables, 1'b0);
    meet(REG_CTRL, CMD_START, 1'b1, REG_IRQ_STATUS, 32'h1, k, start, error, unused, done);
    jtag_answer(status, unused);
    wait_status(ST_DONE, 1'b1, 5000, value, 5);
    reg_read(REG_IRQ_STATUS, value);
    clear_at = start + k + apb_effect;
    at_edge  = change_after(1, start);
    $display("%s: irq fell at %0d, rose at %0d, IRQ_STATUS %h", what, at_edge < 0 ? -1 : at_edge - start,
             change_after(0, start) < 0 ? -1 : change_after(0, start) - start, value);
    if (clear_at <= start + done_at) begin
      if (value[0] !== 1'b1) fail($sformatf("%s: IRQ_STATUS.DONE cleared, the event must win", what));
    end else if (value[0] !== 1'b0) begin
      fail($sformatf("%s: IRQ_STATUS.DONE set after a clear that followed DONE", what));
    end
    if (clear_at < start + done_at && change_after(0, start) != start + done_at) begin
      fail($sformatf("%s: DONE shown at %0d, %0d in the lone run", what,
                     change_after(0, start) - start, done_at));
    end
    if (clear_at == start + done_at && at_edge > 0 && at_edge <= start + done_at + 5) begin
      fail($sformatf("%s: irq fell at %0d in the cycle of DONE", what, at_edge - start));
    end
    if (op_seen[0] != op_expected[0] || status != JST_OK) begin
      fail($sformatf("%s: %0d of %0d ops, START %s", what, op_seen[0], op_expected[0], status.name()));
    end
    if (value[0] !== 1'b1) begin
      // DONE again for the next round
      predict_and_arm(enables, 1'b0);
      reg_write(REG_CTRL, CMD_START);
      wait_status(ST_DONE, 1'b1, 5000, value, 5);
    end
  end

  // Reads of IRQ_STATUS and STATUS include the events of their own cycle
  for (int index = 0; index < 2; index++) begin
    for (int k = done_at - apb_effect - 3; k <= done_at - apb_effect + 3; k++) begin
      logic [REG_ADDR_W-1:0] addr;
      string                 what;
      bit                    shown;
      longint                landing;
      addr = index == 0 ? REG_IRQ_STATUS : REG_STATUS;
      what = $sformatf("%s read landing at %0d from DONE", index == 0 ? "IRQ_STATUS" : "STATUS",
                       k + apb_effect - done_at);
      reg_write(REG_IRQ_STATUS, 32'h1);
      predict_and_arm(enables, 1'b0);
      meet(REG_CTRL, CMD_START, 1'b0, addr, '0, k, start, error, value, done);
      jtag_answer(status, unused);
      wait_status(ST_DONE, 1'b1, 5000, unused, 5);
      at_edge = change_after(0, start);
      landing = start + k + apb_effect;
      shown   = index == 0 ? value[0] : value[ST_DONE];
      $display("%s: read completed at %0d, DONE at irq %0d, read %h",
               what, done - start, at_edge - start, value);
      if (at_edge != start + done_at) fail($sformatf("%s: DONE at %0d, %0d in the lone run",
                                                     what, at_edge - start, done_at));
      if (landing >= at_edge && shown !== 1'b1) fail($sformatf("%s: DONE of the read's own cycle missing",
                                                               what));
      if (landing < at_edge && shown !== 1'b0) fail($sformatf("%s: DONE read before its cycle", what));
      if (index == 1 && value[ST_BUSY] !== !shown) fail($sformatf("%s: STATUS %h, BUSY and DONE",
                                                                  what, value));
    end
  end

  // Clearing writes to IRQ_STATUS.ERROR and ERROR.PROG_ERR around a program
  // error, and reads of ERROR there; the program's one element has a reserved kind
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D));
  elem.kind = KIND_RSVD;
  program_clear();
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  host_program(0);
  predict_and_arm('0, 1'b0);
  reg_write(REG_IRQ_EN, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'h3F);
  jtag_at_edge(REG_CTRL, CMD_START, start);
  wait_change(0, start, 5000, at_edge, "program error calibration");
  error_at = int'(at_edge - start);
  jtag_answer(status, unused);
  reg_expect(REG_ERROR, 32'h1, '1, "ERROR after the calibration START");
  $display("collide: PROG_ERR shows at irq %0d edges after the START scan starts", error_at);

  for (int index = 0; index < 3; index++) begin
    for (int k = error_at - apb_effect - 3; k <= error_at - apb_effect + 3; k++) begin
      logic [REG_ADDR_W-1:0] addr;
      logic [31:0]           bit_value;
      longint                clear_at;
      string                 what;
      addr      = index == 0 ? REG_IRQ_STATUS : REG_ERROR;
      bit_value = index == 0 ? 32'h4 : 32'h1;
      what = $sformatf("%s %s at %0d from PROG_ERR", index == 0 ? "IRQ_STATUS" : "ERROR",
                       index == 2 ? "read" : "clear", k + apb_effect - error_at);
      if (index == 2) begin
        reg_write(REG_ERROR, 32'h3F);
        reg_write(REG_IRQ_STATUS, 32'h4);
        meet(REG_CTRL, CMD_START, 1'b0, REG_ERROR, '0, k, start, error, value, done);
        jtag_answer(status, unused);
        repeat (50) @(posedge clk);
        clear_at = start + k + apb_effect;
        $display("%s: ERROR reads %h", what, value);
        if (change_after(0, start) != start + error_at) begin
          fail($sformatf("%s: PROG_ERR at %0d, %0d in the lone run",
                         what, change_after(0, start) - start, error_at));
        end
        if (clear_at >= start + error_at && value !== 32'h1) begin
          fail($sformatf("%s: PROG_ERR of the read's own cycle missing", what));
        end
        if (clear_at < start + error_at && value !== 32'h0) fail($sformatf("%s: PROG_ERR read before its cycle",
                                                                           what));
        continue;
      end

      // Both bits set by an untimed START first
      reg_write(REG_CTRL, CMD_START);
      repeat (50) @(posedge clk);
      reg_expect(REG_ERROR, 32'h1, '1, {what, ": ERROR before"});
      reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, {what, ": IRQ_STATUS before"});
      if (index == 1) reg_write(REG_IRQ_STATUS, 32'h4);
      meet(REG_CTRL, CMD_START, 1'b1, addr, bit_value, k, start, error, unused, done);
      jtag_answer(status, unused);
      repeat (50) @(posedge clk);
      reg_read(addr, value);
      clear_at = start + k + apb_effect;
      $display("%s: %03h reads %h", what, addr, value);
      if (index == 1 && change_after(0, start) != start + error_at) begin
        fail($sformatf("%s: PROG_ERR at %0d, %0d in the lone run", what, change_after(0, start) - start,
                       error_at));
      end
      if (clear_at <= start + error_at && (value & bit_value) === '0) begin
        fail($sformatf("%s: bit cleared, the event must win", what));
      end
      if (clear_at > start + error_at && (value & bit_value) !== '0) begin
        fail($sformatf("%s: bit set after a clear that followed the event", what));
      end
      reg_expect(REG_STATUS, 32'h0, 32'h3, {what, ": STATUS"});
    end
  end
  reg_write(REG_ERROR, 32'h3F);

  // Clearing write to IRQ_STATUS.LOG_FULL around the first fill of the log.
  // Memory 0 reads not D three times over, so the log fills again later.
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND));
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd3;
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  host_setup(0, enables);
  set_diag_mode(DIAG_FULL_LOG);
  reg_write(REG_IRQ_EN, 32'h2);
  reg_write(REG_IRQ_STATUS, 32'h7);
  predict_and_arm(enables, 1'b1);
  jtag_at_edge(REG_CTRL, CMD_START, start);
  wait_change(0, start, 5000, at_edge, "LOG_FULL calibration");
  full_at = int'(at_edge - start);
  jtag_answer(status, unused);
  collide_drain_to_done("LOG_FULL calibration");
  $display("collide: LOG_FULL shows at irq %0d edges after the START scan starts", full_at);
  for (int k = full_at - apb_effect - 3; k <= full_at - apb_effect + 3; k++) begin
    longint clear_at;
    string  what;
    what = $sformatf("IRQ_STATUS clear at %0d from LOG_FULL", k + apb_effect - full_at);
    reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, {what, ": LOG_FULL set before"});
    predict_and_arm(enables, 1'b1);
    meet(REG_CTRL, CMD_START, 1'b1, REG_IRQ_STATUS, 32'h2, k, start, error, unused, done);
    jtag_answer(status, unused);
    repeat (50) @(posedge clk);
    reg_read(REG_IRQ_STATUS, value);
    clear_at = start + k + apb_effect;
    $display("%s: IRQ_STATUS %h", what, value);
    if (clear_at < start + full_at && change_after(0, start) != start + full_at) begin
      fail($sformatf("%s: LOG_FULL at %0d, %0d in the lone run",
                     what, change_after(0, start) - start, full_at));
    end
    if (clear_at <= start + full_at && value[1] !== 1'b1) begin
      fail($sformatf("%s: IRQ_STATUS.LOG_FULL cleared, the event must win", what));
    end
    if (clear_at > start + full_at && value[1] !== 1'b0) begin
      fail($sformatf("%s: IRQ_STATUS.LOG_FULL set after a later clear", what));
    end
    collide_drain_to_done(what);
    reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, {what, ": LOG_FULL after a later fill"});
  end
endtask
