// ECC counters and records under a transparent ABORT, and in repair passes

// Compared reads a memory issued after the ABORT's edge. The pins lag the context, so the
// memory goes on with the model's ops up to the end of its step or of the step after, and
// then runs one restore pass of a read and a write per word, or stops. A restore read is a
// first read and a pass without a write stops at the next op, so neither adds a compare.
function automatic int ecc_run_after_reads(input int mem, input string what);
  int              from;
  int              ops;
  int              depth;
  int              reads;
  int              write;
  int              addr;
  bit [DATA_W-1:0] data;
  bit [31:0]       mask;
  from  = tran_abort_seen[mem];
  ops   = restore_seen[mem].size();
  depth = int'(MEM_TYPES[type_of(mem)].depth);
  reads = 0;
  for (int k = 0; k <= ops && k <= 2 * MAX_OPS; k++) begin
    bit boundary;
    if (k > 0) begin
      if (from + k - 1 >= op_expected[mem]) break;
      cmb_model_get_op(mem, from + k - 1, write, addr, data, mask);
      if (restore_seen[mem][k-1].write != (write != 0) || restore_seen[mem][k-1].addr != addr) break;
      if (write == 0 && cmb_model_op_lead(mem, from + k - 1) == 0) reads++;
    end
    boundary = from + k == op_expected[mem] || from + k == 0 || cmb_model_op_lead(mem, from + k) != 0;
    if (boundary && (ops - k == 0 || ops - k == 2 * depth)) return reads;
  end
  fail($sformatf("%s: mem %0d at op %0d, %0d ops after the ABORT fit no stop", what, mem, from, ops));
  return reads;
endfunction

// Select 12 cut by ABORT after target ops of the trigger
int ecc_run_unlogged = 0;

