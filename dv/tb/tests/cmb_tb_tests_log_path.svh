// Diagnosis log path: records read back against the model's fail prediction

typedef struct packed {
  logic [31:0] word2;
  logic [31:0] word1;
  logic [31:0] word0;
} log_words_t;

log_words_t log_seen[NUM_MEMS][$];
int         log_full_count;
int         log_continues;

// One record from the head of the log, popped; returns 0 when the log is empty
task automatic log_take(output bit got);
  log_words_t record;
  int         mem;
  reg_read(REG_LOG_DATA0, record.word0);
  got = record.word0[31];
  if (!got) begin
    if (record.word0 !== '0) fail($sformatf("LOG_DATA0 %h without VALID", record.word0));
    return;
  end
  reg_read(REG_LOG_DATA1, record.word1);
  reg_read(REG_LOG_DATA2, record.word2);
  reg_write(REG_LOG_POP, 32'h1);
  mem = int'(record.word0[17:10]);
  if (mem >= NUM_MEMS) begin
    fail($sformatf("record of memory %0d beyond the table: %h", mem, record));
    return;
  end
  log_seen[mem].push_back(record);
endtask

// Drains the log while the test runs, answering LOG_FULL with CONTINUE once
// everything is drained, until DONE with an empty log
task automatic log_drain_until_done(input longint limit, input string what);
  logic [31:0] log_status;
  logic [31:0] status;
  logic [31:0] irq_status;
  longint      start;
  bit          got;
  start = cycle;
  forever begin
    reg_read(REG_LOG_STATUS, log_status);
    if (log_status[5:0] > 6'd32) fail($sformatf("%s: LOG_STATUS count %0d", what, log_status[5:0]));
    if (log_status[5:0] != 0) begin
      repeat (int'(log_status[5:0])) log_take(got);
    end else if (log_status[9]) begin
      log_full_count++;
      reg_read(REG_IRQ_STATUS, irq_status);
      if (irq_status[1] !== 1'b1) fail($sformatf("%s: LOG_FULL without IRQ_STATUS.LOG_FULL", what));
      reg_write(REG_IRQ_STATUS, 32'h2);
      if (log_status[8]) begin
        reg_write(REG_CTRL, CMD_CONTINUE);
        log_continues++;
      end
    end else begin
      reg_read(REG_STATUS, status);
      if (status[ST_DONE] && log_status[8]) begin
        reg_read(REG_LOG_STATUS, log_status);
        if (log_status[5:0] == 0) break;
      end
    end
    if (cycle - start > limit) begin
      fail($sformatf("%s: log not drained after %0d cycles (LOG_STATUS %h)", what, limit,
                     log_status));
      break;
    end
  end
endtask

// Records of each memory against the model, every field of every record, with
// the session of the model's launch order
task automatic log_check(input logic [NUM_MEMS-1:0] enables, input int mode, input int prog_sel,
                         input string what);
  logic [31:0]       result;
  logic [31:0]       sessions;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  int                wanted;
  int                prints;

  cmb_model_set_diag_mode(mode);
  for (int m = 0; m < NUM_MEMS; m++) begin
    wanted = enables[m] ? cmb_model_log_count(m) : 0;
    if (log_seen[m].size() != wanted) begin
      fail($sformatf("%s: mem %0d logged %0d records under program %0d, model %0d", what, m,
                     log_seen[m].size(), prog_sel, wanted));
    end
    read_result(m, result, col_fail);
    if (enables[m] && int'(result[25:16]) != cmb_model_pass_session(m, 1)) begin
      fail($sformatf("%s: mem %0d SESSION %0d, model %0d", what, m, result[25:16],
                     cmb_model_pass_session(m, 1)));
    end
    prints = 0;
    for (int r = 0; r < log_seen[m].size() && r < wanted; r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (96'(log_seen[m][r]) !== expected && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r,
                       record_text(96'(log_seen[m][r])), record_text(expected)));
      end
      if (!cmb_model_log_well_formed(96'(log_seen[m][r])) && prints++ < 5) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r, log_seen[m][r]));
      end
    end
  end
  reg_read(REG_SESSIONS, sessions);
  if (int'(sessions) != cmb_model_sessions()) begin
    fail($sformatf("%s: SESSIONS %0d, model %0d", what, sessions, cmb_model_sessions()));
  end
endtask

// Launch inputs of the model: the build's groups, MEM_EN and BUDGET
function automatic void model_launches(input logic [NUM_MEMS-1:0] enables, input int budget = 16'hFFFF);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(budget);
endfunction

task automatic log_run(input int prog_sel, input int mode, input string what,
                       input logic [NUM_MEMS-1:0] enables = ALL_MEMS);
  logic [31:0] status;
  int          total;
  for (int m = 0; m < NUM_MEMS; m++) log_seen[m].delete();
  log_full_count = 0;
  log_continues  = 0;
  model_launches(enables);
  predict_and_arm(enables, 1'b1);
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, 32'h300 | 32'(mode));
  clear_irq();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  log_drain_until_done(40 * model_total_ops(enables) + 200000, what);
  reg_read(REG_STATUS, status);
  if (status[ST_LOG_FULL] !== 1'b0) fail($sformatf("%s: LOG_FULL left set at the end", what));
  check_results(enables, 1'b0, what);
  log_check(enables, mode, prog_sel, what);
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) total += log_seen[m].size();
  $display("%s: %0d records, log full %0d times, %0d CONTINUE", what, total, log_full_count,
           log_continues);
  clear_irq();
endtask

task automatic test_log_path(input int seed);
  int                  total;
  logic [NUM_MEMS-1:0] dense;
  power_up();
  apb.idle_max = 1;
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after reset");
  reg_expect(REG_LOG_DATA0, 32'h0, '1, "LOG_DATA0 of an empty log");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after reset");
  reg_expect(REG_STATUS, 32'h0, 32'h40, "STATUS.LOG_FULL after reset");
  reg_write(REG_LOG_POP, 32'h1, 1'b1);
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after a refused pop of an empty log");

  // Full log with enough stuck cells to fill the log several times
  model_setup(2);
  for (int m = 0; m < NUM_MEMS; m++) begin
    cmb_model_random_faults(m, FAULT_STUCK_AT, 12, seed * 37 + m);
  end
  log_run(2, 2, "full log");
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) total += cmb_model_fail_read_count(m);
  if (total <= 40 || log_full_count == 0) fail($sformatf("full log: %0d fails, log full %0d times", total, log_full_count));

  // First fail of the same faults, with the records taken through JTAG. Set-up
  // and the result windows go by APB, because by JTAG they took most of the
  // test's simulated time.
  for (int m = 0; m < NUM_MEMS; m++) log_seen[m].delete();
  log_full_count = 0;
  log_continues  = 0;
  model_launches(ALL_MEMS);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(2, ALL_MEMS);
  reg_write(REG_MODE, 32'h301);
  clear_irq();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  use_jtag = 1'b1;
  log_drain_until_done(40 * model_total_ops(ALL_MEMS) + 200000, "first fail");
  use_jtag = 1'b0;
  reg_expect(REG_STATUS, 32'h0, 32'h40, "first fail: STATUS.LOG_FULL at the end");
  check_results(ALL_MEMS, 1'b0, "first fail");
  log_check(ALL_MEMS, 1, 2, "first fail");
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) total += log_seen[m].size();
  $display("first fail: %0d records by JTAG", total);
  clear_irq();

  // Go/no-go logs nothing
  log_run(2, 0, "go/no-go");

  // Every read of the last group's memories fails, so all its queues back up
  // behind a full log and the collector's round robin is under load
  model_setup(1);
  dense = '0;
  for (int m = (NUM_GROUPS - 1) * NUM_COLLARS; m < NUM_MEMS; m++) begin
    dense[m] = 1'b1;
    for (int a = 0; a < int'(MEM_TYPES[type_of(m)].depth); a++) begin
      void'(cmb_model_add_fault(m, FAULT_STUCK_AT, a, 0, 0, 0, 1, 0));
      void'(cmb_model_add_fault(m, FAULT_STUCK_AT, a, 1, 0, 0, 0, 0));
    end
  end
  log_run(1, 2, "dense full log", dense);

  // A word-oriented program, so that records carry loop iterations
  model_setup(4);
  for (int m = 0; m < NUM_MEMS; m++) begin
    cmb_model_random_faults(m, FAULT_STUCK_AT, 3, seed * 53 + m);
  end
  log_run(4, 2, "March LR word test, full log");
endtask

// Cycles in which at least three collar queues of the first group hold
// entries, so that a round-robin fault has a waiting queue to starve
int log_contended = 0;

always @(posedge clk) begin
  if ($countones(dut.g_group[0].u_group.u_collect.valid) >= 3) log_contended++;
end

// The memories of a group run in step, since their contexts start together
// and share every hold, so their fails meet only in the same op numbers. A
// ROM program starts with a write pass as long as the memory, which on tb_mix
// keeps tb's reads (ops 40 to 199 of MATS+) clear of rf's (from op 256) and
// buf's (from op 1,536). This program reads from the second op on instead,
// and the faulty words are the first FAIR_SPAN of each memory, so the three
// memories fail together from the start.
localparam int FAIR_SPAN = 64;

task automatic log_fairness_program();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 4, op_w(SRC_D), op_r(SRC_D),
                         op_r(SRC_D), op_r(SRC_D)));
  program_add(end_elem());
endtask

// Every read of the first FAIR_SPAN words of the chosen collars of the first
// group fails, in full-log mode
task automatic log_fairness_run(input logic [NUM_COLLARS-1:0] collars, input string what);
  logic [NUM_MEMS-1:0] busy;
  int                  span;
  log_fairness_program();
  model_setup(0);
  busy = '0;
  for (int c = 0; c < NUM_COLLARS; c++) begin
    if (!collars[c]) continue;
    busy[c] = 1'b1;
    span    = int'(MEM_TYPES[type_of(c)].depth);
    if (span > FAIR_SPAN) span = FAIR_SPAN;
    for (int a = 0; a < span; a++) begin
      void'(cmb_model_add_fault(c, FAULT_STUCK_AT, a, 0, 0, 0, 1, 0));
      void'(cmb_model_add_fault(c, FAULT_STUCK_AT, a, 1, 0, 0, 0, 0));
    end
  end
  log_contended = 0;
  log_run(0, 2, what, busy);
  $display("%s: %0d cycles with three or more queues holding entries", what, log_contended);
  if ($countones(collars) >= 3 && log_contended == 0) begin
    fail($sformatf("%s: never three queues with entries at once", what));
  end
endtask

// Round-robin bound of the collector under load. With collars 1 and 2 always
// busy, a higher collar (first run) or collar 0 (second run) must still be
// granted within NUM_COLLARS-1 grants of the others, which the collector's
// round-robin checker watches; the records are checked against the model.
task automatic test_log_fairness(input int seed);
  power_up();
  apb.idle_max = 1;
  log_fairness_run(NUM_COLLARS'('1) << 1, "collars above 0 failing");
  log_fairness_run(NUM_COLLARS'('1), "every collar failing");
endtask
