// Transparent runs under ABORT and PAUSE, refused STARTs and resets, on tb_tran

// The watchers below run in the transparent tests only, to keep the other builds' cycles cheap
bit tran_watch = 1'b0;

initial begin
  string name;
  name       = plusarg_test();
  tran_watch = name.len() > 5 && name.substr(0, 4) == "tran_";
end

// Host writes at the APB pins
longint              tran_ctrl_cycle = -1;
logic [31:0]         tran_ctrl_data = '0;
longint              tran_abort_cycle = -1;
longint              tran_period_cycle = -1;
logic [NUM_MEMS-1:0] tran_release_on_abort = '0;

always @(posedge clk) begin
  if (rst_n && psel && penable && pready && pwrite && !pslverr) begin
    if (paddr == REG_CTRL) begin
      tran_ctrl_cycle = cycle;
      tran_ctrl_data  = pwdata;
      if (pwdata == CMD_ABORT && tran_abort_cycle < 0) begin
        tran_abort_cycle = cycle;
        monitor_released <= tran_release_on_abort;
      end
    end
    if (paddr == REG_PERIOD) tran_period_cycle = cycle;
  end
end

// Ops each memory had issued up to and including the ABORT's edge
int tran_abort_seen [NUM_MEMS];
bit tran_abort_taken = 1'b0;

always @(negedge clk) begin
  if (tran_abort_cycle >= 0 && !tran_abort_taken) begin
    for (int m = 0; m < NUM_MEMS; m++) tran_abort_seen[m] = op_seen[m];
    tran_abort_taken = 1'b1;
  end
end

// Issue cycle of every failing compared read, from the monitors' counts
longint tran_fail_issue [NUM_MEMS][$];
int     tran_fail_count [NUM_MEMS];

