// ROM program, ROM faults and signature records, against the model

function automatic logic [NUM_MEMS-1:0] rom_mems();
  logic [NUM_MEMS-1:0] roms;
  for (int m = 0; m < NUM_MEMS; m++) roms[m] = is_rom(type_of(m));
  return roms;
endfunction

function automatic logic [DATA_W-1:0] cfg_golden(input int mem);
  return rom_golden(mem / NUM_COLLARS, mem % NUM_COLLARS);
endfunction

// Signature difference carried by a signature record
function automatic logic [31:0] record_difference(input bit [95:0] record);
  return {record[82:80], record[79:72], record[71:64], record[30:18]};
endfunction

// The model's golden, from the content file under the ROM program, against the build's
function automatic void rom_golden_agree(input string what);
  bit [DATA_W-1:0] golden;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m))) continue;
    void'(cmb_model_rom_golden(m, golden));
    if (golden != cfg_golden(m)) begin
      fail($sformatf("%s: mem %0d golden of the model %h, of the build %h", what, m, golden,
                     cfg_golden(m)));
    end
  end
endfunction

// A ROM fault of the given kind whose read words differ from the content, so that the
// signature changes. The previous-address fault takes two neighbours of the walk from
// the model's op stream, which the fault does not change.
function automatic void rom_fault(input int mem, input int kind, input int seed);
  int unsigned     type_id;
  int              depth;
  int              width;
  int              addr;
  int              other;
  int              bit_index;
  int              write;
  int              index;
  bit [DATA_W-1:0] word;
  bit [DATA_W-1:0] data;
  bit [31:0]       mask;

  type_id   = type_of(mem);
  depth     = int'(MEM_TYPES[type_id].depth);
  width     = int'(MEM_TYPES[type_id].width);
  addr      = int'($urandom(seed * 7919 + mem) % depth);
  bit_index = int'($urandom(seed * 104729 + mem * 31 + kind) % width);
  other     = (addr + 1 + int'($urandom(seed + mem * 13) % (depth - 1))) % depth;
  cmb_model_get_rom_word(mem, addr, word);

  case (kind)
    FAULT_ROM_BIT: begin
      void'(cmb_model_add_fault(mem, kind, addr, bit_index, 0, 0, !word[bit_index], 0));
    end
    FAULT_ROM_COLUMN: begin
      int row;
      int column;
      cmb_model_coord(int'(type_id), addr, row, column);
      void'(cmb_model_add_fault(mem, kind, column, bit_index, 0, 0, !word[bit_index], 0));
    end
    FAULT_ROM_DECODER: begin
      void'(cmb_model_add_fault(mem, kind, addr, 0, other, 0, (seed + mem) % 3, 0));
    end
    default: begin
      cmb_model_predict();
      index = 1 + int'($urandom(seed * 31 + mem) % (2 * depth - 1));

      // The descending walk starts where the ascending one ended
      if (index == depth) index++;
      cmb_model_get_op(mem, index - 1, write, other, data, mask);
      cmb_model_get_op(mem, index, write, addr, data, mask);
      void'(cmb_model_add_fault(mem, kind, addr, 0, other, 0, 0, 0));
    end
  endcase
  session_fault_kinds[mem][kind] = 1'b1;
endfunction

// Every ROM's records against the model, and each signature record's fields against the
// result window
task automatic rom_compare(input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                           input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] signature;
  bit   [95:0]       expected;
  int                count;
  int                total;
  bit                launched;

  cmb_model_set_diag_mode(int'(mode));
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    launched = enables[m] && mem_takes_part(m);
    read_result(m, result, signature);
    cmb_model_set_session(m, int'(result[25:16]));
    count = launched ? cmb_model_log_count(m) : 0;
    if (diag_seen[m].size() != count) begin
      fail($sformatf("%s: mem %0d exported %0d records, model %0d", what, m, diag_seen[m].size(),
                     count));
    end
    for (int r = 0; r < diag_seen[m].size() && r < count; r++) begin
      void'(cmb_model_get_log(m, r, expected));
      if (diag_seen[m][r] !== expected) begin
        fail($sformatf("%s: mem %0d record %0d is %s, model %s", what, m, r,
                       record_text(diag_seen[m][r]), record_text(expected)));
        break;
      end
      if (!cmb_model_log_well_formed(diag_seen[m][r])) begin
        fail($sformatf("%s: mem %0d record %0d has unused bits set: %h", what, m, r,
                       diag_seen[m][r]));
      end
    end
    if (!is_rom(type_of(m)) && mode == DIAG_FULL_LOG && launched && fail_reads[m] != count) begin
      fail($sformatf("%s: mem %0d saw %0d failing reads at the pins, model %0d", what, m,
                     fail_reads[m], count));
    end

    // A ROM logs one signature record exactly when it fails in a logging mode
    if (is_rom(type_of(m)) && launched) begin
      bit wanted;
      wanted = result[1] === 1'b1 && (mode == DIAG_FIRST_FAIL || mode == DIAG_FULL_LOG);
      if (diag_seen[m].size() != int'(wanted)) begin
        fail($sformatf("%s: ROM mem %0d FAIL %b in mode %0d exported %0d records", what, m,
                       result[1], mode, diag_seen[m].size()));
      end else if (wanted) begin
        bit [95:0] record;
        record = diag_seen[m][0];
        if (record[37:32] !== SIG_RECORD_ELEM || record[50:38] !== '0 ||
            record[17:10] !== 8'(m) || record[9:0] !== result[25:16] ||
            record_difference(record) !== 32'(signature ^ cfg_golden(m))) begin
          fail($sformatf("%s: ROM mem %0d record %s, difference %h, expected session %0d and %h",
                         what, m, record_text(record), record_difference(record), result[25:16],
                         32'(signature ^ cfg_golden(m))));
        end
      end
    end
    total += count;
  end
  $display("%s: %0d records exported, %0d predicted, %0d log fills", what, diag_records, total,
           diag_fills);
endtask

// One run with the log drained as it goes: results and records against the model
task automatic rom_run(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                       input diag_mode_e mode, input string what, input int budget = 16'hFFFF);
  longint limit;
  predict_and_arm(enables, 1'b1);
  host_setup(prog_sel, enables, budget);
  set_diag_mode(mode);
  clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h2);
  diag_forget();
  budget_peak = 0;
  reg_write(REG_CTRL, CMD_START);
  limit = 4 * model_total_ops(enables) + 40000;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] && !is_rom(type_of(m))) limit += 2500 * cmb_model_fail_read_count(m);
  end
  diag_drain(limit, 1'b0, what);
  check_results(enables, 1'b0, what);
  rom_compare(enables, mode, what);
  clear_irq();
endtask

// Verdicts: a good ROM's signature is the build's golden, a faulty one's differs
function automatic void rom_expect_verdicts(input logic [NUM_MEMS-1:0] faulty, input string what);
  bit [DATA_W-1:0] signature;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m))) continue;
    void'(cmb_model_signature(m, signature));
    if (faulty[m] && cmb_model_rom_verdict(m) != ROM_FAIL) begin
      fail($sformatf("%s: faulty ROM mem %0d has model verdict %0d", what, m,
                     cmb_model_rom_verdict(m)));
    end
    if (!faulty[m] && (cmb_model_rom_verdict(m) != ROM_PASS || signature != cfg_golden(m))) begin
      fail($sformatf("%s: good ROM mem %0d has model verdict %0d, signature %h, golden %h", what,
                     m, cmb_model_rom_verdict(m), signature, cfg_golden(m)));
    end
  end
endfunction

// Model set-up that the scheduler's session count needs
function automatic void rom_model_launch(input logic [NUM_MEMS-1:0] enables, input int budget);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(budget);
endfunction

task automatic rom_expect_sessions(input int at_least, input string what);
  logic [31:0] sessions;
  reg_read(REG_SESSIONS, sessions);
  if (int'(sessions) != cmb_model_sessions() || int'(sessions) < at_least) begin
    fail($sformatf("%s: SESSIONS %0d, model %0d, needed at least %0d", what, sessions,
                   cmb_model_sessions(), at_least));
  end
endtask

// ROM program on every memory of the build under a budget that forces several sessions.
// The SRAMs are enabled too and must not be launched.
task automatic test_rom_program(input int seed);
  int budget;
  power_up();
  for (int i = 0; i < 2; i++) begin
    budget = (i == 0) ? 4 : 4 + int'($urandom(seed + i) % 6);
    model_setup(int'(PROG_ROM_SIG));
    rom_golden_agree("ROM program");
    rom_model_launch(ALL_MEMS, budget);
    cmb_model_predict();
    rom_expect_verdicts('0, "ROM program");
    rom_run(int'(PROG_ROM_SIG), ALL_MEMS, DIAG_FIRST_FAIL, $sformatf("ROM program at budget %0d",
                                                                    budget), budget);
    rom_expect_sessions(budget < 5 ? 2 : 1, "ROM program");
    if (budget_peak > budget) fail($sformatf("peak weight %0d over budget %0d", budget_peak, budget));
  end
endtask

// Each ROM fault kind in one diagnosis mode. One ROM in turn stays good.
task automatic test_rom_faults(input diag_mode_e mode, input int seed);
  logic [NUM_MEMS-1:0] faulty;
  int                  good;
  int                  rom_count;
  power_up();
  for (int kind = FAULT_ROM_BIT; kind <= FAULT_ROM_PREVIOUS; kind++) begin
    model_setup(int'(PROG_ROM_SIG));
    rom_model_launch(ALL_MEMS, 16'hFFFF);
    faulty    = '0;
    rom_count = 0;
    good      = (kind + seed) % 5;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!is_rom(type_of(m))) continue;
      if (rom_count != good) begin
        rom_fault(m, kind, seed * 17 + kind);
        faulty[m] = 1'b1;
      end
      rom_count++;
    end
    cmb_model_predict();
    rom_expect_verdicts(faulty, $sformatf("ROM fault kind %0d", kind));
    rom_run(int'(PROG_ROM_SIG), ALL_MEMS, mode, $sformatf("ROM fault kind %0d in mode %0d", kind,
                                                          mode));
  end
endtask

// A user program of SRAM elements that fail nearly every read, between the two signature
// elements of the ROM program: the log fills many times in full-log mode, the ROMs hold at
// their op boundaries and compress the same words. Without the golden-applies bit no ROM
// gives a verdict or a record, so the host compares the signatures.
task automatic test_rom_log_full(input int seed);
  elem_t               elem;
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         result;
  logic [DATA_W-1:0]   signature;
  bit   [DATA_W-1:0]   model_signature;
  int                  kind;

  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.signature = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 8, op_r(SRC_ND),
                         op_r(SRC_D), op_r(SRC_ND), op_r(SRC_ND), op_r(SRC_D), op_r(SRC_ND),
                         op_r(SRC_ND), op_r(SRC_ND)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.signature = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(end_elem());

  model_setup(0);
  faulty = '0;
  kind   = FAULT_ROM_BIT + seed % 4;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (is_rom(type_of(m)) && m % 2 == 0) begin
      rom_fault(m, kind, seed + m);
      faulty[m] = 1'b1;
    end
  end
  rom_run(0, ALL_MEMS, DIAG_FULL_LOG, "SRAM fails around signature elements");
  if (diag_fills < 2) fail($sformatf("the log filled %0d times, the test needs 2 or more", diag_fills));

  // The elements read as the ROM program's, so a good ROM reaches the golden value
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m))) continue;
    read_result(m, result, signature);
    void'(cmb_model_signature(m, model_signature));
    if (cmb_model_rom_verdict(m) != ROM_NO_VERDICT || result[1] !== 1'b0) begin
      fail($sformatf("ROM mem %0d under a user program: FAIL %b, model verdict %0d", m, result[1],
                     cmb_model_rom_verdict(m)));
    end
    if ((signature == cfg_golden(m)) == faulty[m]) begin
      fail($sformatf("ROM mem %0d (faulty %b) signature %h, golden %h", m, faulty[m], signature,
                     cfg_golden(m)));
    end
  end
endtask

// Latency-1 and latency-3 ROMs (ra and rb) failing in one session, then the same with
// both types of group 0 at once next to the lrom's ra
task automatic test_rom_latency(input int seed);
  logic [NUM_MEMS-1:0] enables;
  logic [NUM_MEMS-1:0] faulty;
  int                  fast;
  int                  slow;
  power_up();
  fast    = -1;
  slow    = -1;
  enables = '0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m)) || MEM_TYPES[type_of(m)].depth > 64) continue;
    enables[m] = 1'b1;
    if (MEM_TYPES[type_of(m)].latency == 1 && fast < 0) fast = m;
    if (MEM_TYPES[type_of(m)].latency == 3 && slow < 0) slow = m;
  end
  if (fast < 0 || slow < 0 || fast / NUM_COLLARS != slow / NUM_COLLARS) begin
    fail("the build has no latency-1 and latency-3 ROMs in one group");
    return;
  end

  for (int round = 0; round < 4; round++) begin
    model_setup(int'(PROG_ROM_SIG));
    rom_model_launch(enables, 16'hFFFF);
    faulty = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (enables[m] && (round < 3 || m != fast)) begin
        rom_fault(m, FAULT_ROM_BIT + (round + m) % 4, seed * 5 + round);
        faulty[m] = 1'b1;
      end
    end
    cmb_model_predict();
    rom_expect_verdicts(faulty, "latency ROMs");
    rom_run(int'(PROG_ROM_SIG), enables, round % 2 ? DIAG_FULL_LOG : DIAG_FIRST_FAIL,
            $sformatf("latency-1 and latency-3 ROMs, round %0d", round));
    if (first_op_cycle[fast] > last_op_cycle[slow] || first_op_cycle[slow] > last_op_cycle[fast]) begin
      fail($sformatf("mem %0d ran in cycles %0d to %0d and mem %0d in %0d to %0d, not together",
                     fast, first_op_cycle[fast], last_op_cycle[fast], slow,
                     first_op_cycle[slow], last_op_cycle[slow]));
    end
    $display("latency ROMs round %0d: mem %0d ops %0d..%0d, mem %0d ops %0d..%0d", round, fast,
             first_op_cycle[fast], last_op_cycle[fast], slow, first_op_cycle[slow],
             last_op_cycle[slow]);
  end
endtask

// The ROM program's descending element on the 1,536-word lrom, op by op, fault-free and
// with decoder and previous-address faults
task automatic test_rom_descending(input int seed);
  logic [NUM_MEMS-1:0] enables;
  int                  mem;
  int                  depth;
  power_up();
  mem = -1;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (type_of(m) == TYPE_LROM && mem < 0) mem = m;
  end
  if (mem < 0) begin
    fail("the build has no lrom");
    return;
  end
  enables      = '0;
  enables[mem] = 1'b1;
  depth        = int'(MEM_TYPES[TYPE_LROM].depth);

  for (int round = 0; round < 4; round++) begin
    logic [NUM_MEMS-1:0] faulty;
    model_setup(int'(PROG_ROM_SIG));
    rom_model_launch(enables, 16'hFFFF);
    faulty = '0;
    if (round > 0) begin
      rom_fault(mem, round == 1 ? FAULT_ROM_DECODER : FAULT_ROM_PREVIOUS, seed + round);
      if (round == 3) rom_fault(mem, FAULT_ROM_DECODER, seed + 11);
      faulty[mem] = 1'b1;
    end
    cmb_model_predict();
    rom_expect_verdicts(faulty, "lrom");

    // The descending element visits the ascending one's addresses in reverse
    if (cmb_model_op_count(mem) != 2 * depth) begin
      fail($sformatf("model predicts %0d ops on the lrom, spec %0d", cmb_model_op_count(mem),
                     2 * depth));
    end else begin
      for (int i = 0; i < depth; i++) begin
        int              write_up;
        int              write_down;
        int              addr_up;
        int              addr_down;
        bit [DATA_W-1:0] data;
        bit [31:0]       mask;
        cmb_model_get_op(mem, i, write_up, addr_up, data, mask);
        cmb_model_get_op(mem, 2 * depth - 1 - i, write_down, addr_down, data, mask);
        if (write_up != 0 || write_down != 0 || addr_up != addr_down) begin
          fail($sformatf("model op %0d at %0h and op %0d at %0h are not one address", i, addr_up,
                         2 * depth - 1 - i, addr_down));
          break;
        end
      end
    end
    rom_run(int'(PROG_ROM_SIG), enables, DIAG_FULL_LOG, $sformatf("lrom descending, round %0d",
                                                                  round));
  end
endtask

// Issue efficiency of the ROM program on each ROM of 1,024 words and more, alone
task automatic test_rom_efficiency(input int seed);
  logic [31:0] word;
  longint      cycles;
  longint      ops;
  longint      allowed;
  power_up();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int unsigned         type_id;
    logic [NUM_MEMS-1:0] enables;
    type_id = type_of(m);
    if (!is_rom(type_id) || MEM_TYPES[type_id].depth < 1024) continue;
    enables    = '0;
    enables[m] = 1'b1;
    model_setup(int'(PROG_ROM_SIG));
    run_full(int'(PROG_ROM_SIG), enables, 1'b0, $sformatf("ROM program on mem %0d alone", m));
    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    ops = 2 * longint'(MEM_TYPES[type_id].depth);
    if (cmb_model_ops_per_memory(int'(type_id)) != ops) begin
      fail($sformatf("model counts %0d ops on mem %0d, spec %0d", cmb_model_ops_per_memory(int'(type_id)),
                     m, ops));
    end
    if (op_seen[m] != ops) fail($sformatf("mem %0d issued %0d ops, spec %0d", m, op_seen[m], ops));
    allowed = ops + ops / 200 + 63;
    $display("FIGURE rom-efficiency mem %0d (%0d x %0d): %0d cycles for %0d ops, fill %0d (%0.3f%% over ops), limit %0d: %s",
             m, MEM_TYPES[type_id].depth, MEM_TYPES[type_id].width, cycles, ops, cycles - ops,
             100.0 * real'(cycles - ops) / real'(ops), allowed, cycles <= allowed ? "met" : "MISSED");
    if (cycles > allowed) fail($sformatf("ROM program issue efficiency missed on mem %0d", m));
  end
endtask

// Repair mode: a failing ROM is UNREPAIRABLE after its one pass, a good one passes, and the
// SRAMs are not launched
task automatic test_rom_repair(input int seed);
  logic [NUM_MEMS-1:0] faulty;
  logic [31:0]         status;
  logic [31:0]         result;
  logic [DATA_W-1:0]   signature;
  bit   [67:0]         repair;
  int                  rom_count;
  power_up();
  for (int round = 0; round < 2; round++) begin
    model_setup(int'(PROG_ROM_SIG));
    rom_model_launch(ALL_MEMS, 16'hFFFF);
    cmb_model_set_repair_mode(1, 3);
    faulty    = '0;
    rom_count = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (!is_rom(type_of(m))) continue;
      if ((rom_count + round) % 2 == 0) begin
        rom_fault(m, FAULT_ROM_BIT + (m + seed) % 4, seed * 3 + round);
        faulty[m] = 1'b1;
      end
      rom_count++;
    end
    cmb_model_predict();
    rom_expect_verdicts(faulty, "ROM repair");
    predict_and_arm(ALL_MEMS, 1'b1);
    monitor_repeats = 1'b1;
    tb_repair_mode  = 1'b1;
    tb_max_passes   = 3;
    host_setup(int'(PROG_ROM_SIG), ALL_MEMS);
    reg_write(REG_MODE, 32'h0000_0310 | 32'(DIAG_FIRST_FAIL));
    clear_irq();
    diag_forget();
    reg_write(REG_CTRL, CMD_START);
    diag_drain(4 * model_total_ops(ALL_MEMS) + 40000, 1'b0, "ROM repair");
    check_results(ALL_MEMS, 1'b0, $sformatf("ROM repair, round %0d", round));
    rom_compare(ALL_MEMS, DIAG_FIRST_FAIL, $sformatf("ROM repair, round %0d", round));

    for (int m = 0; m < NUM_MEMS; m++) begin
      int outcome;
      if (!is_rom(type_of(m))) continue;
      read_result(m, result, signature);
      outcome = cmb_model_repair_result(m, repair);
      if (outcome != (faulty[m] ? 2 : 0)) begin
        fail($sformatf("ROM repair: mem %0d (faulty %b) model outcome %0d", m, faulty[m], outcome));
      end
      if (result[3:0] !== {faulty[m], 1'b0, faulty[m], 1'b1} || result[7:4] !== 4'd1 ||
          ra_passes[m] != 1 || cmb_model_passes(m) != 1) begin
        fail($sformatf("ROM repair: mem %0d (faulty %b) RESULT_STATUS %h, %0d passes at the pins, model %0d",
                       m, faulty[m], result, ra_passes[m], cmb_model_passes(m)));
      end
    end
    monitor_repeats = 1'b0;
    tb_repair_mode  = 1'b0;
    clear_irq();
  end
endtask

`CMB_TEST("rom_program",         test_rom_program(test_seed))
`CMB_TEST("rom_faults_gonogo",   test_rom_faults(DIAG_GONOGO, test_seed))
`CMB_TEST("rom_faults_first",    test_rom_faults(DIAG_FIRST_FAIL, test_seed))
`CMB_TEST("rom_faults_full",     test_rom_faults(DIAG_FULL_LOG, test_seed))
`CMB_TEST("rom_log_full",        test_rom_log_full(test_seed))
`CMB_TEST("rom_latency",         test_rom_latency(test_seed))
`CMB_TEST("rom_descending",      test_rom_descending(test_seed))
`CMB_TEST("rom_efficiency",      test_rom_efficiency(test_seed))
`CMB_TEST("rom_repair",          test_rom_repair(test_seed))
