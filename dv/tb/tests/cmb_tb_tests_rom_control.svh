// ROM collars under mixed, delay-only and refused programs and tight budgets, and the helpers of the ROM event tests

// Signature polynomials of the ROM types, typed from the specification's table
// rather than taken from the package, so that a wrong tap there shows up here
function automatic bit [DATA_W-1:0] spec_sig_poly(input int unsigned type_id);
  bit [DATA_W-1:0] poly;
  poly = DATA_W'(1);
  case (type_id)
    TYPE_BROM: begin
      poly[22] = 1'b1;
      poly[2]  = 1'b1;
      poly[1]  = 1'b1;
    end
    TYPE_LROM: begin
      poly[79] = 1'b1;
      poly[43] = 1'b1;
      poly[42] = 1'b1;
    end
    TYPE_RA: begin
      poly[23] = 1'b1;
      poly[22] = 1'b1;
      poly[17] = 1'b1;
    end
    TYPE_RB: begin
      poly[38] = 1'b1;
      poly[21] = 1'b1;
      poly[19] = 1'b1;
    end
    default: poly = '0;
  endcase
  return poly;
endfunction

function automatic bit [DATA_W-1:0] word_mask(input int unsigned type_id);
  int unsigned width;
  width = MEM_TYPES[type_id].width;
  return (width >= DATA_W) ? '1 : ((DATA_W'(1) << width) - DATA_W'(1));
endfunction

function automatic logic [NUM_MEMS-1:0] rom_set();
  logic [NUM_MEMS-1:0] roms;
  roms = '0;
  for (int m = 0; m < NUM_MEMS; m++) roms[m] = is_rom(type_of(m));
  return roms;
endfunction

function automatic logic [DATA_W-1:0] golden_of(input int mem);
  return rom_golden(mem / NUM_COLLARS, mem % NUM_COLLARS);
endfunction

// Each ROM's reads as the pins see them, compressed by the specification's
// rule. The register starts from the seed when mem_test rises, which is the
// ROM's launch, so after an ABORT it holds exactly the words that were read.
bit     [DATA_W-1:0] pin_signature [NUM_MEMS];
int                  pin_reads     [NUM_MEMS];
int                  pin_issued    [NUM_MEMS];
int                  pin_launches  [NUM_MEMS];
longint              pin_last_cycle [NUM_MEMS];
bit                  pin_held_read = 1'b0;
bit                  pin_quiet     = 1'b0;
longint              pin_due       [NUM_MEMS][$];
logic                pin_test_last [NUM_MEMS];

function automatic void pin_clear();
  for (int m = 0; m < NUM_MEMS; m++) begin
    pin_signature[m] = '0;
    pin_reads[m]     = 0;
    pin_issued[m]    = 0;
    pin_launches[m]  = 0;
    pin_last_cycle[m] = -1;
    pin_due[m].delete();
  end
  pin_held_read = 1'b0;
endfunction

initial pin_clear();

always @(posedge clk) begin
  for (int m = 0; m < NUM_MEMS; m++) begin
    int unsigned type_id;
    type_id = type_of(m);
    if (!rst_n) begin
      pin_due[m].delete();
      pin_test_last[m] = 1'b0;
      continue;
    end
    if (mem_test[m] === 1'b1 && pin_test_last[m] !== 1'b1) begin
      pin_launches[m]++;
      if (is_rom(type_id)) pin_signature[m] = sig_seed(type_id);
    end
    pin_test_last[m] = mem_test[m];
    if (mem_test[m] === 1'b1 && mem_rd_en[m] === 1'b1) begin
      pin_issued[m]++;
      if (pin_quiet) pin_held_read = 1'b1;
      if (is_rom(type_id)) pin_due[m].push_back(cycle + MEM_TYPES[type_id].latency);
    end
    while (pin_due[m].size() > 0 && pin_due[m][0] <= cycle) begin
      if (pin_due[m][0] == cycle) begin
        pin_signature[m] = cmb_dv_pkg::sig_step(MEM_TYPES[type_id].width, spec_sig_poly(type_id),
                                                pin_signature[m], mem_rd_data[m]);
        pin_reads[m]++;
        pin_last_cycle[m] = cycle;
      end
      void'(pin_due[m].pop_front());
    end
  end