always @(negedge clk) begin
  if (tran_watch) for (int m = 0; m < NUM_MEMS; m++) begin
    if (fail_reads[m] < tran_fail_count[m]) tran_fail_issue[m].delete();
    if (fail_reads[m] > tran_fail_count[m]) begin
      tran_fail_issue[m].push_back(fail_cycle[m] - longint'(MEM_TYPES[type_of(m)].latency));
    end
    tran_fail_count[m] = fail_reads[m];
  end
end

// Sticky activity at the macro side while nothing may run
logic [NUM_MEMS-1:0] tran_activity = '0;

always @(posedge clk) begin
  if (rst_n && tran_watch) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (mem_test[m] !== 1'b0 || mem_req[m] !== 1'b0 || mem_rd_en[m] !== 1'b0 ||
          mem_wr_en[m] !== 1'b0) begin
        tran_activity[m] = 1'b1;
      end
    end
  end
end

function automatic logic [31:0] tran_mode_bits(input bit transparent, input bit infield,
                                               input bit repair, input diag_mode_e mode);
  return 32'h0000_0300 | (32'(transparent) << MODE_TRANSPARENT) |
         (32'(infield) << MODE_INFIELD) | (32'(repair) << MODE_REPAIR) | 32'(mode);
endfunction

function automatic int tran_gap(input int mem);
  return int'(MEM_TYPES[type_of(mem)].latency) + 1;
endfunction

// DONE after an ABORT: the current step, one restore pass of every word and the ops in flight
function automatic longint tran_restore_bound(input logic [NUM_MEMS-1:0] enables);
  longint most;
  most = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    longint cycles;
    if (!enables[m] || is_rom(type_of(m))) continue;
    cycles = longint'(MEM_TYPES[type_of(m)].depth) * (tran_gap(m) + 2) + 2 * (tran_gap(m) + 8);
    if (cycles > most) most = cycles;
  end
  return most + 100;
endfunction

// One of two texts. A conditional of two literals is a padded vector in Verilator, which
// prints its padding, so the tests choose their texts through this function.
function automatic string tran_text(input bit choose_first, input string first, input string second);
  return choose_first ? first : second;
endfunction

// IRQ_STATUS and every ERROR bit, MODE_ERR and GRANT_ERR included
task automatic tran_clear();
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'hFF);
endtask

// Transparent program elements
function automatic elem_t tran_sig(input order_e order, input src_e src = SRC_D);
  elem_t elem;
  elem = march_elem(order, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(src));
  elem.signature = 1'b1;
  return elem;
endfunction

function automatic elem_t tran_march(input order_e order, input int count, input op_t op0,
                                     input op_t op1 = '0, input op_t op2 = '0,
                                     input op_t op3 = '0);
  return march_elem(order, WALK_FAST_COL, 1'b0, BG_SOLID, 0, count, op0, op1, op2, op3);
endfunction

// Both signature elements, up(r D, w not D, r not D), down(r not D, w D, r D)
function automatic void tran_base_program();
  program_clear();
  program_add(tran_sig(ORDER_UP));
  program_add(tran_sig(ORDER_DOWN));
  program_add(tran_march(ORDER_UP, 3, op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
  program_add(tran_march(ORDER_DOWN, 3, op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)));
  program_add(end_elem());
endfunction

// Where an op count falls in the stream of a memory under selects 12 to 14 (the program of
// the last host set-up)
function automatic string tran_place(input int mem, input int seen);
  int              write;
  int              addr;
  int              prev_write;
  bit [DATA_W-1:0] data;
  bit [DATA_W-1:0] mask;
  int              depth;
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  if (seen == 0) return "before the first op";
  if (seen >= op_expected[mem]) return "after the last op";
  if (seen < 2 * depth) return "signature element";
  if (seen >= tran_elem_start(launch_prog_sel, 7, depth)) return "loop";
  if (seen >= tran_elem_start(launch_prog_sel, 6, depth)) return "read-only element";
  cmb_model_get_op(mem, seen, write, addr, data, mask);
  cmb_model_get_op(mem, seen - 1, prev_write, addr, data, mask);
  if (write != 0 && cmb_model_op_gap(mem, seen) > 0) return "write gap";
  if (write == 0 && cmb_model_op_lead(mem, seen) == 0 && prev_write != 0) begin
    return "between a write and its verify read";
  end
  if (cmb_model_op_lead(mem, seen) != 0) return "step boundary";
  return "inside a step";
endfunction

// Records after an ABORT: each memory's are the model's first ones, and its read records
// cover every failing read issued up to 16 cycles before the ABORT and none after it
task automatic tran_abort_records(input logic [NUM_MEMS-1:0] enables, input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  int                reads;
  int                least;
  int                most;
  cmb_model_set_diag_mode(int'(tb_mode[1:0]));
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    cmb_model_set_session(m, int'(result[25:16]));
    reads = 0;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      if (!record_is_signature(diag_seen[m][r])) reads++;
      if (r >= cmb_model_log_count(m)) begin
        fail($sformatf("%s: mem %0d record %0d %s beyond the model's %0d", what, m, r,
                       record_text(diag_seen[m][r]), cmb_model_log_count(m)));
        break;
      end
      void'(cmb_model_get_log(m, r, expected));
      if (diag_seen[m][r] !== expected) begin
        fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r,
                       record_text(diag_seen[m][r]), record_text(expected)));
        break;
      end
    end
    least = 0;
    most  = 0;
    for (int k = 0; k < tran_fail_issue[m].size(); k++) begin
      if (tran_fail_issue[m][k] < tran_abort_cycle - 16) least++;
      if (tran_fail_issue[m][k] <= tran_abort_cycle) most++;
    end
    // First-fail mode logs the first failing read of the whole run
    if (tb_mode[1:0] == DIAG_FIRST_FAIL) begin
      least = 0;
      if (most > 1) most = 1;
    end
    if (tb_mode[1:0] == DIAG_GONOGO) begin
      least = 0;
      most  = 0;
    end
    if (enables[m] && !is_rom(type_of(m)) && (reads < least || reads > most)) begin
      fail($sformatf("%s: mem %0d exported %0d read records, %0d failing reads issued before the ABORT window and %0d by the ABORT",
                     what, m, reads, least, most));
    end
  end
endtask

// One transparent run cut by ABORT. The ABORT goes out delay cycles after the trigger
// memory's first op, or once the log is full, optionally after PAUSE has taken effect.
// The run must end with DONE and ABORTED within the restore bound, every fault-free SRAM
// must hold its snapshot, and the records must keep to the ABORT window.
task automatic tran_abort_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                              input diag_mode_e mode, input logic [NUM_MEMS-1:0] faulty,
                              input int trigger, input int delay, input bit pause_first,
                              input bit wait_full, input string what, output string place);
  logic [31:0] status;
  longint      bound;
  longint      elapsed;
  longint      waited;

  predict_and_arm(enables, faulty != '0);
  monitor_exact_gaps = faulty == '0 && !pause_first;
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode(mode));
  tran_clear();
  diag_forget();
  for (int m = 0; m < NUM_MEMS; m++) tran_fail_issue[m].delete();
  tran_abort_cycle      = -1;
  tran_abort_taken      = 1'b0;
  tran_release_on_abort = enables & tran_srams();
  monitor_released      = '0;
  budget_peak           = 0;
  reg_write(REG_CTRL, CMD_START);

  // Trigger
  waited = 0;
  if (wait_full) begin
    wait_status(ST_LOG_FULL, 1'b1, 4 * model_total_ops(enables) + 20000, status, 5);
    repeat (delay) @(posedge clk);
  end else begin
    while (first_op_cycle[trigger] < 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (first_op_cycle[trigger] < 0) fail($sformatf("%s: mem %0d issued no op", what, trigger));
    repeat (delay) @(posedge clk);
  end
  if (pause_first) begin
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
    repeat (20) @(posedge clk);
  end
  reg_write(REG_CTRL, CMD_ABORT);

  // DONE with ABORTED, the log left full if it was
  bound = tran_restore_bound(enables);
  wait_status(ST_DONE, 1'b1, bound + 10, status, 2);
  elapsed = cycle - tran_abort_cycle;
  place   = tran_abort_taken ? tran_place(trigger, tran_abort_seen[trigger]) : "no ABORT seen";
  $display("%s: ABORT at cycle %0d with mem %0d at op %0d (%s), DONE %0d cycles later, bound %0d, %0d restore ops on mem %0d",
           what, tran_abort_cycle, trigger, tran_abort_seen[trigger], place, elapsed, bound,
           released_ops[trigger], trigger);
  if (elapsed > bound + 10) fail($sformatf("%s: DONE %0d cycles after ABORT, bound %0d", what, elapsed, bound));
  if (status[ST_ABORTED] !== 1'b1 || status[ST_PASS] !== 1'b0) begin
    fail($sformatf("%s: STATUS %h after ABORT", what, status));
  end
  if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));

  diag_drain_now(what);
  monitor_released = '0;
  check_results(enables, 1'b1, what);
  tran_abort_records(enables, what);
  reg_expect(REG_LOG_STATUS, 32'h0, 32'h3F, {what, ": LOG_STATUS.COUNT"});
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
  // A restored word with a stuck bit is the model's final word of a whole run
  content_check(enables & ~faulty, enables & faulty, what);
  monitor_exact_gaps = 1'b0;
  tran_clear();
  reg_write(REG_CTRL, CMD_CONTINUE);
endtask

// Start of element e of selects 12 to 14 as an op count, and its ops per word (element 7 is
// the first iteration of select 14's loop)
function automatic int tran_elem_ops(input int prog_sel, input int elem);
  int cm [8];
  int lr [8];
  cm = '{1, 1, 2, 2, 2, 2, 1, 5};
  lr = '{1, 1, 2, 4, 2, 4, 1, 0};
  if (prog_sel == int'(PROG_TRANS_LR)) return lr[elem];
  return cm[elem] + int'(tran_cm_verify(elem));
endfunction

function automatic int tran_elem_start(input int prog_sel, input int elem, input int depth);
  int start;
  start = 0;
  for (int e = 0; e < elem; e++) start += tran_elem_ops(prog_sel, e) * depth;
  return start;
endfunction

// Cycles from the first op to op index of a fault-free memory
function automatic int tran_issue_offset(input int mem, input int index);
  return int'(cmb_model_op_cycle(mem, index) - cmb_model_op_cycle(mem, 0));
endfunction

// ABORT swept over a transparent run of select 12 or 13, timed from the first op of mem 0
// (tf): both signature elements, nine cycles in a row over a word of element 2, later
// elements under both polarities, the read-only last element and a PAUSE first
task automatic test_tran_abort_sweep(input int prog_sel, input int seed);
  int    delays [$];
  bit    pauses [$];
  string place;
  string places [$];
  int    depth;
  int    lead;
  bit    found;
  string needed [4];
  power_up();
  depth = int'(MEM_TYPES[type_of(0)].depth);

  // Cycle offsets of the trigger points; the host write lands a few cycles after each
  tran_model_setup(prog_sel, seed);
  predict_and_arm(tran_mems(), 1'b0);
  delays.push_back(tran_issue_offset(0, depth / 2));
  delays.push_back(tran_issue_offset(0, depth + depth / 3));
  lead = tran_elem_start(prog_sel, 2, depth) + 5 * tran_elem_ops(prog_sel, 2);
  for (int k = -4; k < 5; k++) delays.push_back(tran_issue_offset(0, lead) + k);
  lead = tran_elem_start(prog_sel, 3, depth) + (depth / 2) * tran_elem_ops(prog_sel, 3);
  for (int k = -4; k < 3; k++) delays.push_back(tran_issue_offset(0, lead) + k);
  delays.push_back(tran_issue_offset(0, tran_elem_start(prog_sel, 4, depth) + depth));
  delays.push_back(tran_issue_offset(0, tran_elem_start(prog_sel, 5, depth) + 2 * depth));
  delays.push_back(tran_issue_offset(0, tran_elem_start(prog_sel, 6, depth) - 2));
  delays.push_back(tran_issue_offset(0, tran_elem_start(prog_sel, 6, depth) + depth / 2));
  for (int i = 0; i < delays.size(); i++) pauses.push_back(1'b0);
  delays.push_back(tran_issue_offset(0, tran_elem_start(prog_sel, 3, depth) + depth / 4));
  pauses.push_back(1'b1);
  delays.push_back(tran_issue_offset(0, depth / 2));
  pauses.push_back(1'b1);

  foreach (delays[i]) begin
    tran_model_setup(prog_sel, seed * 97 + i);
    tran_abort_run(prog_sel, tran_mems(), diag_mode_e'(i % 3), '0, 0, delays[i] - 3, pauses[i],
                   1'b0, $sformatf("select %0d, ABORT %0d%s", prog_sel, i,
                                   tran_text(pauses[i], " after PAUSE", "")), place);
    places.push_back(place);
  end

  needed = '{"signature element", "write gap", "between a write and its verify read",
             "step boundary"};
  foreach (needed[n]) begin
    found = 1'b0;
    foreach (places[i]) if (places[i] == needed[n]) found = 1'b1;
    if (!found) fail($sformatf("select %0d: no ABORT landed in the %s", prog_sel, needed[n]));
  end
endtask

// up(r D, w not D); delay; up(r not D, w D) with its signature element, cut by ABORT in the
// delay while every SRAM holds not c, and by ABORT in each march element for comparison
task automatic test_tran_abort_delay(input int seed);
  string place;
  int    written;
  bit    in_delay;
  power_up();
  program_clear();
  program_add(tran_sig(ORDER_UP));
  program_add(tran_march(ORDER_UP, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(delay_elem(1000, 2));
  program_add(tran_march(ORDER_UP, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(end_elem());

  for (int round = 0; round < 3; round++) begin
    string what;
    what = $sformatf("delay program, ABORT %s", tran_text(round == 0, "in the delay",
                     tran_text(round == 1, "after PAUSE in the delay", "in the last element")));
    tran_model_setup(0, seed * 5 + round);
    predict_and_arm(tran_mems(), 1'b0);
    monitor_exact_gaps = round != 1;
    grant_set_all(GRANT_PROMPT);
    grant_arm();
    host_setup(0, tran_mems());
    reg_write(REG_MODE, tran_mode(DIAG_FULL_LOG));
    tran_clear();
    diag_forget();
    tran_abort_cycle      = -1;
    tran_abort_taken      = 1'b0;
    tran_release_on_abort = tran_srams();
    monitor_released      = '0;
    reg_write(REG_CTRL, CMD_START);

    // Every SRAM through its writing element
    in_delay = 1'b0;
    for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
      @(posedge clk);
      in_delay = 1'b1;
      for (int m = 0; m < NUM_MEMS; m++) begin
        written = 3 * int'(MEM_TYPES[type_of(m)].depth);
        if (tran_srams()[m] && op_seen[m] < written + (round == 2 ? 8 : 0)) in_delay = 1'b0;
      end
    end
    if (!in_delay) fail({what, ": the SRAMs never finished their writing element"});
    repeat (round == 2 ? 0 : 200) @(posedge clk);
    if (round == 1) begin
      logic [31:0] status;
      reg_write(REG_CTRL, CMD_PAUSE);
      wait_status(ST_PAUSED, 1'b1, 5000, status, 2);
    end
    reg_write(REG_CTRL, CMD_ABORT);
    begin
      logic [31:0] status;
      longint      bound;
      bound = tran_restore_bound(tran_mems());
      wait_status(ST_DONE, 1'b1, bound + 10, status, 2);
      $display("%s: ABORT at cycle %0d with mem 0 at op %0d, DONE %0d cycles later, %0d restore ops on mem 0",
               what, tran_abort_cycle, tran_abort_seen[0], cycle - tran_abort_cycle, released_ops[0]);
      if (status[ST_ABORTED] !== 1'b1) fail($sformatf("%s: STATUS %h", what, status));
      if (round < 2) begin
        for (int m = 0; m < NUM_MEMS; m++) begin
          written = 3 * int'(MEM_TYPES[type_of(m)].depth);
          if (tran_srams()[m] && tran_abort_seen[m] != written) begin
            fail($sformatf("%s: mem %0d at op %0d at the ABORT, the delay starts at %0d", what, m,
                           tran_abort_seen[m], written));
          end
          // Also after PAUSE in the delay: the ABORT stops the context before the next element's
          // first op, so the restore alone runs
          if (tran_srams()[m] &&
              released_ops[m] != 2 * int'(MEM_TYPES[type_of(m)].depth)) begin
            fail($sformatf("%s: mem %0d made %0d restore ops, expected a read and a write at each of %0d words",
                           what, m, released_ops[m], MEM_TYPES[type_of(m)].depth));
          end
        end
      end
    end
    diag_drain_now(what);
    monitor_released = '0;
    check_results(tran_mems(), 1'b1, what);
    reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
    content_check(tran_mems(), '0, what);
    monitor_exact_gaps = 1'b0;
    tran_clear();
  end
endtask

// Full-log mode with a bit stuck at 0 in every word of every SRAM but one, so that every
// verify read of not D fails: ABORT once the log is full, and again after PAUSE
task automatic test_tran_abort_full(input int prog_sel, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  string               place;
  int                  good;
  power_up();
  for (int round = 0; round < 2; round++) begin
    tran_model_setup(prog_sel, seed * 7 + round);
    faulty = '0;
    good   = -1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      int bit_index;
      if (!tran_srams()[m]) continue;
      if (good < 0) begin
        good = m;
        continue;
      end
      faulty[m] = 1'b1;
      bit_index = (seed + m) % int'(MEM_TYPES[type_of(m)].width);
      for (int addr = 0; addr < int'(MEM_TYPES[type_of(m)].depth); addr++) begin
        void'(cmb_model_add_fault(m, FAULT_STUCK_AT, addr, bit_index, 0, 0, 0, 0));
      end
      session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;
    end
    tran_abort_run(prog_sel, tran_mems(), DIAG_FULL_LOG, faulty, 0, 30, round == 1, 1'b1,
                   $sformatf("select %0d, full log, every verify read failing%s", prog_sel,
                             tran_text(round == 1, ", PAUSE first", "")), place);
  end
endtask

// System reset in mid-run of select 12, an APB read in the first cycle after it, then the
// registers at their reset values, every request and mem_test low, and a new run
task automatic test_tran_reset(input int seed);
  logic [31:0] data;
  logic        error;
  int          target;
  power_up();
  for (int round = 0; round < 2; round++) begin
    int prog_sel;
    prog_sel = round == 0 ? int'(PROG_TRANS_CM) : int'(PROG_TRANS_LR);
    tran_model_setup(prog_sel, seed + round);
    predict_and_arm(tran_mems(), 1'b0);
    grant_set_all(GRANT_PROMPT);
    grant_arm();
    host_setup(prog_sel, tran_mems());
    reg_write(REG_MODE, tran_mode(DIAG_FULL_LOG));
    reg_write(REG_PERIOD, 32'h3);
    reg_write(REG_GRANT_TIMEOUT, 32'h200);
    tran_clear();
    reg_write(REG_CTRL, CMD_START);
    target = tran_elem_start(prog_sel, 2 + round, int'(MEM_TYPES[type_of(0)].depth)) + 7 + seed % 5;
    for (int tries = 0; tries < 20000 && op_seen[0] < target; tries++) @(posedge clk);
    if (op_seen[0] < target) fail($sformatf("mem 0 never reached op %0d", target));
    repeat (round + 1) @(posedge clk);
    if (mem_test == '0) fail("no memory in test mode at the reset");

    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    if (mem_test !== '0 || mem_req !== '0) begin
      fail($sformatf("mem_test %b, requests %b in system reset", mem_test, mem_req));
    end
    repeat (6) @(posedge clk);
    apb.idle_max = 0;
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
      begin
        apb.read(REG_STATUS, data, error);
        if (error !== 1'b0 || data[ST_BUSY] !== 1'b0 || data[ST_DONE] !== 1'b0) begin
          fail($sformatf("STATUS read in the first cycle after reset: %h error %b", data, error));
        end
      end
    join
    if (mem_test !== '0 || mem_req !== '0) begin
      fail($sformatf("mem_test %b, requests %b after reset", mem_test, mem_req));
    end
    wait_repair_ready();
    reg_expect(REG_STATUS, 32'h80, '1, "STATUS after reset");
    reg_expect(REG_MODE, 32'h300, '1, "MODE after reset");
    reg_expect(REG_ERROR, 32'h0, '1, "ERROR after reset");
    reg_expect(REG_PERIOD, 32'h0, '1, "PERIOD after reset");
    reg_expect(REG_TIMER_RUNS, 32'h0, '1, "TIMER_RUNS after reset");
    reg_expect(REG_TIMER_OVERRUNS, 32'h0, '1, "TIMER_OVERRUNS after reset");
    reg_expect(REG_GRANT_TIMEOUT, 32'h1000, '1, "GRANT_TIMEOUT after reset");
    reg_expect(REG_GRANT_ERRS, 32'h0, '1, "GRANT_ERRS after reset");
    reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS after reset");
    reg_expect(REG_LOG_STATUS, 32'h100, '1, "LOG_STATUS after reset");
    for (int m = 0; m < NUM_MEMS; m++) begin
      reg_write(REG_RESULT_SEL, 32'(m));
      reg_expect(REG_RESULT_STATUS, 32'h0, '1, $sformatf("mem %0d RESULT_STATUS after reset", m));
    end
    if (mem_test !== '0 || mem_req !== '0) begin
      fail($sformatf("mem_test %b, requests %b after the load", mem_test, mem_req));
    end

    // The content is undefined now: a new run from fresh content
    tran_model_setup(prog_sel, seed * 3 + round + 10);
    tran_run(prog_sel, tran_mems(), DIAG_FIRST_FAIL, '0,
             $sformatf("select %0d after a system reset", prog_sel));
  end
endtask

// TRST in the retention delay of a transparent program: the run goes on to DONE and PASS
// with every SRAM back at its start content
task automatic test_tran_trst(input int seed);
  logic [31:0] status;
  bit          in_delay;
  longint      limit;
  power_up();
  program_clear();
  program_add(tran_sig(ORDER_UP));
  program_add(tran_sig(ORDER_DOWN));
  program_add(tran_march(ORDER_DOWN, 3, op_r(SRC_D), op_w(SRC_ND), op_r(SRC_ND)));
  // 16,000 cycles, about twice what the TRST sequence takes
  program_add(delay_elem(1000, 4));
  program_add(tran_march(ORDER_UP, 3, op_r(SRC_ND), op_w(SRC_D), op_r(SRC_D)));
  program_add(end_elem());
  tran_model_setup(0, seed);
  predict_and_arm(tran_mems(), 1'b0);
  monitor_exact_gaps = 1'b1;
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  host_setup(0, tran_mems());
  reg_write(REG_MODE, tran_mode(DIAG_FIRST_FAIL));
  tran_clear();
  reg_write(REG_CTRL, CMD_START);

  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (tran_srams()[m] && op_seen[m] != 5 * int'(MEM_TYPES[type_of(m)].depth)) in_delay = 1'b0;
    end
  end
  if (!in_delay) fail("the SRAMs never reached the retention delay");
  repeat (50) @(posedge clk);
  jtag.pulse_trst(30.0);
  jtag.reset_tap();
  jtag.select_regacc();
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail($sformatf("STATUS %h after TRST in the delay", status));

  limit = 4 * model_total_ops(tran_mems()) + 40000;
  wait_done(limit, status);
  check_results(tran_mems(), 1'b0, "TRST in a transparent delay");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after TRST in the delay");
  content_check(tran_mems(), '0, "TRST in a transparent delay");
  monitor_exact_gaps = 1'b0;
  tran_clear();
endtask

`CMB_TEST("tran_abort_cm",       test_tran_abort_sweep(int'(PROG_TRANS_CM), test_seed))
`CMB_TEST("tran_abort_lr",       test_tran_abort_sweep(int'(PROG_TRANS_LR), test_seed))
`CMB_TEST("tran_abort_delay",    test_tran_abort_delay(test_seed))
`CMB_TEST("tran_abort_full_cm",  test_tran_abort_full(int'(PROG_TRANS_CM), test_seed))
`CMB_TEST("tran_abort_full_lr",  test_tran_abort_full(int'(PROG_TRANS_LR), test_seed))
`CMB_TEST("tran_reset",          test_tran_reset(test_seed))
`CMB_TEST("tran_trst",           test_tran_trst(test_seed))
