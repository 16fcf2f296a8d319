// Diagnosis log: draining over APB and JTAG, log-full holds, records against the model

// Records taken from the log, per memory in the order they came out
bit [95:0] diag_seen [NUM_MEMS][$];
bit        diag_via_jtag = 1'b0;
int        diag_records = 0;
int        diag_fills = 0;
int        diag_bad = 0;

// Cycles in which a latency-1 and a latency-3 memory both saw failing read data
int        fail_coincidences = 0;

always @(negedge clk) begin
  bit fast;
  bit slow;
  fast = 1'b0;
  slow = 1'b0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (fail_cycle[m] == cycle - 1) begin
      if (MEM_TYPES[type_of(m)].latency == 1) fast = 1'b1;
      if (MEM_TYPES[type_of(m)].latency == 3) slow = 1'b1;
    end
  end
  if (fast && slow) fail_coincidences++;
end

function automatic string record_text(input bit [95:0] record);
  return $sformatf("session %0d mem %0d addr %0d elem %0d iter %0d op %0d bits %0d..%0d count %0d",
                   record[9:0], record[17:10], record[30:18], record[37:32], record[47:38],
                   record[50:48], record[71:64], record[79:72], record[83:80]);
endfunction

function automatic void diag_forget();
  for (int m = 0; m < NUM_MEMS; m++) diag_seen[m].delete();
  diag_records = 0;
  diag_fills   = 0;
  diag_bad     = 0;
endfunction

function automatic void diag_take(input logic [95:0] record);
  int mem;
  diag_records++;
  if ($isunknown(record)) begin
    fail($sformatf("log record %0d has unknown bits: %h", diag_records, record));
    diag_bad++;
    return;
  end
  mem = int'(record[17:10]);
  if (mem >= NUM_MEMS) begin
    fail($sformatf("log record %0d names memory %0d: %s", diag_records, mem, record_text(record)));
    diag_bad++;
    return;
  end
  diag_seen[mem].push_back(record);
endfunction

// JTAG requests run back to back, one scan each. The scan that carries a
// request captures the answer of the one before, and a scan that captured
// pending started nothing, so its request goes out again in the next scan.
int diag_jtag_idle = 0;
int diag_jtag_scans = 0;
int diag_jtag_pending = 0;

typedef struct {
  jtag_cmd_e             command;
  logic [REG_ADDR_W-1:0] addr;
  logic [31:0]           data;
} jtag_request_t;

task automatic jtag_burst(input jtag_request_t requests[$], output logic [31:0] answers[$]);
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           read_data;
  int                    issued;
  int                    scans;

  while (jtag.access_busy) #(jtag.half_period);
  jtag.access_busy = 1'b1;
  answers.delete();
  issued = 0;
  scans  = 0;
  while (answers.size() < requests.size() && scans < 8 * requests.size() + 200) begin
    if (issued < requests.size()) begin
      jtag.regacc_scan(requests[issued].command, requests[issued].addr, requests[issued].data,
                       status, captured, read_data);
    end else begin
      jtag.regacc_scan(JCMD_NOP, '0, '0, status, captured, read_data);
    end
    scans++;
    diag_jtag_scans++;
    if (diag_jtag_idle > 0) jtag.idle(diag_jtag_idle);
    if (status == JST_PENDING) begin
      diag_jtag_pending++;
      continue;
    end
    if (issued > answers.size()) begin
      if (status != JST_OK || captured !== requests[answers.size()].addr) begin
        fail($sformatf("jtag burst: answer %0d for %03h is %s from %03h", answers.size(),
                       requests[answers.size()].addr, status.name(), captured));
      end
      answers.push_back(read_data);
    end
    if (issued < requests.size()) issued++;
  end
  if (answers.size() < requests.size()) fail("jtag burst: answers missing");
  jtag.access_busy = 1'b0;
endtask