task automatic ecc_run_abort_once(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                                  input bit ecc_log, input int trigger, input int target,
                                  input int extra, input string what);
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         status;
  longint              bound;
  int                  after;
  int                  reads;

  faulty = ecc_run_faulty() & enables;
  predict_and_arm(enables, 1'b1);
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  host_setup(int'(PROG_TRANS_CM), enables);
  reg_write(REG_MODE, tran_mode(mode) | ecc_run_log(ecc_log));
  tran_clear();
  diag_forget();
  for (int m = 0; m < NUM_MEMS; m++) begin
    tran_fail_issue[m].delete();
    restore_seen[m].delete();
  end
  tran_abort_cycle      = -1;
  tran_abort_taken      = 1'b0;
  tran_release_on_abort = enables & tran_srams();
  monitor_released      = '0;
  budget_peak           = 0;
  reg_write(REG_CTRL, CMD_START);

  restore_wait_first(trigger, what);
  restore_command_at(first_op_cycle[trigger] + tran_issue_offset(trigger, target - 1) + extra,
                     CMD_ABORT);
  restore_taken(what);
  if (tran_abort_seen[trigger] != target) begin
    fail($sformatf("%s: ABORT found mem %0d at op %0d (%s), aimed at op %0d", what, trigger,
                   tran_abort_seen[trigger], tran_place(trigger, tran_abort_seen[trigger]), target));
  end

  bound = tran_restore_bound(enables);
  wait_status(ST_DONE, 1'b1, bound + 10, status, 2);
  if (cycle - tran_abort_cycle > bound + 10) begin
    fail($sformatf("%s: DONE %0d cycles after ABORT, bound %0d", what, cycle - tran_abort_cycle, bound));
  end
  if (status[ST_ABORTED] !== 1'b1 || status[ST_PASS] !== 1'b0) begin
    fail($sformatf("%s: STATUS %h after ABORT", what, status));
  end
  diag_drain_now(what);
  monitor_released = '0;
  check_results(enables, 1'b1, what);
  tran_abort_records(enables, what);
  reg_expect(REG_LOG_STATUS, 32'h0, 32'h3F, {what, ": LOG_STATUS.COUNT"});
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  content_check(enables & ~faulty, enables & faulty, what);

  // Every word of a faulty memory holds the same stuck bits, so every compared read fails
  ecc_run_expect_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!enables[m]) continue;
    after = ecc_run_after_reads(m, what);
    reads = 0;
    for (int r = 0; r < diag_seen[m].size(); r++) reads += !record_is_signature(diag_seen[m][r]);
    if (faulty[m]) begin
      ecc_run_count(m, ecc_run_plan[m][0].ones | ecc_run_plan[m][0].zeros, fail_reads[m] + after);
      if (mode == DIAG_FULL_LOG) ecc_run_unlogged += fail_reads[m] + after - reads;
    end
    $display("%s: mem %0d stood %s at the ABORT, %0d failing reads before it and %0d compared after it, %0d read records",
             what, m, tran_place(m, tran_abort_seen[m]), fail_reads[m], after, reads);
    if (m == trigger && faulty[m] && after == 0) begin
      fail($sformatf("%s: mem %0d issued no compared read after the ABORT", what, m));
    end
  end
  ecc_run_counters_check(enables, 1'b0, what);
  tran_clear();
  reg_write(REG_CTRL, CMD_CONTINUE);
endtask

// Counters across a transparent ABORT
task automatic test_ecc_run_abort(input int seed);
  logic [NUM_MEMS-1:0] enables;
  bit   [DATA_W-1:0]   bits;
  int                  first_ea;
  int                  first_eb;
  int                  second_eb;
  int                  depth;
  int                  step;
  int                  elem;

  tran_watch = 1'b1;
  void'($urandom(seed * 7919 + 3));
  power_up();
  first_ea  = ecc_run_first_of(TYPE_EA);
  first_eb  = ecc_run_first_of(TYPE_EB);
  second_eb = -1;
  enables   = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    enables[m] = type_of(m) inside {TYPE_EA, TYPE_EB};
    if (type_of(m) == TYPE_EB && m != first_eb) second_eb = m;
  end

  ecc_run_plan_clear();
  bits = ecc_run_bits(first_ea, 0, 1, ECC_RUN_CE, 1'b0) | ecc_run_bits(first_ea, 1, 2, ECC_RUN_DUE, 1'b1);
  for (int a = 0; a < int'(MEM_TYPES[TYPE_EA].depth); a++) ecc_run_plan_mixed(first_ea, a, bits);
  bits = ecc_run_bits(first_eb, 0, 3, ECC_RUN_MIS, 1'b0);
  for (int a = 0; a < int'(MEM_TYPES[TYPE_EB].depth); a++) ecc_run_plan_mixed(first_eb, a, bits);
  bits = ecc_run_bits(second_eb, 0, 4, ECC_RUN_UND, 1'b1);
  for (int a = 0; a < int'(MEM_TYPES[TYPE_EB].depth); a++) ecc_run_plan_mixed(second_eb, a, bits);

  // Each step of elements 2 and 3 is a first read, the write gap, the write and the verify read.
  // In full-log mode nothing drains the log before the ABORT, so the ABORT comes early in
  // element 2, before the three faulty memories have failed 32 reads and the log holds them.
  depth            = int'(MEM_TYPES[TYPE_EB].depth);
  ecc_run_unlogged = 0;
  for (int round = 0; round < 3; round++) begin
    diag_mode_e mode;
    bit         ecc_log;
    mode    = round == 2 ? DIAG_FIRST_FAIL : DIAG_FULL_LOG;
    ecc_log = round != 1;
    elem    = round == 2 ? 3 : 2;
    step    = 2 + int'($urandom_range(mode == DIAG_FULL_LOG ? 3 : depth - 5));
    ecc_run_tran_setup(enables, ecc_log, seed * 5 + round);
    ecc_run_abort_once(enables, mode, ecc_log, first_eb, (elem == 3 ? 5 : 2) * depth + 3 * step + 1,
                       2, $sformatf("ABORT in step %0d of element %0d, mode %0d, ECC_LOG %0d", step,
                                    elem, mode, ecc_log));
  end
  if (ecc_run_unlogged == 0) fail("no counted read went unlogged after an ABORT in full-log mode");
endtask

// Repair plan
function automatic void ecc_run_plan_io(input int mem, input int io, input int first_row);
  for (int r = 0; r < 3; r++) begin
    bit [DATA_W-1:0] bit_mask;
    bit_mask     = '0;
    bit_mask[io] = 1'b1;
    ecc_run_plan_add(mem, cmb_model_address(int'(type_of(mem)), first_row + r, 0),
                     r % 2 ? bit_mask : '0, r % 2 ? '0 : bit_mask);
  end
endfunction

function automatic void ecc_run_plan_repair(input int first_ea, input int first_eb, input int second_ea,
                                            input int second_eb);
  bit [DATA_W-1:0] bits;
  ecc_run_plan_clear();
  bits = ecc_run_bits(first_ea, 0, 2, ECC_RUN_DUE, 1'b0) | ecc_run_bits(first_ea, 1, 1, ECC_RUN_CE, 1'b1);
  ecc_run_plan_add(first_ea, cmb_model_address(TYPE_EA, 5, 1), bits, '0);
  ecc_run_plan_io(first_ea, 20, 8);
  ecc_run_plan_add(first_eb, cmb_model_address(TYPE_EB, 3, 2), ecc_run_bits(first_eb, 0, 3, ECC_RUN_MIS, 1'b0),
                   '0);
  ecc_run_plan_io(first_eb, 9, 6);
  ecc_run_plan_add(second_eb, cmb_model_address(TYPE_EB, 2, 0), '0,
                   ecc_run_bits(second_eb, 0, 4, ECC_RUN_UND, 1'b1));
  ecc_run_plan_io(second_ea, 4, 1);
endfunction

// Counters from the records' fields
function automatic void ecc_run_count_fields(input logic [NUM_MEMS-1:0] enables, input string what);
  ecc_run_expect_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int unsigned type_id;
    type_id = type_of(m);
    if (!enables[m] || !has_ecc(type_id)) continue;
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      bit [95:0] record;
      record = diag_seen[m][r];
      for (int w = 0; w < int'(MEM_TYPES[type_id].ecc_words); w++) begin
        logic [7:0] syndrome;
        logic [1:0] code;
        bit         column;
        syndrome = record[64+10*w+:8];
        code     = record[72+10*w+:2];
        column   = ecc_checks::is_column(type_id, int'(syndrome));
        if ((code == 2'd0 && syndrome != '0) || (code == 2'd1 && !column) ||
            (code == 2'd2 && (syndrome == '0 || column)) ||
            (code == 2'd3 && syndrome != '0 && !column) || (syndrome >> ecc_r(type_id)) != '0) begin
          fail($sformatf("%s: mem %0d record %0d codeword %0d: class %0d with syndrome %h", what, m, r,
                         w, code, syndrome));
        end
        if (code == 2'd1) ecc_run_expect[m][ECC_RUN_CE]++;
        if (code == 2'd2) ecc_run_expect[m][ECC_RUN_DUE]++;
        if (code == 2'd3) ecc_run_expect[m][syndrome != '0 ? ECC_RUN_MIS : ECC_RUN_UND]++;
      end
    end
  end
endfunction

// Repair registers
logic [31:0] ecc_run_repair_words [NUM_MEMS][3];

task automatic ecc_run_repair_read(input bit compare, input string what);
  logic [31:0] word;
  for (int m = 0; m < NUM_MEMS; m++) begin
    reg_write(REG_RESULT_SEL, 32'(m));
    for (int w = 0; w < 3; w++) begin
      reg_read(REG_RESULT_SEL + 12'(8 + 4 * w), word);
      if (compare && word !== ecc_run_repair_words[m][w]) begin
        fail($sformatf("%s: mem %0d repair word %0d is %h, with ECC_LOG set %h", what, m, w, word,
                       ecc_run_repair_words[m][w]));
      end
      ecc_run_repair_words[m][w] = word;
    end
  end
endtask

// Repair passes with MAX_PASSES 2. The first ea and eb pass their re-tests, the second ones
// fail theirs on a bad spare cell and end unrepairable.
task automatic test_ecc_run_repair(input int seed);
  logic [NUM_MEMS-1:0] enables;
  bit   [67:0]         repair;
  int                  first_ea;
  int                  first_eb;
  int                  second_ea;
  int                  second_eb;
  int                  flags;
  string               what;

  void'($urandom(seed * 7919 + 4));
  first_ea  = ecc_run_first_of(TYPE_EA);
  first_eb  = ecc_run_first_of(TYPE_EB);
  second_ea = -1;
  second_eb = -1;
  enables   = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    enables[m] = type_of(m) inside {TYPE_EA, TYPE_EB};
    if (type_of(m) == TYPE_EA && m != first_ea) second_ea = m;
    if (type_of(m) == TYPE_EB && m != first_eb) second_eb = m;
  end
  ecc_run_plan_repair(first_ea, first_eb, second_ea, second_eb);

  for (int round = 0; round < 2; round++) begin
    bit ecc_log;
    ecc_log = round == 0;
    what    = $sformatf("repair passes, ECC_LOG %0d", ecc_log);

    // A system reset clears the soft repairs of the round before
    power_up();
    clear_spare_faults();
    model_setup(int'(PROG_MARCH_CM));
    cmb_model_set_ecc_log(int'(ecc_log));
    ecc_run_plan_apply();
    bad_spare_row(second_eb, 0, 1, 7, 1'b1);
    if (cmb_model_add_spare_fault(second_eb, 0, 0, 0, 1, 7, 1) < 0) fail("spare row fault refused");
    bad_spare_col(second_ea, 0, 6, 1, 1'b1);
    if (cmb_model_add_spare_fault(second_ea, 1, 0, 6, 1, 0, 1) < 0) fail("spare column fault refused");
    model_launches(enables);
    cmb_model_set_repair_mode(1, 2);
    cmb_model_predict();
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!enables[m]) continue;
      flags = cmb_model_repair_result(m, repair);
      if (cmb_model_passes(m) != 2 || flags[1:0] != ((m == first_ea || m == first_eb) ? 2'b01 : 2'b10)) begin
        fail($sformatf("%s: the model gives mem %0d %0d passes, flags %b; the plan needs 2 passes and %s",
                       what, m, cmb_model_passes(m), flags[1:0],
                       tran_text(m == first_ea || m == first_eb, "REPAIRED", "UNREPAIRABLE")));
      end
    end

    predict_and_arm(enables, 1'b1);
    monitor_repeats = 1'b1;
    tb_repair_mode  = 1'b1;
    tb_max_passes   = 2;
    host_setup(int'(PROG_MARCH_CM), enables);
    reg_write(REG_MODE, 32'h0000_0210 | ecc_run_log(ecc_log) | 32'(DIAG_FULL_LOG));
    clear_irq();
    diag_forget();
    reg_write(REG_CTRL, CMD_START);
    diag_drain(40 * model_total_ops(enables) + 40000, 1'b0, what);
    model_results_compare(enables, DIAG_FULL_LOG, what);

    // Pass 1 fails only in the planned words, three reads of D and two of not D at each. The
    // counters take every pass: a memory whose re-test passed counts exactly pass 1, one
    // whose re-test failed counts more.
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (enables[m]) ecc_run_march_records(NUM_MEMS'(1) << m, ecc_log, cmb_model_pass_session(m, 1), what);
    end
    if (ecc_log) begin
      int pass_one [NUM_MEMS][4];
      ecc_run_expect_clear();
      for (int m = 0; m < NUM_MEMS; m++) begin
        for (int i = 0; i < ecc_run_plan[m].size(); i++) begin
          ecc_run_count(m, ecc_run_plan[m][i].ones, 3);
          ecc_run_count(m, ecc_run_plan[m][i].zeros, 2);
        end
      end
      pass_one = ecc_run_expect;
      ecc_run_count_fields(enables, what);
      for (int m = 0; m < NUM_MEMS; m++) begin
        int first;
        int all;
        if (!enables[m]) continue;
        first = 0;
        all   = 0;
        for (int c = 0; c < 4; c++) begin
          first += pass_one[m][c];
          all   += ecc_run_expect[m][c];
          if (cmb_model_pass_fail_count(m, 2) == 0 && ecc_run_expect[m][c] != pass_one[m][c]) begin
            fail($sformatf("%s: mem %0d counts %0d in counter %0d of its records, its plan gives %0d",
                           what, m, ecc_run_expect[m][c], c, pass_one[m][c]));
          end
        end
        if (cmb_model_pass_fail_count(m, 2) > 0 && all <= first) begin
          fail($sformatf("%s: mem %0d failed in pass 2, and its records count %0d codewords, pass 1 alone %0d",
                         what, m, all, first));
        end
      end
    end
    ecc_run_counters_check(enables, 1'b1, what);
    ecc_run_repair_read(round > 0, what);
    monitor_repeats = 1'b0;
    tb_repair_mode  = 1'b0;
    cmb_model_set_repair_mode(0, 1);
    clear_irq();
  end
  clear_spare_faults();
endtask
