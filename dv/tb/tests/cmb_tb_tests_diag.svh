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

// First-fail and full-log runs on sampled faults of every model. A log-full
// hold keeps cells unwritten for longer than the model's clock counts, so the
// full-log rounds give retention faults a threshold of 1 to 3 cycles in the
// middle half of the memory. Under March C- every write there is followed by
// at least 3a+1 and 4n-3-4a ops before the next access of word a (element 4
// to 5, element 2 to 3), so every access after a write finds the decayed
// value in the model, and a hold, which only lengthens the gap, cannot change
// that. Long thresholds stay in the first-fail rounds.
task automatic inject_log_faults(input int round, input int seed, input bit with_retention);
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int k = 0; k < 2; k++) begin
      int kind;
      int depth;
      kind = (round + m + k * 3) % FAULT_KINDS;
      if (kind == FAULT_RETENTION && !with_retention) begin
        depth = int'(MEM_TYPES[type_of(m)].depth);
        void'(cmb_model_add_fault(m, FAULT_RETENTION, depth / 4 + (seed + round + k) % (depth / 2),
                                  (seed + m + k) % int'(MEM_TYPES[type_of(m)].width), 0, 0, (seed + k) % 2,
                                  1 + (seed + m + k) % 3));
      end else begin
        cmb_model_random_faults(m, kind, 1 + (seed + m + k) % 2, seed * 131 + round * 17 + m * 7 + k);
      end
      session_fault_kinds[m][kind] = 1'b1;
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
