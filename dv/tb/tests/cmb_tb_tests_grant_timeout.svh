// Memories that never take their macro in INFIELD mode: grant time-outs and ABORTs while waiting

// Results of a memory that never took its macro: TESTED, FAIL, REPAIRED and UNREPAIRABLE
// clear, one launch in PASSES, GRANT_TIMEOUT as given, and in RESULT_COLFAIL the seed for
// a ROM or an empty column-fail vector for an SRAM
task automatic untaken_result(input int mem, input bit timed_out, input string what,
                              input int session = -1);
  logic [31:0]       result;
  logic [31:0]       wanted;
  logic [31:0]       mask;
  logic [DATA_W-1:0] col_fail;
  bit   [DATA_W-1:0] expected;
  read_result(mem, result, col_fail);
  wanted = 32'h0000_0010 | (32'(timed_out) << RS_GRANT_TIMEOUT);
  mask   = 32'h0000_03FF;
  if (session >= 0) begin
    wanted |= 32'(session) << 16;
    mask   |= 32'h03FF_0000;
  end
  expected = is_rom(type_of(mem)) ? sig_seed(type_of(mem)) : '0;
  if ((result & mask) !== wanted || col_fail !== DATA_W'(expected)) begin
    fail($sformatf("%s: mem %0d never took its macro, RESULT_STATUS %h COLFAIL %h, expected %h %h",
                   what, mem, result, col_fail, wanted, expected));
  end
  if (op_seen[mem] != 0 || tran_test_rise[mem] >= 0) begin
    fail($sformatf("%s: mem %0d never took its macro, yet mem_test rose at cycle %0d and %0d ops issued",
                   what, mem, tran_test_rise[mem], op_seen[mem]));
  end
endtask

// One INFIELD run in which the memories in timeouts never see their grant. The others run
// against the model: results, records, and for a transparent run the content afterwards.
task automatic timeout_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                           input logic [NUM_MEMS-1:0] timeouts, input logic [31:0] mode,
                           input logic [NUM_MEMS-1:0] faulty, input int grant_timeout,
                           input string what);
  logic [NUM_MEMS-1:0] taken;
  logic [31:0]         status;
  longint              limit;
  int                  errors;
  bit                  transparent;

  taken       = enables & ~timeouts;
  transparent = mode[MODE_TRANSPARENT];
  cmb_model_set_diag_mode(int'(mode[1:0]));
  predict_and_arm(taken, faulty != '0);
  monitor_exact_gaps = transparent && faulty == '0;
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, mode);
  reg_write(REG_GRANT_TIMEOUT, 32'(grant_timeout));
  tran_clear();
  diag_forget();
  pin_clear();
  tran_handshake_forget();
  for (int m = 0; m < NUM_MEMS; m++) begin
    grant_set(m, (timeouts[m] && enables[m]) ? GRANT_NEVER : GRANT_PROMPT);
    grant_result_expected[m] = {1'b0, timeouts[m] && enables[m]};
  end
  grant_arm();
  abort_landed = -1;
  budget_peak  = 0;
  reg_write(REG_CTRL, CMD_START);

  limit = 4 * model_total_ops(enables) + 40000 + 2 * longint'(grant_timeout);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (taken[m]) limit += 2500 * (cmb_model_fail_read_count(m) + 8);
  end
  diag_drain(limit, 1'b0, what);
  check_results(taken, 1'b0, what);

  // A ROM verdict's record has no failing read behind it, which diag_compare counts
  if (transparent) tran_compare(taken, diag_mode_e'(mode[1:0]), what);
  else if (prog_sel == int'(PROG_ROM_SIG)) rom_records(diag_mode_e'(mode[1:0]), what, 1'b0);
  else diag_compare(taken, diag_mode_e'(mode[1:0]), what);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!(enables[m] && timeouts[m])) continue;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      fail($sformatf("%s: mem %0d timed out and logged %s", what, m, record_text(diag_seen[m][r])));
    end
  end

  // The time-outs show only as grant errors
  errors = $countones(enables & timeouts);
  reg_expect(REG_ERROR, errors > 0 ? 32'h80 : 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_IRQ_STATUS, errors > 0 ? 32'h5 : 32'h1, 32'h5, {what, ": IRQ_STATUS"});
  reg_expect(REG_GRANT_ERRS, 32'(errors), '1, {what, ": GRANT_ERRS"});
  reg_read(REG_STATUS, status);
  if (status[ST_ERROR] !== (errors > 0)) fail($sformatf("%s: STATUS %h", what, status));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!(enables[m] && timeouts[m])) continue;
    untaken_result(m, 1'b1, what);
    tran_check_timeout(m, grant_timeout, what);
  end
  if (transparent) content_check(enables & ~faulty, enables & faulty, what);
  if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));
  for (int m = 0; m < NUM_MEMS; m++) grant_result_expected[m] = 2'b00;
  grant_set_all(GRANT_PROMPT);
  monitor_exact_gaps = 1'b0;
  clear_irq();
endtask

// Model of a ROM build run: the enabled memories, budget and diagnosis mode
task automatic timeout_model(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                             input logic [NUM_MEMS-1:0] faulty, input int seed);
  model_setup(prog_sel);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(16'hFFFF);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (faulty[m]) rom_fault(m, FAULT_ROM_BIT + (seed + m) % 4, seed + m);
  end
endtask

// A ROM that times out under the ROM program gives no verdict: FAIL and GROUP_FAIL clear, no
// signature record, and the seed in RESULT_COLFAIL. Alone, beside ROMs that pass or fail
// their verdict, and together with an SRAM that times out under a user program.
task automatic test_rom_grant_timeout(input int seed);
  logic [NUM_MEMS-1:0] one;
  logic [NUM_MEMS-1:0] timeouts;
  logic [NUM_MEMS-1:0] faulty;
  int                  small_rom;
  int                  other_rom;
  int                  sram;
  power_up();
  tran_watch = 1'b1;
  small_rom  = first_of_type(TYPE_RA);
  sram       = first_of_type(TYPE_TA);
  other_rom  = -1;
  for (int m = NUM_MEMS - 1; m >= 0; m--) if (type_of(m) == TYPE_RA && m != small_rom) other_rom = m;
  one = NUM_MEMS'(1) << small_rom;

  // The small ROM alone, GRANT_TIMEOUT 50, in first-fail and full-log modes
  for (int mode = DIAG_FIRST_FAIL; mode <= DIAG_FULL_LOG; mode++) begin
    string what;
    what = $sformatf("ROM %0d alone never granted, mode %0d", small_rom, mode);
    timeout_model(int'(PROG_ROM_SIG), one, '0, seed);
    timeout_run(int'(PROG_ROM_SIG), one, one, 32'h40 | 32'(mode), '0, 50, what);
    reg_write(REG_RESULT_SEL, 32'(small_rom));
    reg_expect(REG_RESULT_STATUS, 32'h0, 32'h03FF_0000, {what, ": SESSION"});
    reg_expect(REG_SESSIONS, 32'h1, '1, {what, ": SESSIONS"});
    reg_expect(REG_GROUP_FAIL, 32'h0, '1, {what, ": GROUP_FAIL"});
  end

  // Every ROM enabled and the other ra instance faulty: its verdict fails and is logged,
  // the timed-out one stays clear
  faulty = NUM_MEMS'(1) << other_rom;
  timeout_model(int'(PROG_ROM_SIG), rom_set(), faulty, seed);
  timeout_run(int'(PROG_ROM_SIG), rom_set(), one, 32'h42, faulty, 50,
              $sformatf("ROM %0d never granted beside faulty ROM %0d", small_rom, other_rom));
  reg_expect(REG_GROUP_FAIL, 32'(1) << (other_rom / NUM_COLLARS), '1, "faulty ROM beside a time-out: GROUP_FAIL");

  // A user program of march and signature elements on every memory, the small ROM and ta
  // never granted
  build_mixed_program(seed);
  timeouts = one | (NUM_MEMS'(1) << sram);
  timeout_model(0, ALL_MEMS, '0, seed);
  timeout_run(0, ALL_MEMS, timeouts, 32'h41, '0, 80,
              $sformatf("ROM %0d and SRAM %0d never granted under a user program", small_rom, sram));
endtask

// ABORT while a ROM waits for its grant under the ROM program: no verdict and no grant
// error, the seed in RESULT_COLFAIL, one launch in PASSES
task automatic test_rom_grant_abort(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [NUM_MEMS-1:0] waiting;
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         status;
  logic [31:0]         result;
  logic [DATA_W-1:0]   col_fail;
  longint              done_by;
  int                  small_rom;
  int                  other_rom;
  int                  due;
  bit                  verdict;
  power_up();
  tran_watch = 1'b1;
  small_rom  = first_of_type(TYPE_RA);
  other_rom  = -1;
  for (int m = NUM_MEMS - 1; m >= 0; m--) if (type_of(m) == TYPE_RA && m != small_rom) other_rom = m;
  waiting = NUM_MEMS'(1) << small_rom;

  // Round 0 the waiting ROM alone, round 1 every ROM with the other ra faulty, its pass
  // ended well before the ABORT and brom's still running
  for (int round = 0; round < 2; round++) begin
    string      what;
    diag_mode_e mode;
    mode    = round == 0 ? DIAG_FULL_LOG : DIAG_FIRST_FAIL;
    enables = round == 0 ? waiting : rom_set();
    faulty  = round == 0 ? '0 : NUM_MEMS'(1) << other_rom;
    what    = $sformatf("ABORT with ROM %0d waiting for its grant, round %0d", small_rom, round);
    timeout_model(int'(PROG_ROM_SIG), enables, faulty, seed + round);
    cmb_model_set_diag_mode(int'(mode));
    predict_and_arm(enables & ~waiting, faulty != '0);
    host_setup(int'(PROG_ROM_SIG), enables);
    reg_write(REG_MODE, 32'h40 | 32'(mode));
    reg_write(REG_GRANT_TIMEOUT, 32'h1000);
    tran_clear();
    diag_forget();
    pin_clear();
    tran_handshake_forget();
    grant_set_all(GRANT_PROMPT);
    grant_set(small_rom, GRANT_NEVER);
    grant_arm();
    tran_abort_cycle      = -1;
    tran_abort_taken      = 1'b0;
    tran_release_on_abort = '0;
    reg_write(REG_CTRL, CMD_START);
    for (int tries = 0; tries < 2000 && mem_req[small_rom] !== 1'b1; tries++) @(posedge clk);
    repeat (1000) @(posedge clk);
    if (mem_req[small_rom] !== 1'b1) fail($sformatf("%s: its request is low before the ABORT", what));
    reg_write(REG_CTRL, CMD_ABORT);
    abort_landed = cycle;
    wait_done(20000, status);
    done_by = cycle;
    if (tran_req_fall[small_rom] < tran_abort_cycle || tran_req_fall[small_rom] > done_by) begin
      fail($sformatf("%s: request fell at cycle %0d, ABORT at %0d, DONE by %0d", what,
                     tran_req_fall[small_rom], tran_abort_cycle, done_by));
    end
    check_results(enables & ~waiting, 1'b1, what);
    untaken_result(small_rom, 1'b0, what, round == 0 ? 0 : -1);

    // The faulty ROM's verdict stands where its pass ended well before the ABORT
    verdict = 1'b0;
    if (faulty != '0) begin
      read_result(other_rom, result, col_fail);
      due     = verdict_due(other_rom, 1'b1);
      verdict = due == 1 ? model_signature(other_rom) != golden_of(other_rom) : result[1];
      $display("%s: ROM %0d read %0d words, verdict %s, FAIL %b", what, other_rom,
               pin_reads[other_rom], due == 1 ? "due" : due == 2 ? "either" : "not due", result[1]);
      if (result[1] !== verdict) begin
        fail($sformatf("%s: ROM %0d FAIL %b, expected %b", what, other_rom, result[1], verdict));
      end
    end
    reg_expect(REG_STATUS, 32'h8A | (32'(verdict) << ST_FAIL), 32'h3FF, {what, ": STATUS"});
    reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
    reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
    reg_expect(REG_GROUP_FAIL, 32'(verdict) << (other_rom / NUM_COLLARS), '1, {what, ": GROUP_FAIL"});
    rom_records(mode, what);
    if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));
    clear_irq();
  end
  grant_set_all(GRANT_PROMPT);
endtask

// Transparent-capable SRAMs and the ROM that time out under select 12 while the others run,
// after a whole run that left their prediction registers loaded, and an SRAM that an ABORT
// catches while it waits: no FAIL, no record, TESTED clear and the content untouched
task automatic test_tran_grant_timeout(input int seed);
  logic [NUM_MEMS-1:0] timeouts;
  logic [NUM_MEMS-1:0] faulty;
  int                  partner;
  int                  addr;
  power_up();
  tran_model_setup(int'(PROG_TRANS_CM), seed);
  tran_run(int'(PROG_TRANS_CM), tran_mems(), DIAG_FIRST_FAIL, '0, "select 12 before the time-outs");

  // tf with spares, the two-port th and the ROM never granted
  timeouts = '0;
  timeouts[first_of_type(TYPE_TF)] = 1'b1;
  timeouts[first_of_type(TYPE_TH)] = 1'b1;
  timeouts[first_of_type(TYPE_RA)] = 1'b1;
  tran_model_setup(int'(PROG_TRANS_CM), seed + 1);
  timeout_run(int'(PROG_TRANS_CM), tran_mems(), timeouts, tran_mode(DIAG_FIRST_FAIL), '0, 64,
              "tf, th and ra never granted, first-fail mode");

  // Full-log mode, with a stuck bit in the other tf so that the log holds its records
  partner = -1;
  for (int m = NUM_MEMS - 1; m >= 0; m--) begin
    if (type_of(m) == TYPE_TF && !timeouts[m]) partner = m;
  end
  tran_model_setup(int'(PROG_TRANS_CM), seed + 2);
  addr = seed % int'(MEM_TYPES[TYPE_TF].depth);
  void'(cmb_model_add_fault(partner, FAULT_STUCK_AT, addr, seed % 16, 0, 0, 1, 0));
  session_fault_kinds[partner][FAULT_STUCK_AT] = 1'b1;
  faulty = NUM_MEMS'(1) << partner;
  timeout_run(int'(PROG_TRANS_CM), tran_mems(), timeouts, tran_mode(DIAG_FULL_LOG), faulty, 64,
              $sformatf("tf, th and ra never granted, mem %0d faulty, full-log mode", partner));

  // ABORT while tf waits and the other memories are in their passes, so that they restore:
  // the waiting memory takes part in no restore pass and its compare
  begin
    logic [NUM_MEMS-1:0] waiting;
    logic [31:0]         status;
    string               what;
    int                  mem;
    mem     = first_of_type(TYPE_TF);
    waiting = NUM_MEMS'(1) << mem;
    what    = $sformatf("ABORT with mem %0d waiting for its grant, mem %0d in its pass", mem, partner);
    tran_model_setup(int'(PROG_TRANS_CM), seed + 3);
    grant_set_all(GRANT_PROMPT);
    grant_set(mem, GRANT_NEVER);
    predict_and_arm(tran_mems() & ~waiting, 1'b0);
    host_setup(int'(PROG_TRANS_CM), tran_mems());
    reg_write(REG_MODE, tran_mode(DIAG_FULL_LOG));
    reg_write(REG_GRANT_TIMEOUT, 32'h1000);
    tran_clear();
    diag_forget();
    tran_handshake_forget();
    grant_arm();
    tran_abort_cycle      = -1;
    tran_abort_taken      = 1'b0;
    tran_release_on_abort = tran_srams();
    reg_write(REG_CTRL, CMD_START);
    for (int tries = 0; tries < 5000 && op_seen[partner] < 200; tries++) @(posedge clk);
    if (mem_req[mem] !== 1'b1 || op_seen[partner] < 200) begin
      fail($sformatf("%s: request %b, %0d ops of mem %0d before the ABORT", what, mem_req[mem],
                     op_seen[partner], partner));
    end
    reg_write(REG_CTRL, CMD_ABORT);
    wait_status(ST_DONE, 1'b1, tran_restore_bound(tran_mems()) + 10, status, 2);
    monitor_released = '0;
    diag_drain_now(what);
    check_results(tran_mems() & ~waiting, 1'b1, what);
    untaken_result(mem, 1'b0, what);
    for (int r = 0; r < diag_seen[mem].size(); r++) begin
      fail($sformatf("%s: mem %0d logged %s", what, mem, record_text(diag_seen[mem][r])));
    end
    reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
    reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
    content_check(tran_mems(), '0, what);
    if (mem_req !== '0) fail($sformatf("%s: requests %b after DONE", what, mem_req));
    tran_clear();
    grant_set_all(GRANT_PROMPT);
  end
endtask

`CMB_TEST("rom_grant_timeout",  test_rom_grant_timeout(test_seed))
`CMB_TEST("rom_grant_abort",    test_rom_grant_abort(test_seed))
`CMB_TEST("tran_grant_timeout", test_tran_grant_timeout(test_seed))