end

// Signature that the model predicts for a ROM under the program set up last
function automatic bit [DATA_W-1:0] model_signature(input int mem);
  bit [DATA_W-1:0] signature;
  if (cmb_model_signature(mem, signature) < 0) fail($sformatf("model: mem %0d is not a ROM", mem));
  return signature;
endfunction

// Cycle by which an ABORT had taken effect, -1 for a run that was not aborted
longint abort_landed = -1;

// An ABORT within this many cycles of a ROM's last read may or may not drop its verdict
localparam int AbortWindow = 30;

// Whether a ROM's verdict is due: 0 no, 1 yes, 2 either outcome may be seen
function automatic int verdict_due(input int mem, input bit verdict);
  if (!verdict) return 0;
  if (abort_landed < 0) return 1;
  if (pin_reads[mem] < 2 * int'(MEM_TYPES[type_of(mem)].depth)) return 0;
  if (pin_last_cycle[mem] + AbortWindow < abort_landed) return 1;
  return 2;
endfunction

// ROM results after a run: TESTED as launched, FAIL only by the verdict of the
// ROM program, and the signature register in RESULT_COLFAIL. After an ABORT
// the register must hold the words read at the pins up to the stop.
task automatic rom_results(input logic [NUM_MEMS-1:0] launched, input bit verdict,
                           input string what);
  logic [31:0]       result;
  logic [DATA_W-1:0] signature;
  bit   [DATA_W-1:0] expected;
  bit                fails;
  int                due;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m))) continue;
    read_result(m, result, signature);
    if (launched[m] && pin_launches[m] != 1) begin
      fail($sformatf("%s: ROM %0d launched %0d times", what, m, pin_launches[m]));
    end
    if (!launched[m] && pin_launches[m] != 0) begin
      fail($sformatf("%s: ROM %0d entered test mode %0d times, expected never", what, m,
                     pin_launches[m]));
    end
    if (!launched[m]) begin
      if (result !== '0 || signature !== '0) begin
        fail($sformatf("%s: ROM %0d not launched, RESULT_STATUS %h signature %h", what, m, result,
                       signature));
      end
      continue;
    end
    if (abort_landed >= 0 && pin_reads[m] < 2 * int'(MEM_TYPES[type_of(m)].depth)) begin
      expected = pin_signature[m];
    end else begin
      expected = model_signature(m);
      if (pin_signature[m] != expected) begin
        fail($sformatf("%s: ROM %0d pins give signature %h after %0d reads, model %h", what, m,
                       pin_signature[m], pin_reads[m], expected));
      end
    end
    if (signature !== DATA_W'(expected)) begin
      fail($sformatf("%s: ROM %0d RESULT_COLFAIL %h, expected %h", what, m, signature, expected));
    end
    if ((signature & ~word_mask(type_of(m))) !== '0) begin
      fail($sformatf("%s: ROM %0d signature bits above its width: %h", what, m, signature));
    end
    if (result[0] !== 1'b1 || result[7:4] !== 4'd1) begin
      fail($sformatf("%s: ROM %0d RESULT_STATUS %h, expected TESTED and one pass", what, m, result));
    end
    fails = expected != golden_of(m);
    due   = verdict_due(m, verdict);
    if (due == 2) begin
      $display("%s: ROM %0d ended %0d cycles before the ABORT took effect, FAIL %b", what, m,
               abort_landed - pin_last_cycle[m], result[1]);
    end
    if ((due == 0 && result[1] !== 1'b0) || (due == 1 && result[1] !== fails) ||
        (due == 2 && result[1] === 1'b1 && !fails)) begin
      fail($sformatf("%s: ROM %0d FAIL %b, signature %h, golden %h, %0d reads, verdict %s", what, m,
                     result[1], signature, golden_of(m), pin_reads[m],
                     due == 0 ? "not due" : due == 1 ? "due" : "either"));
    end
    if (result[3:2] !== 2'b00) begin
      fail($sformatf("%s: ROM %0d REPAIRED or UNREPAIRABLE set: %h", what, m, result));
    end
  end
endtask

// Log emptied into diag_seen, then each ROM's records: one signature record
// exactly when FAIL is set in a logging mode, carrying the session and the
// difference from the golden signature
task automatic rom_records(input diag_mode_e mode, input string what, input bit take = 1'b1);
  logic [31:0]       value;
  logic [31:0]       result;
  logic [DATA_W-1:0] signature;
  bit                wanted;
  bit   [95:0]       record;
  bit   [31:0]       difference;
  if (take) begin
    diag_forget();
    diag_status_read(value);
    if (value[5:0] != 0) diag_pop(int'(value[5:0]));
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (!is_rom(type_of(m))) continue;
    read_result(m, result, signature);
    wanted = result[1] === 1'b1 && (mode == DIAG_FIRST_FAIL || mode == DIAG_FULL_LOG);
    if (diag_seen[m].size() != int'(wanted)) begin
      fail($sformatf("%s: ROM %0d FAIL %b in mode %0d logged %0d records", what, m, result[1],
                     mode, diag_seen[m].size()));
      for (int r = 0; r < diag_seen[m].size(); r++) $display("  %s", record_text(diag_seen[m][r]));
      continue;
    end
    if (!wanted) continue;
    record     = diag_seen[m][0];
    difference = 32'(signature ^ golden_of(m));
    if (record[31] !== 1'b1 || record[9:0] !== result[25:16] || record[17:10] !== 8'(m) ||
        record[30:18] !== difference[12:0] || record[37:32] !== 6'h3F || record[50:38] !== '0 ||
        record[83:64] !== {1'b0, difference[31:13]}) begin
      fail($sformatf("%s: ROM %0d record %h, session %0d, difference %h", what, m, record,
                     result[25:16], difference));
    end
  end
endtask

task automatic rom_start(input int prog_sel, input logic [NUM_MEMS-1:0] launched,
                         input logic [NUM_MEMS-1:0] enables, input diag_mode_e mode,
                         input int budget = 16'hFFFF, input logic [NUM_MEMS-1:0] faulty = '0,
                         input int seed = 1);
  model_setup(prog_sel);
  cmb_model_set_collars(NUM_COLLARS);
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_set_enable(m, int'(enables[m]));
  cmb_model_set_budget(budget);
  cmb_model_set_diag_mode(int'(mode));
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (faulty[m]) rom_fault(m, FAULT_ROM_BIT + (seed + m) % 4, seed + m);
  end
  predict_and_arm(launched, faulty != '0);
  host_setup(prog_sel, enables, budget);
  set_diag_mode(mode);
  clear_irq();
  diag_forget();
  pin_clear();
  abort_landed = -1;
  budget_peak  = 0;
  reg_write(REG_CTRL, CMD_START);
endtask

// Waits until memory mem has issued count reads at the pins
task automatic rom_wait_reads(input int mem, input int count, input string what);
  for (int tries = 0; tries < 200000 && pin_issued[mem] < count; tries++) @(posedge clk);
  if (pin_issued[mem] < count) fail($sformatf("%s: mem %0d stopped at read %0d of %0d", what, mem,
                                              pin_issued[mem], count));
endtask

function automatic int first_of_type(input int unsigned type_id);
  for (int m = 0; m < NUM_MEMS; m++) if (type_of(m) == type_id) return m;
  return -1;
endfunction

// Cycles from the call of a CTRL write to its effect, measured once
int control_lead = -1;

task automatic control_calibrate();
  longint called;
  called = cycle;
  reg_write(REG_IRQ_EN, 32'h7);
  control_lead = int'(cycle - called);
endtask

// A user program of March C- with signature elements between its elements
function automatic void build_mixed_program(input int seed);
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));

  // An ascending read before any SRAM read
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
  elem.signature = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));

  // Two reads per address, fast row with complement, data source ignored
  elem = march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_CHECKER, 1, 2, op_r(SRC_ND),
                    op_r(SRC_P));
  elem.signature = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND),
                         op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));

  // A signature element in a fixed loop of its own
  elem = march_elem(seed % 2 ? ORDER_DOWN : ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1,
                    op_r(SRC_NP));
  elem.signature  = 1'b1;
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_count = 8'd2;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_r(SRC_ND),
                         op_w(SRC_D)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
endfunction

// March C- and signature elements in one user program: each memory takes
// part in its own elements only, and a ROM gives no verdict and no record
// although its signature is not the golden one
task automatic test_rom_mixed(input int seed);
  logic [31:0] status;
  power_up();
  func_random = 1'b1;
  build_mixed_program(seed);
  rom_start(0, ALL_MEMS, ALL_MEMS, DIAG_FULL_LOG);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "mixed program");
  rom_results(ALL_MEMS, 1'b0, "mixed program");
  rom_records(DIAG_FULL_LOG, "mixed program");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "mixed program");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (is_rom(type_of(m)) && model_signature(m) == golden_of(m)) begin
      fail($sformatf("mixed program: ROM %0d signature equals the golden one, the test shows nothing",
                     m));
    end
  end
  if (status[ST_PASS] !== 1'b1 || status[ST_FAIL] !== 1'b0) begin
    fail($sformatf("mixed program: STATUS %h, expected PASS", status));
  end

  // Faulty ROMs under the same program: still no verdict and no record
  rom_start(0, ALL_MEMS, ALL_MEMS, DIAG_FULL_LOG, 16'hFFFF, rom_set(), seed);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "mixed program on faulty ROMs");
  rom_results(ALL_MEMS, 1'b0, "mixed program on faulty ROMs");
  rom_records(DIAG_FULL_LOG, "mixed program on faulty ROMs");
  diag_compare(ALL_MEMS, DIAG_FULL_LOG, "mixed program on faulty ROMs");
  if (status[ST_PASS] !== 1'b1 || status[ST_FAIL] !== 1'b0) begin
    fail($sformatf("mixed program on faulty ROMs: STATUS %h, expected PASS", status));
  end
  clear_irq();

  // In first-fail mode too, with the ROM program's own two elements in RAM
  program_clear();
  begin
    elem_t elem;
    program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
    elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D));
    elem.signature = 1'b1;
    program_add(elem);
    program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
    elem.order = ORDER_DOWN;
    program_add(elem);
    program_add(end_elem());
  end
  rom_start(0, ALL_MEMS, ALL_MEMS, DIAG_FIRST_FAIL);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "ROM program from program RAM");
  rom_results(ALL_MEMS, 1'b0, "ROM program from program RAM");
  rom_records(DIAG_FIRST_FAIL, "ROM program from program RAM");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (is_rom(type_of(m)) && model_signature(m) != golden_of(m)) begin
      fail($sformatf("ROM program from program RAM: ROM %0d model signature %h, golden %h", m,
                     model_signature(m), golden_of(m)));
    end
  end
  clear_irq();
endtask

// Under March C- the ROMs are never launched and their weight does not count;
// under the ROM program the same budget is refused
task automatic test_rom_budget(input int seed);
  logic [31:0]         status;
  logic [NUM_MEMS-1:0] roms;
  logic [NUM_MEMS-1:0] srams;
  int                  sram_heaviest;
  int                  rom_lightest;
  int                  budget;
  power_up();
  func_random = 1'b1;
  roms  = rom_set();
  srams = ~roms;
  sram_heaviest = 0;
  rom_lightest  = 1 << 16;
  for (int m = 0; m < NUM_MEMS; m++) begin
    int weight;
    weight = int'(MEM_TYPES[type_of(m)].weight);
    if (roms[m] && weight < rom_lightest) rom_lightest = weight;
    if (!roms[m] && weight > sram_heaviest) sram_heaviest = weight;
  end

  // Heaviest SRAM weight, below the brom and lrom weights
  budget = sram_heaviest;
  $display("budget %0d, brom weight %0d, lrom weight %0d", budget, MEM_TYPES[TYPE_BROM].weight,
           MEM_TYPES[TYPE_LROM].weight);
  if (budget >= int'(MEM_TYPES[TYPE_BROM].weight)) fail("build leaves no budget below a ROM weight");
  rom_start(2, srams, ALL_MEMS, DIAG_GONOGO, budget);
  wait_done(4 * model_total_ops(srams) + 20000, status);
  check_results(srams, 1'b0, "March C- with ROMs enabled");
  rom_results('0, 1'b0, "March C- with ROMs enabled");
  reg_expect(REG_SESSIONS, 32'(cmb_model_sessions()), '1, "March C- with ROMs enabled: SESSIONS");
  reg_expect(REG_ERROR, 32'h0, '1, "March C- with ROMs enabled: ERROR");
  clear_irq();

  // The same budget under the ROM program
  model_setup(PROG_ROM_SIG);
  predict_and_arm('0, 1'b0);
  pin_clear();
  host_setup(PROG_ROM_SIG, ALL_MEMS, budget);
  expect_start_error(ERR_BUDGET, "ROM program at a budget below the brom weight");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (pin_launches[m] != 0) fail($sformatf("refused ROM program: mem %0d entered test mode", m));
  end

  // A budget between the two ROM weights is still refused, the largest passes
  reg_write(REG_BUDGET, 32'(MEM_TYPES[TYPE_LROM].weight - 1));
  budget_shadow = int'(MEM_TYPES[TYPE_LROM].weight) - 1;
  expect_start_error(ERR_BUDGET, "ROM program at a budget below the lrom weight");
  rom_start(PROG_ROM_SIG, roms, ALL_MEMS, DIAG_FIRST_FAIL, int'(MEM_TYPES[TYPE_LROM].weight));
  wait_done(4 * model_total_ops(roms) + 20000, status);
  check_results(roms, 1'b0, "ROM program at the lrom weight");
  rom_results(roms, 1'b1, "ROM program at the lrom weight");
  reg_expect(REG_SESSIONS, 32'(cmb_model_sessions()), '1, "ROM program: SESSIONS");
  clear_irq();

  // ROMs alone under March C-, SRAMs alone under the ROM program: nothing launches
  rom_start(2, '0, roms, DIAG_GONOGO, 1);
  wait_done(2000, status);
  check_results('0, 1'b0, "March C- with only ROMs enabled");
  rom_results('0, 1'b0, "March C- with only ROMs enabled");
  reg_expect(REG_STATUS, 32'h92, 32'h3FF, "March C- with only ROMs enabled: STATUS");
  reg_expect(REG_SESSIONS, 32'h0, '1, "March C- with only ROMs enabled: SESSIONS");
  clear_irq();
  rom_start(PROG_ROM_SIG, '0, srams, DIAG_GONOGO, 1);
  wait_done(2000, status);
  check_results('0, 1'b0, "ROM program with only SRAMs enabled");
  reg_expect(REG_STATUS, 32'h92, 32'h3FF, "ROM program with only SRAMs enabled: STATUS");
  reg_expect(REG_SESSIONS, 32'h0, '1, "ROM program with only SRAMs enabled: SESSIONS");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (pin_launches[m] != 0) fail($sformatf("ROM program on SRAMs: mem %0d entered test mode", m));
  end
  clear_irq();
endtask

// Retention delays alone launch nothing
task automatic test_rom_delays(input int seed);
  logic [31:0] status;
  logic [31:0] result;
  logic [DATA_W-1:0] vector;
  power_up();
  program_clear();
  program_add(delay_elem(200 + seed % 50, 0));
  program_add(delay_elem(30, 3));
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("delays only: model refuses the program");
  rom_start(0, '0, ALL_MEMS, DIAG_FULL_LOG);
  wait_done(2000, status);
  check_results('0, 1'b0, "delays only");
  reg_expect(REG_STATUS, 32'h92, 32'h3FF, "delays only: STATUS");
  reg_expect(REG_SESSIONS, 32'h0, '1, "delays only: SESSIONS");
  reg_expect(REG_ERROR, 32'h0, '1, "delays only: ERROR");
  reg_expect(REG_LOG_STATUS, 32'h100, 32'h33F, "delays only: LOG_STATUS");
  for (int m = 0; m < NUM_MEMS; m++) begin
    read_result(m, result, vector);
    if (result !== '0 || vector !== '0) begin
      fail($sformatf("delays only: mem %0d RESULT_STATUS %h COLFAIL %h", m, result, vector));
    end
    if (pin_launches[m] != 0) fail($sformatf("delays only: mem %0d entered test mode", m));
  end
  clear_irq();
endtask

// Signature elements that the program check refuses, and one it accepts
task automatic rom_bad_signature(input int op_count, input int position, input op_t bad,
                                 input string what);
  elem_t elem;
  logic [31:0] result;
  logic [DATA_W-1:0] vector;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, op_count, op_r(SRC_D),
                    op_r(SRC_ND), op_r(SRC_D), op_r(SRC_ND), op_r(SRC_D), op_r(SRC_D),
                    op_r(SRC_D), op_r(SRC_D));
  elem.ops[position] = bad;
  elem.hammer_count  = 8'd3;
  elem.mask_pattern  = 4'h5;
  elem.signature     = 1'b1;
  program_add(elem);
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail($sformatf("%s: model accepts the program", what));
  predict_and_arm('0, 1'b0);
  pin_clear();
  host_program(0);
  reg_write(REG_MEM_EN, 32'(ALL_MEMS));
  reg_write(REG_BUDGET, 32'hFFFF);
  budget_shadow = 16'hFFFF;
  expect_start_error(ERR_PROG, what);
  repeat (50) @(posedge clk);
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (pin_launches[m] != 0) fail($sformatf("%s: mem %0d entered test mode", what, m));
    read_result(m, result, vector);
    if (result !== '0 || vector !== '0) begin
      fail($sformatf("%s: mem %0d RESULT_STATUS %h COLFAIL %h", what, m, result, vector));
    end
  end
  reg_expect(REG_STATUS, 32'h0, 32'h3F, {what, ": STATUS"});
endtask

task automatic test_rom_refused(input int seed);
  logic [31:0] status;
  elem_t       elem;
  int          count;
  power_up();
  count = 2 + seed % 6;
  rom_bad_signature(count, seed % count, op_w(SRC_D), "write op in a signature element");
  rom_bad_signature(count, (seed + 1) % count, op_r(SRC_D, 1'b1),
                    "hammer op in a signature element");
  rom_bad_signature(count, (seed + 2) % count, op_r(SRC_ND, 1'b0, 1'b1),
                    "byte-mask op in a signature element");
  rom_bad_signature(1, 0, op_w(SRC_ND, 1'b1, 1'b1), "write, hammer and mask in a signature element");
  rom_bad_signature(8, 7, op_r(SRC_P, 1'b0, 1'b1), "byte-mask op as the eighth op");

  // The same ops past the op count are not checked, so the program runs
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D), op_w(SRC_D),
                    op_r(SRC_D, 1'b1), op_r(SRC_D, 1'b0, 1'b1));
  elem.signature    = 1'b1;
  elem.hammer_count = 8'd3;
  program_add(elem);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("unused ops of a signature element: model refuses");
  rom_start(0, ALL_MEMS, ALL_MEMS, DIAG_FULL_LOG);
  wait_done(4 * model_total_ops(ALL_MEMS) + 20000, status);
  check_results(ALL_MEMS, 1'b0, "unused ops of a signature element");
  rom_results(ALL_MEMS, 1'b0, "unused ops of a signature element");
  rom_records(DIAG_FULL_LOG, "unused ops of a signature element");
  clear_irq();
endtask

`CMB_TEST("rom_mixed",    test_rom_mixed(test_seed))
`CMB_TEST("rom_budget",   test_rom_budget(test_seed))
`CMB_TEST("rom_delays",   test_rom_delays(test_seed))
`CMB_TEST("rom_refused",  test_rom_refused(test_seed))
