// Transparent programs in INFIELD mode with prompt grants, against the model

// Memories a transparent run may enable: the transparent-capable SRAMs and the ROMs
function automatic logic [NUM_MEMS-1:0] tran_mems();
  logic [NUM_MEMS-1:0] mems;
  for (int m = 0; m < NUM_MEMS; m++) mems[m] = is_rom(type_of(m)) || is_transparent(type_of(m));
  return mems;
endfunction

function automatic logic [NUM_MEMS-1:0] tran_srams();
  logic [NUM_MEMS-1:0] mems;
  for (int m = 0; m < NUM_MEMS; m++) mems[m] = !is_rom(type_of(m)) && is_transparent(type_of(m));
  return mems;
endfunction

function automatic logic [31:0] tran_mode(input diag_mode_e mode, input bit infield = 1'b1);
  return 32'h0000_0300 | (32'h1 << MODE_TRANSPARENT) | (32'(infield) << MODE_INFIELD) | 32'(mode);
endfunction

// Writing elements of selects 12 and 14 that end with a verify read (the two up elements)
function automatic bit tran_cm_verify(input int elem);
  return elem inside {2, 3};
endfunction

// Iterations of select 14's loop on a type, none on sub-array types
function automatic int tran_loop_levels(input int unsigned type_id);
  if (MEM_TYPES[type_id].org == ORG_SUBARRAY) return 0;
  return $clog2(int'(MEM_TYPES[type_id].width)) + 1;
endfunction

// Ops and write gaps per word of selects 12 to 14 on a transparent-capable SRAM type
function automatic int tran_ops_per_word(input int prog_sel, input int unsigned type_id);
  if (prog_sel == int'(PROG_TRANS_LR)) return 15;
  if (prog_sel == int'(PROG_TRANS_UCF)) return 13 + 5 * tran_loop_levels(type_id);
  return 13;
endfunction

function automatic int tran_gaps_per_word(input int prog_sel, input int unsigned type_id);
  if (prog_sel == int'(PROG_TRANS_UCF)) return 4 + tran_loop_levels(type_id);
  return 4;
endfunction

// Cycles of ops and gaps of one memory running a transparent select alone
function automatic longint tran_work(input int prog_sel, input int unsigned type_id);
  return longint'(MEM_TYPES[type_id].depth) *
         (tran_ops_per_word(prog_sel, type_id) +
          tran_gaps_per_word(prog_sel, type_id) * (int'(MEM_TYPES[type_id].latency) + 1));
endfunction

function automatic bit record_is_signature(input bit [95:0] record);
  return record[51];
endfunction

// Model in transparent mode with the memories that a transparent run may enable, and fresh
// start content in every SRAM
task automatic tran_model_setup(input int prog_sel, input int seed, input bit infield = 1'b1);
  model_setup(prog_sel);
  rom_golden_agree("tb_tran golden");
  cmb_model_set_transparent(1);
  cmb_model_set_infield(int'(infield));
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(tran_mems()[m]));
  cmb_model_set_budget(16'hFFFF);
  if (cmb_model_start_error() != 0) begin
    fail($sformatf("model refuses select %0d in transparent mode: %h", prog_sel,
                   cmb_model_start_error()));
  end
  content_seed(seed);
endtask

// Faults of one class, spread over the transparent SRAMs but one, which stays fault-free
// so that its content is checked against its snapshot
localparam int TRAN_CLASSES = 5;

function automatic string tran_class_name(input int fault_class);
  case (fault_class)
    0:       return "stuck-at";
    1:       return "transition";
    2:       return "coupling";
    3:       return "address decoder";
    default: return "read disturb";
  endcase
endfunction

function automatic logic [NUM_MEMS-1:0] tran_inject(input int fault_class, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  int                  good;
  int                  count;
  int                  kind;
  faulty = '0;
  good   = (seed + fault_class) % 5;
  count  = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!tran_srams()[m]) continue;
    if (count != good) begin
      case (fault_class)
        0:       kind = FAULT_STUCK_AT;
        1:       kind = FAULT_TRANSITION;
        2:       kind = FAULT_STATE_CPL + (seed + m) % 3;
        3:       kind = FAULT_ADDR_NONE + (seed + m) % 3;
        default: kind = FAULT_READ_DISTURB;
      endcase
      cmb_model_random_faults(m, kind, 1 + (seed + m) % 2, seed * 131 + fault_class * 17 + m * 7);
      session_fault_kinds[m][kind] = 1'b1;
      faulty[m] = 1'b1;
    end
    count++;
  end
  return faulty;
endfunction

// Records of each memory against the model record for record; a signature record has
// PAIRED set, a march element's index, iteration and op index 0, and the launch's session
task automatic tran_compare(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                            input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] col_fail;
  bit   [95:0]       expected;
  bit   [95:0]       record;
  int                count;
  int                read_records;
  int                prints;

  cmb_model_set_diag_mode(int'(mode));
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, col_fail);
    cmb_model_set_session(m, int'(result[25:16]));
    count        = enables[m] ? cmb_model_log_count(m) : 0;
    read_records = 0;
    prints       = 0;
    if (diag_seen[m].size() != count) begin
      fail($sformatf("%s: mem %0d exported %0d records, model %0d", what, m, diag_seen[m].size(),
                     count));
    end
    for (int r = 0; r < diag_seen[m].size(); r++) begin
      record = diag_seen[m][r];
      if (r < count) begin
        void'(cmb_model_get_log(m, r, expected));
        if (record !== expected && prints < 5) begin
          fail($sformatf("%s: mem %0d record %0d is %s paired %b, model %s paired %b", what, m, r,
                         record_text(record), record[51], record_text(expected), expected[51]));
          prints++;
        end
      end
      if (!cmb_model_log_well_formed(record) && prints < 5) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r, record));
        prints++;
      end
      if (!record_is_signature(record)) begin
        read_records++;
      end else if (is_rom(type_of(m)) || record[37:32] < 2 || record[47:38] != 0 ||
                   record[50:48] != 0 || record[9:0] !== result[25:16]) begin
        fail($sformatf("%s: mem %0d signature record %0d is %s", what, m, r, record_text(record)));
      end
    end
    if (mode == DIAG_GONOGO && diag_seen[m].size() != 0) begin
      fail($sformatf("%s: mem %0d exported %0d records in go/no-go mode", what, m,
                     diag_seen[m].size()));
    end
    if (mode == DIAG_FULL_LOG && enables[m] && !is_rom(type_of(m)) && fail_reads[m] != read_records) begin
      fail($sformatf("%s: mem %0d saw %0d failing compared reads at the pins, exported %0d read records",
                     what, m, fail_reads[m], read_records));
    end
  end
endtask

// One transparent run. The op streams are checked op by op by the monitors, gaps exactly
// where nothing can hold a context; afterwards the results, the records and every SRAM's
// content: the snapshot for a fault-free memory, the model's final content for a faulty one.
task automatic tran_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                        input diag_mode_e mode, input logic [NUM_MEMS-1:0] faulty,
                        input string what, input bit infield = 1'b1,
                        input bit exact_gaps = 1'b1);
  longint limit;
  predict_and_arm(enables, faulty != '0);
  monitor_exact_gaps = exact_gaps && (faulty == '0 || mode == DIAG_GONOGO);
  grant_set_all(GRANT_PROMPT);
  grant_arm();
  host_setup(prog_sel, enables);
  reg_write(REG_MODE, tran_mode(mode, infield));
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m]) limit += 2500 * (cmb_model_fail_read_count(m) + 8);
  end
  diag_drain(limit, 1'b0, what);
  check_results(enables, 1'b0, what);
  tran_compare(enables, mode, what);
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_GRANT_ERRS, 32'h0, '1, {what, ": GRANT_ERRS"});
  content_check(enables & ~faulty, enables & faulty, what);
  if (mem_req !== '0) fail($sformatf("%s: requests %b still high after DONE", what, mem_req));
  monitor_exact_gaps = 1'b0;
  clear_irq();
endtask

// Every memory with a transparent-capable type or a ROM, fault-free: PASS, and each SRAM
// holds exactly its start content afterwards
task automatic test_tran_clean(input int prog_sel, input int seed);
  power_up();
  for (int round = 0; round < 2; round++) begin
    tran_model_setup(prog_sel, seed * 3 + round);
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (cmb_model_fail(m) != 0) fail($sformatf("model fails fault-free mem %0d", m));
    end
    tran_run(prog_sel, tran_mems(), round == 0 ? DIAG_FIRST_FAIL : DIAG_FULL_LOG,
             '0, $sformatf("select %0d fault-free, round %0d", prog_sel, round));
  end
endtask

// Each fault class in one diagnosis mode
task automatic test_tran_faults(input int prog_sel, input diag_mode_e mode, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  power_up();
  for (int fault_class = 0; fault_class < TRAN_CLASSES; fault_class++) begin
    tran_model_setup(prog_sel, seed * 11 + fault_class);
    faulty = tran_inject(fault_class, seed);
    tran_run(prog_sel, tran_mems(), mode, faulty,
             $sformatf("select %0d, %s faults, mode %0d", prog_sel, tran_class_name(fault_class),
                       mode));
  end
endtask

// A bit stuck at 0 in every word of every transparent SRAM, so that every verify read of
// not D fails: the log fills again and again in full-log mode and each fill takes CONTINUE
task automatic test_tran_log_full(input int prog_sel, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  power_up();
  tran_model_setup(prog_sel, seed);
  faulty = tran_srams();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int bit_index;
    if (!faulty[m]) continue;
    bit_index = (seed + m) % int'(MEM_TYPES[type_of(m)].width);
    for (int addr = 0; addr < int'(MEM_TYPES[type_of(m)].depth); addr++) begin
      void'(cmb_model_add_fault(m, FAULT_STUCK_AT, addr, bit_index, 0, 0, 0, 0));
    end
    session_fault_kinds[m][FAULT_STUCK_AT] = 1'b1;
  end
  tran_run(prog_sel, tran_mems(), DIAG_FULL_LOG, faulty,
           $sformatf("select %0d, a stuck bit in every word", prog_sel));
  if (diag_fills < 2) fail($sformatf("the log filled %0d times, the test needs 2 or more", diag_fills));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (faulty[m] && fail_reads[m] < int'(MEM_TYPES[type_of(m)].depth)) begin
      fail($sformatf("mem %0d: %0d failing verify reads, fewer than its %0d words", m,
                     fail_reads[m], MEM_TYPES[type_of(m)].depth));
    end
  end
endtask

// Whether a record names a verify read of select 12 or 14: op 2 of a writing element that has
// one, and ops 2 and 4 of select 14's loop element
function automatic bit tran_verify_record(input int prog_sel, input bit [95:0] record);
  if (record[50:48] == 3'd2 && tran_cm_verify(int'(record[37:32]))) return 1'b1;
  return prog_sel == int'(PROG_TRANS_UCF) && record[37:32] == 6'd7 && record[50:48] inside {3'd2, 3'd4};
endfunction

// Transparent March C- (or select 14) with one stuck bit: its verify reads give read records
// whose addresses are the stuck word's, and column-fail bits. Only the verify reads are
// compared, so every read record names one of them.
task automatic test_tran_stuck_addresses(input int prog_sel, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         result;
  logic [DATA_W-1:0]   col_fail;
  int                  mem;
  int                  addr;
  int                  bit_index;
  int                  addressed;
  power_up();
  for (int mode = DIAG_FIRST_FAIL; mode <= DIAG_FULL_LOG; mode++) begin
    tran_model_setup(prog_sel, seed + mode);
    mem       = -1;
    faulty    = '0;
    addressed = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!tran_srams()[m]) continue;
      if (mem < 0 || addressed == (seed + mode) % $countones(tran_srams())) mem = m;
      addressed++;
    end
    addr      = int'($urandom(seed * 7 + mode) % MEM_TYPES[type_of(mem)].depth);
    bit_index = int'($urandom(seed * 13 + mode) % MEM_TYPES[type_of(mem)].width);
    void'(cmb_model_add_fault(mem, FAULT_STUCK_AT, addr, bit_index, 0, 0, seed % 2, 0));
    session_fault_kinds[mem][FAULT_STUCK_AT] = 1'b1;
    faulty[mem] = 1'b1;
    tran_run(prog_sel, tran_mems(), diag_mode_e'(mode), faulty,
             $sformatf("select %0d, mem %0d bit %0d stuck at %0d in word %0d, mode %0d", prog_sel,
                       mem, bit_index, seed % 2, addr, mode));

    read_result(mem, result, col_fail);
    if (result[1] !== 1'b1 || col_fail !== DATA_W'(1) << bit_index) begin
      fail($sformatf("stuck bit %0d: mem %0d FAIL %b COLFAIL %h", bit_index, mem, result[1],
                     col_fail));
    end
    addressed = 0;
    for (int r = 0; r < diag_seen[mem].size(); r++) begin
      if (record_is_signature(diag_seen[mem][r])) continue;
      addressed++;
      if (int'(diag_seen[mem][r][30:18]) != addr) begin
        fail($sformatf("mem %0d read record %0d names word %0d, the stuck bit is in word %0d", mem,
                       r, diag_seen[mem][r][30:18], addr));
      end
      if (!tran_verify_record(prog_sel, diag_seen[mem][r])) begin
        fail($sformatf("mem %0d read record %0d is %s, not a verify read", mem, r,
                       record_text(diag_seen[mem][r])));
      end
    end
    if (addressed == 0) fail($sformatf("mem %0d: no read record for the stuck bit", mem));
  end
endtask

`CMB_TEST("tran_cm_clean",       test_tran_clean(int'(PROG_TRANS_CM), test_seed))
`CMB_TEST("tran_lr_clean",       test_tran_clean(int'(PROG_TRANS_LR), test_seed))
`CMB_TEST("tran_cm_faults_gonogo", test_tran_faults(int'(PROG_TRANS_CM), DIAG_GONOGO, test_seed))
`CMB_TEST("tran_cm_faults_first", test_tran_faults(int'(PROG_TRANS_CM), DIAG_FIRST_FAIL, test_seed))
`CMB_TEST("tran_cm_faults_full", test_tran_faults(int'(PROG_TRANS_CM), DIAG_FULL_LOG, test_seed))
`CMB_TEST("tran_lr_faults_gonogo", test_tran_faults(int'(PROG_TRANS_LR), DIAG_GONOGO, test_seed))
`CMB_TEST("tran_lr_faults_first", test_tran_faults(int'(PROG_TRANS_LR), DIAG_FIRST_FAIL, test_seed))
`CMB_TEST("tran_lr_faults_full", test_tran_faults(int'(PROG_TRANS_LR), DIAG_FULL_LOG, test_seed))
`CMB_TEST("tran_cm_log_full",    test_tran_log_full(int'(PROG_TRANS_CM), test_seed))
`CMB_TEST("tran_lr_log_full",    test_tran_log_full(int'(PROG_TRANS_LR), test_seed))
`CMB_TEST("tran_stuck_addresses", test_tran_stuck_addresses(int'(PROG_TRANS_CM), test_seed))