task automatic diag_status_read(output logic [31:0] value);
  jtag_request_t requests[$];
  logic [31:0]   answers[$];
  if (diag_via_jtag) begin
    requests.push_back('{JCMD_READ, REG_LOG_STATUS, '0});
    jtag_burst(requests, answers);
    value = answers.size() > 0 ? answers[0] : '0;
  end else begin
    reg_read(REG_LOG_STATUS, value);
  end
  if (value[7:6] !== 2'b0 || value[31:10] !== '0 || value[5:0] > 6'd32) begin
    fail($sformatf("LOG_STATUS %h", value));
  end
endtask

// Takes count records from the head of the log
task automatic diag_pop(input int count);
  jtag_request_t requests[$];
  logic [31:0]   answers[$];
  logic [95:0]   record;
  if (diag_via_jtag) begin
    for (int r = 0; r < count; r++) begin
      requests.push_back('{JCMD_READ, REG_LOG_DATA0, '0});
      requests.push_back('{JCMD_READ, REG_LOG_DATA1, '0});
      requests.push_back('{JCMD_READ, REG_LOG_DATA2, '0});
      requests.push_back('{JCMD_WRITE, REG_LOG_POP, 32'h1});
    end
    jtag_burst(requests, answers);
    for (int r = 0; r < count && 4 * r + 2 < answers.size(); r++) begin
      diag_take({answers[4*r+2], answers[4*r+1], answers[4*r]});
    end
  end else begin
    for (int r = 0; r < count; r++) begin
      reg_read(REG_LOG_DATA0, record[31:0]);
      reg_read(REG_LOG_DATA1, record[63:32]);
      reg_read(REG_LOG_DATA2, record[95:64]);
      reg_write(REG_LOG_POP, 32'h1);
      diag_take(record);
    end
  end
endtask

// TRST with TCK stopped right after a LOG_POP went out by JTAG: the pop
// completes once and its answer is lost, and the record it removed was read
// before it
task automatic diag_trst_after_pop();
  jtag_request_t         requests[$];
  logic [31:0]           answers[$];
  logic [31:0]           log_status;
  jtag_status_e          status;
  logic [REG_ADDR_W-1:0] captured;
  logic [31:0]           unused;
  diag_status_read(log_status);
  if (log_status[5:0] != 0) begin
    requests.push_back('{JCMD_READ, REG_LOG_DATA0, '0});
    requests.push_back('{JCMD_READ, REG_LOG_DATA1, '0});
    requests.push_back('{JCMD_READ, REG_LOG_DATA2, '0});
    jtag_burst(requests, answers);
    jtag.regacc_scan(JCMD_WRITE, REG_LOG_POP, 32'h1, status, captured, unused);
    if (answers.size() == 3) diag_take({answers[2], answers[1], answers[0]});
  end
  #(200.0);
  jtag.pulse_trst(30.0);
  jtag.select_regacc();
  $display("TRST at cycle %0d with %0d records in the log", cycle, log_status[5:0]);
endtask

// Pops until LOG_STATUS shows everything drained
task automatic diag_drain_now(input string what);
  logic [31:0] log_status;
  longint      start;
  start = cycle;
  forever begin
    diag_status_read(log_status);
    if (log_status[5:0] != 0) diag_pop(int'(log_status[5:0]));
    else if (log_status[LOG_DRAINED] === 1'b1) break;
    if (cycle - start > 200000) begin
      fail($sformatf("%s: LOG_STATUS %h, not drained", what, log_status));
      break;
    end
  end
endtask

task automatic diag_wait_full(input longint limit, input string what);
  logic [31:0] status;
  wait_status(ST_LOG_FULL, 1'b1, limit, status, 5);
endtask

// After ABORT: each memory's records are the model's first ones, one for
// every failing read seen at the pins
task automatic diag_compare_prefix(input logic [NUM_MEMS-1:0] enables, input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    cmb_model_set_session(m, int'(result[25:16]));
    if (diag_seen[m].size() != (enables[m] ? fail_reads[m] : 0)) begin
      fail($sformatf("%s: mem %0d exported %0d records for %0d failing reads", what, m,
                     diag_seen[m].size(), fail_reads[m]));
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (diag_seen[m][r] !== expected) begin
        fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r,
                       record_text(diag_seen[m][r]), record_text(expected)));
        break;
      end
    end
  end
endtask

// Drains the log until the test is done and every queue is empty. Each time
// the log fills, the op counts must stand still until CONTINUE, which is
// written only once LOG_STATUS shows everything drained. With early_continue
// the first fill also gets a CONTINUE with records still pending, which must
// leave the engine held.
bit diag_trst_request = 1'b0;

task automatic diag_drain(input longint limit, input bit early_continue, input string what,
                         input bit wait_for_full = 1'b0, input int hold_cycles = 40);
  logic [31:0] log_status;
  logic [31:0] status;
  logic [31:0] irq_status;
  int          held [NUM_MEMS];
  bit          holding;
  bit          early_done;
  longint      start;

  start      = cycle;
  holding    = 1'b0;
  early_done = !early_continue;
  forever begin
    if (diag_trst_request) begin
      diag_trst_after_pop();
      diag_trst_request = 1'b0;
    end
    reg_read(REG_STATUS, status);

    // A fill: let the ops in flight land, then nothing may move
    if (status[ST_LOG_FULL] === 1'b1 && !holding) begin
      holding = 1'b1;
      diag_fills++;
      repeat (hold_cycles) @(posedge clk);
      for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
      monitor_quiet = 1'b1;
      reg_read(REG_IRQ_STATUS, irq_status);
      if (irq_status[1] !== 1'b1) fail($sformatf("%s: IRQ_STATUS %h with the log full", what, irq_status));
      if (irq !== 1'b1) fail($sformatf("%s: irq low with the log full", what));
      reg_write(REG_IRQ_STATUS, 32'h2);
      if (!early_done) begin
        reg_write(REG_CTRL, CMD_CONTINUE);
        repeat (60) @(posedge clk);
        reg_read(REG_STATUS, status);
        if (status[ST_LOG_FULL] !== 1'b1) begin
          fail($sformatf("%s: CONTINUE with records pending released the hold", what));
        end
        early_done = 1'b1;
      end
    end

    // With wait_for_full nothing is read before the first fill or the end
    if (wait_for_full && !holding && diag_fills == 0 && status[ST_DONE] !== 1'b1) begin
      repeat (10) @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: log never filled in %0d cycles", what, limit));
        break;
      end
      continue;
    end

    diag_status_read(log_status);
    if (log_status[5:0] != 0) diag_pop(int'(log_status[5:0]));

    if (holding) begin
      diag_status_read(log_status);
      if (log_status[LOG_DRAINED] === 1'b1 && log_status[5:0] == 0) begin
        for (int m = 0; m < NUM_MEMS; m++) begin
          if (op_seen[m] != held[m]) begin
            fail($sformatf("%s: mem %0d moved from op %0d to %0d while the log was full", what, m,
                           held[m], op_seen[m]));
          end
        end
        monitor_quiet = 1'b0;
        holding = 1'b0;
        reg_write(REG_CTRL, CMD_CONTINUE);
      end
      continue;
    end

    if (status[ST_DONE] === 1'b1) begin
      diag_status_read(log_status);
      if (log_status[LOG_DRAINED] === 1'b1 && log_status[5:0] == 0) break;
    end
    if (cycle - start > limit) begin
      fail($sformatf("%s: log not drained after %0d cycles (STATUS %h, LOG_STATUS %h)", what, limit,
                     status, log_status));
      break;
    end
  end
  monitor_quiet = 1'b0;
endtask

// Each memory's records against the model, in order, with the session from
// the result window
task automatic diag_compare(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                           input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  int                count;
  int                prints;
  int                total;

  cmb_model_set_diag_mode(int'(mode));
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    cmb_model_set_session(m, int'(result[25:16]));
    count  = enables[m] ? cmb_model_log_count(m) : 0;
    prints = 0;
    for (int r = 0; r < diag_seen[m].size() && r < count; r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (diag_seen[m][r] !== expected && prints < 5) begin
        fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r,
                       record_text(diag_seen[m][r]), record_text(expected)));
        prints++;
      end
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      if (!cmb_model_log_well_formed(diag_seen[m][r]) && prints < 5) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r, diag_seen[m][r]));
        prints++;
      end
    end
    if (diag_seen[m].size() != count) begin
      fail($sformatf("%s: mem %0d exported %0d records, model %0d", what, m, diag_seen[m].size(),
                     count));
    end
    if (mode == DIAG_FULL_LOG && enables[m] && fail_reads[m] != count) begin
      fail($sformatf("%s: mem %0d saw %0d failing reads at the pins, model %0d", what, m,
                     fail_reads[m], count));
    end
    total += count;
  end
  $display("%s: %0d records exported, %0d predicted, %0d log fills", what, diag_records, total,
           diag_fills);
endtask

task automatic set_diag_mode(input diag_mode_e mode);
  reg_write(REG_MODE, 32'h300 | 32'(mode));
endtask

// One run: model, set-up, START, drain until done, results and records
task automatic run_diag(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                        input diag_mode_e mode, input string what,
                        input bit early_continue = 1'b0, input bit wait_for_full = 1'b0,
                        input int hold_cycles = 40);
  logic [31:0] status;
  longint      limit;
  predict_and_arm(enables, 1'b1);
  host_setup(prog_sel, enables);
  set_diag_mode(mode);
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) limit += (diag_via_jtag ? 5000 : 2500) * cmb_model_fail_read_count(m);
  end
  diag_drain(limit, early_continue, what, wait_for_full, hold_cycles);
  reg_read(REG_STATUS, status);
  check_results(enables, 1'b0, what);
  diag_compare(enables, mode, what);
  clear_irq();
endtask

// Writes D, then a loop whose reads mostly expect the inverse, so that nearly
// every read fails. Each memory fails 7 reads per word and iteration.
function automatic void build_failing_program(input int iterations);
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 8, op_r(SRC_ND), op_r(SRC_D),
                    op_r(SRC_ND, 1'b1), op_r(SRC_ND), op_r(SRC_D), op_r(SRC_ND), op_r(SRC_ND),
                    op_r(SRC_ND));
  elem.hammer_count = 8'd2;
  elem.loop_begin   = 1'b1;
  elem.loop_end     = 1'b1;
  elem.loop_count   = 8'(iterations);
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(end_elem());
endfunction

// Stuck-at faults so that syndromes differ from word to word
task automatic inject_stuck_faults(input int seed, input int per_memory);
  for (int m = 0; m < NUM_MEMS; m++) begin
    cmb_model_random_faults(m, FAULT_STUCK_AT, per_memory, seed * 977 + m);
  end
endtask

// Volume: every memory fails about 7 reads per word per iteration, drained
// through APB or JTAG while the test runs
task automatic test_diag_volume(input bit via_jtag, input int seed,
                                input logic [NUM_MEMS-1:0] enables);
  int iterations;
  int most;
  int most_mem;
  power_up();
  apb.idle_max = 0;
  if (!$value$plusargs("DIAG_ITER=%d", iterations)) iterations = 23;
  if (!$value$plusargs("JTAG_IDLE=%d", diag_jtag_idle)) diag_jtag_idle = 0;
  diag_via_jtag = via_jtag;
  build_failing_program(iterations);
  model_setup(0);
  inject_stuck_faults(seed, 3);
  run_diag(0, enables, DIAG_FULL_LOG, via_jtag ? "volume by JTAG" : "volume by APB", 1'b1);

  most     = 0;
  most_mem = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] && diag_seen[m].size() > most) begin
      most     = diag_seen[m].size();
      most_mem = m;
    end
  end
  $display("FIGURE diagnosis: %0d fails in the session of mem %0d, %0d records in all, %0d log fills, exported by %s",
           most, most_mem, diag_records, diag_fills, via_jtag ? "JTAG" : "APB");
  if (via_jtag) begin
    $display("JTAG: %0d scans, %0d captured pending, %0d idle TCK after each", diag_jtag_scans,
             diag_jtag_pending, diag_jtag_idle);
  end
endtask

// Memories that fail every read: the latency-1 and latency-3 collars of the
// build fail in the same cycles
task automatic test_diag_same_cycle(input int seed);
  int iterations;
  power_up();
  if (!$value$plusargs("DIAG_ITER=%d", iterations)) iterations = 2;
  build_failing_program(iterations);
  model_setup(0);
  inject_stuck_faults(seed, 2);
  fail_coincidences = 0;
  run_diag(0, ALL_MEMS, DIAG_FULL_LOG, "latency 1 and 3 failing together");
  $display("cycles with latency-1 and latency-3 fails together: %0d", fail_coincidences);
  if (fail_coincidences == 0) fail("no cycle with latency-1 and latency-3 fails together");
endtask

// Every read failing on the latency-3 collars while the log is full: the
// host leaves the log full until the first fill, so the queues take every
// fail still in flight
task automatic test_diag_lat3_full(input int seed);
  logic [NUM_MEMS-1:0] slow;
  elem_t               elem;
  power_up();
  slow = '0;
  for (int m = 0; m < NUM_MEMS; m++) if (MEM_TYPES[type_of(m)].latency == 3) slow[m] = 1'b1;
  if (slow == '0) fail("no latency-3 memory in this build");
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 8, op_r(SRC_ND), op_r(SRC_ND),
                    op_r(SRC_ND), op_r(SRC_ND, 1'b1), op_r(SRC_ND), op_r(SRC_ND), op_r(SRC_ND),
                    op_r(SRC_ND));
  elem.hammer_count = 8'd3;
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  run_diag(0, slow, DIAG_FULL_LOG, "latency 3, every read failing", 1'b1, 1'b1);
  run_diag(0, slow | NUM_MEMS'(1), DIAG_FULL_LOG, "latency 3 and memory 0, every read failing",
           1'b0, 1'b1);
endtask

// A fail on an element's last read as the log fills. Stuck-at-1 cells on the
// last k addresses of an ascending read of D give k fails that end on the
// element's last read, then k more in the next element. With k = 32 the last
// read fills the log, with 31 the next element does, and with 33 the last
// read's fail waits in the collar queue.
task automatic test_diag_last_read(input int seed);
  int unsigned depth;
  int          write;
  int          addr;
  bit [255:0]  data;
  bit [31:0]   mask;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  for (int m = 0; m < NUM_MEMS; m++) begin
    depth = MEM_TYPES[type_of(m)].depth;
    if (depth < 40) continue;
    for (int k = 31; k <= 33; k++) begin
      model_setup(0);
      for (int step = int'(depth) - k; step < int'(depth); step++) begin
        cmb_model_get_op(m, int'(depth) + step, write, addr, data, mask);
        if (write != 0 || addr < 0) fail($sformatf("model op %0d of mem %0d is not a read", step, m));
        void'(cmb_model_add_fault(m, FAULT_STUCK_AT, addr, step % int'(MEM_TYPES[type_of(m)].width),
                                  0, 0, 1, 0));
      end
      run_diag(0, NUM_MEMS'(1) << m, DIAG_FULL_LOG, $sformatf("mem %0d, %0d fails up to the last read", m, k),
               1'b0, 1'b1);
      if (diag_fills == 0) fail($sformatf("mem %0d, k %0d: the log never filled", m, k));
    end
  end
endtask

// First-fail and full-log runs on sampled faults of every model. Retention
// faults are left out of the full-log rounds, because a log-full hold keeps
// cells unwritten for longer than the model's clock counts.
task automatic inject_log_faults(input int round, input int seed, input bit with_retention);
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int k = 0; k < 2; k++) begin
      int kind;
      kind = (round + m + k * 3) % FAULT_KINDS;
      if (kind == FAULT_RETENTION && !with_retention) kind = FAULT_READ_DISTURB;
      cmb_model_random_faults(m, kind, 1 + (seed + m + k) % 2, seed * 131 + round * 17 + m * 7 + k);
    end
  end
endtask

task automatic test_diag_faults(input int seed);
  power_up();
  apb.idle_max = 2;
  for (int round = 0; round < FAULT_KINDS; round++) begin
    model_setup(2);
    inject_log_faults(round, seed, 1'b1);
    run_diag(2, ALL_MEMS, DIAG_FIRST_FAIL, $sformatf("first fail, faults round %0d", round));
    model_setup(2);
    inject_log_faults(round, seed, 1'b0);
    run_diag(2, ALL_MEMS, DIAG_FULL_LOG, $sformatf("full log, faults round %0d", round));
  end

  // Go/no-go logs nothing, and so does the reserved mode
  model_setup(2);
  inject_log_faults(1, seed, 1'b0);
  run_diag(2, ALL_MEMS, DIAG_GONOGO, "go/no-go with faults");
  model_setup(2);
  inject_log_faults(1, seed, 1'b0);
  run_diag(2, ALL_MEMS, DIAG_RSVD, "reserved mode with faults");
endtask

// Every memory in its retention delay
task automatic wait_in_delay(input logic [NUM_MEMS-1:0] enables, input int ops_before_factor,
                             input longint limit);
  bit     in_delay;
  longint start;
  start = cycle;
  do begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (enables[m] && op_seen[m] != ops_before_factor * int'(MEM_TYPES[type_of(m)].depth)) begin
        in_delay = 1'b0;
      end
    end
  end while (!in_delay && cycle - start < limit);
  if (!in_delay) fail($sformatf("memories never reached the retention delay, ops %p", op_seen));
endtask

// PAUSE and TRST during a retention delay with records on their way, and a
// log that fills on the last read before a delay
task automatic test_diag_delay(input int seed);
  logic [31:0] status;
  int          held [NUM_MEMS];
  int unsigned depth;
  int          write;
  int          addr;
  bit [255:0]  data;
  bit [31:0]   mask;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(delay_elem(5000, 2));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());

  // PAUSE in the delay: PAUSED only once the delay has run out
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  fork
    diag_drain(400000, 1'b0, "PAUSE in a delay");
    begin
      wait_in_delay(ALL_MEMS, 2, 100000);
      reg_write(REG_CTRL, CMD_PAUSE);
      $display("PAUSE written at cycle %0d, ops %p", cycle, op_seen);
      repeat (500) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (status[ST_PAUSED] !== 1'b0) fail($sformatf("PAUSED in a delay that has not run out: %h", status));
      wait_status(ST_PAUSED, 1'b1, 30000, status, 10);
      for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
      repeat (300) @(posedge clk);
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused after a delay", m));
      end
      reg_write(REG_CTRL, CMD_RESUME);
    end
  join
  check_results(ALL_MEMS, 1'b0, "PAUSE in a delay");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "PAUSE in a delay");
  clear_irq();

  // TRST in the delay while JTAG drains, right after a LOG_POP went out.
  // Stuck-at cells give a few records, so the log does not fill, and the
  // drain starts only once every memory sits in the delay.
  diag_via_jtag = 1'b1;
  program_elems[1] = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  program_elems[2] = delay_elem(50000, 3);
  model_setup(0);
  inject_stuck_faults(seed, 6);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_program(0);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  fork
    begin
      wait (diag_trst_request);
      diag_drain(4000000, 1'b0, "TRST in a delay");
    end
    begin
      wait_in_delay(ALL_MEMS, 2, 400000);
      diag_trst_request = 1'b1;
    end
  join
  if (diag_trst_request) fail("TRST never happened");
  check_results(ALL_MEMS, 1'b0, "TRST in a delay");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "TRST in a delay");
  diag_via_jtag = 1'b0;
  clear_irq();

  // The log fills on the last read before the delay; the delay runs out
  // during the hold and nothing is issued until CONTINUE
  program_elems[2] = delay_elem(5000, 2);
  depth = MEM_TYPES[type_of(0)].depth;
  model_setup(0);
  for (int step = int'(depth) - 32; step < int'(depth); step++) begin
    cmb_model_get_op(0, int'(depth) + step, write, addr, data, mask);
    void'(cmb_model_add_fault(0, FAULT_STUCK_AT, addr, step % int'(MEM_TYPES[type_of(0)].width), 0,
                              0, 1, 0));
  end
  run_diag(0, NUM_MEMS'(1), DIAG_FULL_LOG, "log full before a delay", 1'b0, 1'b1, 25000);
  if (diag_fills == 0) fail("log full before a delay: the log never filled");
endtask

// LOG_FULL meeting PAUSE, ABORT, the end of the test, START and each reset
task automatic test_diag_full_events(input int seed);
  logic [31:0]         status;
  logic [31:0]         value;
  int                  held [NUM_MEMS];
  logic [NUM_MEMS-1:0] lone;
  int unsigned         smallest;
  power_up();
  build_failing_program(2);

  // PAUSE while full: PAUSED sets, CONTINUE drops only the log hold
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "PAUSE while full");
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 2000, status, 5);
  diag_drain_now("PAUSE while full");
  for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_read(REG_STATUS, status);
  if (status[ST_LOG_FULL] !== 1'b0 || status[ST_PAUSED] !== 1'b1) begin
    fail($sformatf("STATUS %h after CONTINUE while paused", status));
  end
  repeat (300) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved after CONTINUE while paused", m));
  end
  reg_write(REG_CTRL, CMD_RESUME);
  diag_drain(2000000, 1'b0, "PAUSE while full");
  check_results(ALL_MEMS, 1'b0, "PAUSE while full");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "PAUSE while full");
  clear_irq();

  // ABORT while full: DONE and ABORTED at once, LOG_FULL and the records stay
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "ABORT while full");
  reg_write(REG_CTRL, CMD_ABORT);
  wait_status(ST_DONE, 1'b1, 2000, status, 5);
  if (status[ST_ABORTED] !== 1'b1 || status[ST_LOG_FULL] !== 1'b1) begin
    fail($sformatf("STATUS %h after ABORT while full", status));
  end
  diag_drain_now("ABORT while full");
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after draining an aborted test");
  check_results(ALL_MEMS, 1'b1, "ABORT while full");
  diag_compare_prefix(ALL_MEMS, "ABORT while full");
  clear_irq();

  // START clears a full log; IRQ_STATUS.LOG_FULL stays
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  reg_write(REG_IRQ_STATUS, 32'h2);
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "START after a full log");
  reg_write(REG_CTRL, CMD_ABORT);
  wait_status(ST_DONE, 1'b1, 2000, status, 5);
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_program(2);
  reg_write(REG_CTRL, CMD_START);
  diag_status_read(value);
  if (value[5:0] != 0 || value[LOG_IS_FULL] !== 1'b0) fail($sformatf("LOG_STATUS %h after START", value));
  reg_expect(REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.LOG_FULL after START");
  diag_forget();
  diag_drain(400000, 1'b0, "March C- after a full log");
  check_results(ALL_MEMS, 1'b0, "March C- after a full log");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "March C- after a full log");
  clear_irq();

  // The last read of the test fills the log: DONE with LOG_FULL set
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND),
                         op_r(SRC_ND)));
  program_add(end_elem());
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (MEM_TYPES[type_of(m)].depth != 16) continue;
    model_setup(0);
    predict_and_arm(NUM_MEMS'(1) << m, 1'b1);
    host_setup(0, NUM_MEMS'(1) << m);
    set_diag_mode(DIAG_FULL_LOG);
    diag_forget();
    reg_write(REG_CTRL, CMD_START);
    wait_status(ST_DONE, 1'b1, 5000, status, 5);
    if (status[ST_LOG_FULL] !== 1'b1) fail($sformatf("STATUS %h at the end of a test that fills the log", status));
    diag_drain_now("log full at the end");
    reg_write(REG_CTRL, CMD_CONTINUE);
    reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after CONTINUE at the end");
    check_results(NUM_MEMS'(1) << m, 1'b0, "log full at the end");
    diag_compare(NUM_MEMS'(1) << m, DIAG_FULL_LOG, "log full at the end");
    clear_irq();
    break;
  end

  // TRST while full: the hold stays, JTAG drains and continues. The
  // smallest memory alone keeps the JTAG drain short.
  lone = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (lone == '0 || MEM_TYPES[type_of(m)].depth < smallest) begin
      lone    = NUM_MEMS'(1) << m;
      smallest = MEM_TYPES[type_of(m)].depth;
    end
  end
  build_failing_program(2);
  model_setup(0);
  predict_and_arm(lone, 1'b1);
  host_setup(0, lone);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "TRST while full");
  repeat (40) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
  jtag.pulse_trst(30.0);
  jtag.select_regacc();
  repeat (300) @(posedge clk);
  reg_expect(REG_STATUS, 32'h40, 32'h40, "LOG_FULL after TRST");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved after TRST while full", m));
  end
  use_jtag      = 1'b1;
  diag_via_jtag = 1'b1;
  diag_drain(4000000, 1'b0, "TRST while full");
  use_jtag      = 1'b0;
  diag_via_jtag = 1'b0;
  check_results(lone, 1'b0, "TRST while full");
  diag_compare(lone, DIAG_FULL_LOG, "TRST while full");
  clear_irq();

  // System reset while full: log, LOG_FULL and IRQ_STATUS clear
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b1);
  host_setup(0, ALL_MEMS);
  set_diag_mode(DIAG_FULL_LOG);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  diag_wait_full(20000, "system reset while full");
  rst_n = 1'b0;
  repeat (10) @(posedge clk);
  rst_n <= 1'b1;
  wait_repair_ready();
  reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after system reset");
  reg_expect(REG_LOG_DATA0, 32'h0, '1, "LOG_DATA0 after system reset");
  reg_expect(REG_LOG_DATA1, 32'h0, '1, "LOG_DATA1 after system reset");
  reg_expect(REG_LOG_DATA2, 32'h0, '1, "LOG_DATA2 after system reset");
  reg_expect(REG_STATUS, 32'h0, 32'h40, "LOG_FULL after system reset");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after system reset");
  model_setup(0);
  run_diag(0, ALL_MEMS, DIAG_FULL_LOG, "full log after system reset");
endtask

// Records still queued when a repair pass relaunches their memory keep their
// own session. Stuck-at-1 cells on one IO of the last 36 addresses read
// make a pass end just after the log fills, with fails left in the collar
// queue, and one spare column covers them. The macro model leaves the repair
// port unused, so every re-test fails in the same reads, and each pass's
// records are the model's records under that pass's session.
task automatic test_diag_repair_sessions(input int seed);
  localparam int FAILS = 36;
  logic [NUM_MEMS-1:0] lone;
  logic [31:0]         result;
  logic [31:0]         log_status;
  logic [DATA_W-1:0]   col_fail;
  bit   [95:0]         expected;
  int                  target;
  int unsigned         depth;
  int                  write;
  int                  addr;
  bit [255:0]          data;
  bit [31:0]           mask;
  int                  passes;
  int                  session;
  int                  previous;
  power_up();
  target = -1;
  for (int m = 0; m < NUM_MEMS && target < 0; m++) begin
    if (MEM_TYPES[type_of(m)].spare_cols > 0 && MEM_TYPES[type_of(m)].depth >= FAILS + 4) target = m;
  end
  lone  = NUM_MEMS'(1) << target;
  depth = MEM_TYPES[type_of(target)].depth;

  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  for (int step = int'(depth) - FAILS; step < int'(depth); step++) begin
    cmb_model_get_op(target, int'(depth) + step, write, addr, data, mask);
    void'(cmb_model_add_fault(target, FAULT_STUCK_AT, addr, 3, 0, 0, 1, 0));
  end
  predict_and_arm(lone, 1'b1);
  monitor_repeats = 1'b1;
  host_setup(0, lone);
  reg_write(REG_MODE, 32'h0000_0310 | 32'(DIAG_FULL_LOG));
  clear_irq();
  diag_forget();
  reg_write(REG_CTRL, CMD_START);

  // The re-test launches while the first pass's last fails are queued
  diag_wait_full(20000, "repair sessions");
  repeat (2000) @(posedge clk);
  reg_write(REG_RESULT_SEL, 32'(target));
  reg_read(REG_RESULT_STATUS, result);
  diag_status_read(log_status);
  $display("repair sessions: at the fill, PASSES %0d SESSION %0d, LOG_STATUS %h", result[7:4],
           result[25:16], log_status);
  if (result[7:4] < 2) fail($sformatf("repair sessions: no re-test launched while full (RESULT_STATUS %h)", result));
  if (log_status[LOG_DRAINED] !== 1'b0) fail("repair sessions: nothing queued behind the full log");
  diag_drain(400000, 1'b0, "repair sessions");

  // Each pass: the model's records under one session, sessions rising
  read_result(target, result, col_fail);
  passes = int'(result[7:4]);
  cmb_model_set_diag_mode(int'(DIAG_FULL_LOG));
  if (cmb_model_log_count(target) != FAILS) fail($sformatf("model predicts %0d records", cmb_model_log_count(target)));
  if (diag_seen[target].size() != passes * FAILS) begin
    fail($sformatf("repair sessions: %0d records for %0d passes of %0d fails", diag_seen[target].size(),
                   passes, FAILS));
  end
  previous = -1;
  for (int r = 0; r < diag_seen[target].size() && r < passes * FAILS; r++) begin
    session = int'(diag_seen[target][r][9:0]);
    if (r % FAILS == 0) begin
      if (session <= previous) fail($sformatf("repair sessions: pass %0d has session %0d after %0d", r / FAILS + 1, session, previous));
      previous = session;
    end else if (session != previous) begin
      fail($sformatf("repair sessions: record %0d has session %0d inside pass session %0d", r, session, previous));
    end
    cmb_model_set_session(target, session);
    void'(cmb_model_get_log(target, r % FAILS, expected));
    if (diag_seen[target][r] !== expected) begin
      fail($sformatf("repair sessions: record %0d is %s, model %s", r, record_text(diag_seen[target][r]),
                     record_text(expected)));
    end
  end
  if (previous != int'(result[25:16])) fail($sformatf("repair sessions: last session %0d, SESSION %0d", previous, result[25:16]));
  $display("repair sessions: mem %0d, %0d passes, %0d records, RESULT_STATUS %h", target, passes,
           diag_seen[target].size(), result);
  monitor_repeats = 1'b0;
  clear_irq();
endtask
