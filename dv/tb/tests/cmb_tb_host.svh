// Host access, program builders and result checks shared by the tests

// Host access through APB or JTAG. One process makes every access, so the
// bus drivers are expanded once rather than at each call site.
bit                    use_jtag = 1'b0;
bit                    host_pending = 1'b0;
bit                    host_write;
logic [REG_ADDR_W-1:0] host_addr;
logic [31:0]           host_data;
logic [31:0]           host_rdata;
logic                  host_error;
jtag_status_e          host_status;

initial begin
  forever begin
    wait (host_pending);
    host_status = JST_OK;
    if (use_jtag) begin
      if (host_write) jtag.write(host_addr, host_data, host_status);
      else jtag.read(host_addr, host_rdata, host_status);
      host_error = (host_status == JST_ERR);
    end else if (host_write) begin
      apb.write(host_addr, host_data, host_error);
    end else begin
      apb.read(host_addr, host_rdata, host_error);
    end
    host_pending = 1'b0;
  end
end

// Forked host processes take tickets and are served in their order, so two
// callers never mix their fields and a busy loop cannot starve the other.
int host_ticket_next = 0;
int host_ticket_served = 0;

// Program image
elem_t program_elems [PROG_RAM_ELEMS];
int    program_length = 0;

function automatic op_t op_w(input src_e src, input bit hammer = 1'b0, input bit masked = 1'b0);
  op_t op;
  op.write  = 1'b1;
  op.src    = src;
  op.hammer = hammer;
  op.mask   = masked;
  return op;
endfunction

function automatic op_t op_r(input src_e src, input bit hammer = 1'b0, input bit masked = 1'b0);
  op_t op;
  op.write  = 1'b0;
  op.src    = src;
  op.hammer = hammer;
  op.mask   = masked;
  return op;
endfunction

function automatic elem_t march_elem(input order_e order, input walk_e walk, input bit complement,
                                     input bg_set_e set, input int index, input int count,
                                     input op_t op0, input op_t op1 = '0, input op_t op2 = '0,
                                     input op_t op3 = '0, input op_t op4 = '0,
                                     input op_t op5 = '0, input op_t op6 = '0,
                                     input op_t op7 = '0);
  elem_t elem;
  elem            = '0;
  elem.kind       = KIND_MARCH;
  elem.order      = order;
  elem.walk       = walk;
  elem.complement = complement;
  elem.op_count   = 4'(count);
  elem.bg_set     = set;
  elem.bg_mode    = BGM_FIXED;
  elem.bg_index   = BG_INDEX_W'(index);
  elem.intra      = INTRA_ALL;
  elem.loop_mode  = LOOP_FIXED;
  elem.ops[0]     = op0;
  elem.ops[1]     = op1;
  elem.ops[2]     = op2;
  elem.ops[3]     = op3;
  elem.ops[4]     = op4;
  elem.ops[5]     = op5;
  elem.ops[6]     = op6;
  elem.ops[7]     = op7;
  return elem;
endfunction

function automatic elem_t delay_elem(input int count, input int shift);
  elem_t elem;
  elem             = '0;
  elem.kind        = KIND_DELAY;
  elem.delay_count = 24'(count);
  elem.delay_shift = 4'(shift);
  return elem;
endfunction

function automatic elem_t end_elem();
  elem_t elem;
  elem      = '0;
  elem.kind = KIND_END;
  return elem;
endfunction

function automatic void program_clear();
  for (int e = 0; e < PROG_RAM_ELEMS; e++) program_elems[e] = '0;
  program_length = 0;
endfunction

function automatic void program_add(input elem_t elem);
  program_elems[program_length] = elem;
  program_length++;
endfunction

function automatic logic [31:0] program_word(input int elem, input int word);
  logic [ELEM_W-1:0] bits;
  bits = program_elems[elem];
  return bits[word*32 +: 32];
endfunction

// Reference model set-up
// Fault kinds, and intra-word classes that the program targets, placed in each memory
// since the last model set-up (cover points in dv/checkers/cmb_cover.sv)
logic [NUM_MEMS-1:0][15:0] session_fault_kinds = '0;
logic [NUM_MEMS-1:0][15:0] session_word_classes = '0;

// Program of the last host set-up, for the launch rule
int launch_prog_sel = 2;

// Whether a memory is launched under that program: its type takes part in at
// least one march element, leaving out the loop iteration limit
function automatic bit mem_takes_part(input int mem);
  int unsigned type_id;
  type_id = type_of(mem);
  if (launch_prog_sel == int'(PROG_ROM_SIG)) return is_rom(type_id);
  if (launch_prog_sel > 0 && launch_prog_sel < int'(PROG_ROM_SIG)) return !is_rom(type_id);
  if (launch_prog_sel == int'(PROG_TWO_PORT)) return !is_rom(type_id);
  if (launch_prog_sel >= int'(PROG_TRANS_CM) && launch_prog_sel <= int'(PROG_TRANS_UCF)) return 1'b1;
  if (launch_prog_sel != 0) return 1'b0;
  for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
    elem_t elem;
    logic  has_mask;
    elem = program_elems[e];
    if (elem.kind == KIND_END) break;
    if (elem.kind != KIND_MARCH) continue;
    has_mask = 1'b0;
    for (int k = 0; k < int'(elem.op_count) && k < MAX_OPS; k++) has_mask |= elem.ops[k].mask;
    if (elem_takes_part(type_id, elem.intra, elem.intra_invert, has_mask, elem.signature,
                        tb_mode[MODE_TRANSPARENT])) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic logic [NUM_MEMS-1:0] launched_mems(input logic [NUM_MEMS-1:0] enables);
  logic [NUM_MEMS-1:0] launched;
  for (int m = 0; m < NUM_MEMS; m++) launched[m] = enables[m] && mem_takes_part(m);
  return launched;
endfunction

// ROM content and golden signatures of the build, the content from +ROM_DIR
// (dv/bin/run_tests gives it)
string rom_dir = "";
initial void'($value$plusargs("ROM_DIR=%s", rom_dir));

function automatic void rom_content_load();
  for (int m = 0; m < NUM_MEMS; m++) begin
    string path;
    int    words;
    if (!is_rom(type_of(m))) continue;
    if (rom_dir == "") begin
      fail($sformatf("mem %0d is a ROM and no +ROM_DIR names its content", m));
      continue;
    end
    path  = $sformatf("%s/mem%0d.hex", rom_dir, m);
    words = cmb_model_load_rom(m, path);
    if (words != int'(MEM_TYPES[type_of(m)].depth)) begin
      fail($sformatf("mem %0d: %0d words loaded from %s, depth %0d", m, words, path,
                     MEM_TYPES[type_of(m)].depth));
    end
    cmb_model_set_rom_golden(m, rom_golden(m / NUM_COLLARS, m % NUM_COLLARS));
  end
endfunction

// Expected number of ops from the model, for sizing waits
function automatic longint model_total_ops(input logic [NUM_MEMS-1:0] enables);
  longint total;
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) total += cmb_model_op_count(m);
  return total;
endfunction

// A module task is inlined by Verilator at every call site and a class task is
// built once, so the bodies sit in this class and the module tasks only call them.
class host_tasks;

  static task host_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                          input logic [31:0] data, output logic [31:0] rdata,
                          output logic error);
    int ticket;
    ticket = host_ticket_next;
    host_ticket_next++;
    wait (host_ticket_served == ticket);
    wait (!host_pending);
    host_write   = write;
    host_addr    = addr;
    host_data    = data;
    host_pending = 1'b1;
    wait (!host_pending);
    rdata = host_rdata;
    error = host_error;
    host_ticket_served++;
    if (host_status != JST_OK && host_status != JST_ERR) begin
      fail($sformatf("jtag %s %03h: status %s", write ? "write" : "read", addr,
                     host_status.name()));
    end
  endtask

  static task reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                        input bit expect_error = 1'b0);
    logic [31:0] unused;
    logic        error;
    host_access(1'b1, addr, data, unused, error);
    if (addr == REG_MODE && error === 1'b0) tb_mode = data;
    if (error !== expect_error) begin
      fail($sformatf("write %03h = %h: error %b, expected %b", addr, data, error, expect_error));
    end
  endtask

  static task reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                       input bit expect_error = 1'b0);
    logic error;
    host_access(1'b0, addr, '0, data, error);
    if (error !== expect_error) begin
      fail($sformatf("read %03h: error %b, expected %b", addr, error, expect_error));
    end
    if (error === 1'b1 && data !== '0) fail($sformatf("refused read %03h returned %h", addr, data));
  endtask

  static task reg_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value,
                         input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s register %03h = %h, expected %h (mask %h)", what, addr, data, value,
                     mask));
    end
  endtask

  static task model_setup(input int prog_sel);
    cmb_model_reset();
    session_fault_kinds  = '0;
    session_word_classes = '0;
    for (int m = 0; m < NUM_MEMS; m++) cmb_model_add_memory(m, int'(type_of(m)));
    rom_content_load();
    if (prog_sel == 0) begin
      for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
        for (int w = 0; w < ELEM_WORDS; w++) cmb_model_set_program_word(e, w, program_word(e, w));
      end
    end
    cmb_model_select_program(prog_sel);
  endtask

  // Predicts, clears the macro storage and arms the op-stream monitors
  static task predict_and_arm(input logic [NUM_MEMS-1:0] enables, input bit faulty);
    cmb_model_predict();
    for (int m = 0; m < NUM_MEMS; m++) cmb_mem_clear(m);
    storage_epoch++;
    monitor_enabled = enables;
    monitor_faulty  = faulty;
    @(posedge clk);
    monitor_arm <= 1'b1;
    @(posedge clk);
    monitor_arm <= 1'b0;
    @(posedge clk);
  endtask

  // Random faults of the given kinds, spread over the memories
  static task inject_faults(input int round, input int seed, input int per_memory);
    for (int m = 0; m < NUM_MEMS; m++) begin
      for (int k = 0; k < per_memory; k++) begin
        int kind;
        kind = (round + m + k) % FAULT_KINDS;
        cmb_model_random_faults(m, kind, 1 + (seed + m + k) % 2,
                                seed * 131 + round * 17 + m * 7 + k);
        session_fault_kinds[m][kind] = 1'b1;
      end
    end
  endtask

  // Host set-up of one test
  static task host_program(input int prog_sel);
    if (prog_sel == 0) begin
      for (int e = 0; e < program_length; e++) begin
        for (int w = 0; w < ELEM_WORDS; w++) begin
          reg_write(REG_PROG_RAM + 12'(16 * e + 4 * w), program_word(e, w));
        end
      end
    end
    reg_write(REG_PROG_SEL, 32'(prog_sel));
    launch_prog_sel = prog_sel;
  endtask

  static task host_setup(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                         input int budget = 16'hFFFF);
    host_program(prog_sel);
    for (int w = 0; w < (NUM_MEMS + 31) / 32; w++) begin
      reg_write(REG_MEM_EN + 12'(4 * w), 32'(enables >> (32 * w)));
    end
    reg_write(REG_BUDGET, 32'(budget));
    budget_shadow = budget;
    reg_write(REG_IRQ_EN, 32'h7);
  endtask

  static task wait_status(input int bit_index, input bit value, input longint limit,
                          output logic [31:0] status, input int interval = 20);
    longint start;
    start = cycle;
    do begin
      repeat (interval) @(posedge clk);
      reg_read(REG_STATUS, status);
    end while (status[bit_index] !== value && cycle - start < limit);
    if (status[bit_index] !== value) begin
      fail($sformatf("STATUS bit %0d not %0d after %0d cycles (STATUS %h)", bit_index, value, limit,
                     status));
    end
  endtask

  static task wait_done(input longint limit, output logic [31:0] status);
    wait_status(ST_DONE, 1'b1, limit, status, use_jtag ? 1 : 40);
  endtask

  // Results of one memory through the result window
  static task read_result(input int mem, output logic [31:0] status,
                          output logic [DATA_W-1:0] col_fail);
    logic [31:0] word;
    reg_write(REG_RESULT_SEL, 32'(mem));
    reg_read(REG_RESULT_STATUS, status);
    for (int w = 0; w < DATA_W / 32; w++) begin
      reg_read(REG_RESULT_COLFAIL + 12'(4 * w), word);
      col_fail[w*32 +: 32] = word;
    end
  endtask

  // End-of-test checks against the model. With aborted set, each op stream
  // must be a prefix of the model's and results are checked against the
  // monitors' own view of the reads.
  static task check_results(input logic [NUM_MEMS-1:0] enables, input bit aborted,
                            input string what);
    logic [31:0]       status;
    logic [31:0]       result;
    logic [31:0]       word;
    logic [DATA_W-1:0] col_fail;
    bit   [DATA_W-1:0] model_col_fail;
    bit                model_fail;
    bit                launched;
    bit                rom;
    bit                any_fail;
    bit                any_grant_error;
    bit                transparent;
    logic [31:0]       group_fail;
    logic [31:0]       sessions;
    longint            span;
    longint            cycles;

    any_fail        = 1'b0;
    any_grant_error = 1'b0;
    group_fail      = '0;
    span            = 0;
    transparent     = tb_mode[MODE_TRANSPARENT];

    reg_read(REG_STATUS, status);
    if (status[ST_BUSY] !== 1'b0 || status[ST_DONE] !== 1'b1 || status[ST_PAUSED] !== 1'b0) begin
      fail($sformatf("%s: STATUS %h after the test, expected DONE without BUSY or PAUSED", what,
                     status));
    end
    if (status[ST_ABORTED] !== aborted) begin
      fail($sformatf("%s: STATUS.ABORTED %b, expected %b", what, status[ST_ABORTED], aborted));
    end
    if (mem_test !== '0) fail($sformatf("%s: mem_test %b after DONE", what, mem_test));

    reg_read(REG_SESSIONS, sessions);

    for (int m = 0; m < NUM_MEMS; m++) begin
      launched   = enables[m] && mem_takes_part(m);
      rom        = is_rom(type_of(m));
      model_fail = cmb_model_fail(m) != 0 && launched;

      // A ROM shows its signature in place of the column-fail vector
      if (rom) void'(cmb_model_signature(m, model_col_fail));
      else cmb_model_col_fail(m, model_col_fail);
      if (!launched) model_col_fail = '0;
      // A ROM that timed out waiting for its grant holds the seed it took at the launch
      if (rom && grant_result_expected[m][0]) model_col_fail = sig_seed(type_of(m));
      if (!aborted && launched != (op_expected[m] > 0)) begin
        fail($sformatf("%s: mem %0d launched %b, model predicts %0d ops", what, m, launched,
                       op_expected[m]));
      end

      // Op stream
      if (!aborted && op_seen[m] != op_expected[m]) begin
        fail($sformatf("%s: mem %0d issued %0d of %0d predicted ops", what, m, op_seen[m],
                       op_expected[m]));
      end
      if (aborted && op_seen[m] > op_expected[m]) begin
        fail($sformatf("%s: mem %0d issued %0d ops, beyond the %0d predicted", what, m, op_seen[m],
                       op_expected[m]));
      end
      if (op_seen[m] > 0 && last_op_cycle[m] - first_op_cycle[m] + 1 > span) begin
        span = last_op_cycle[m] - first_op_cycle[m] + 1;
      end

      // Testbench view of the reads against the model
      if (rom && !aborted && !grant_result_expected[m][0] && seen_signature[m] != model_col_fail) begin
        fail($sformatf("%s: ROM mem %0d signature of the reads at the pins %h, model %h", what, m,
                       seen_signature[m], model_col_fail));
      end
      // In a transparent run a signature compare can fail a memory whose compared reads all pass
      if (!rom && !aborted && ((transparent ? seen_fail[m] && !model_fail : seen_fail[m] != model_fail) ||
                               seen_col_fail[m] != model_col_fail)) begin
        fail($sformatf("%s: mem %0d reads seen at the pins fail %b col %h, model fail %b col %h",
                       what, m, seen_fail[m], seen_col_fail[m], model_fail, model_col_fail));
      end
      if (aborted && rom) begin
        model_fail     = 1'b0;
        model_col_fail = seen_signature[m];
      end else if (aborted) begin
        model_fail     = seen_fail[m];
        model_col_fail = seen_col_fail[m];
      end

      // Result window
      read_result(m, result, col_fail);
      // A ROM launched but stopped before its first read holds the seed it took at the launch
      if (aborted && rom && op_seen[m] == 0 && result[7:4] == 4'd1) begin
        model_col_fail = sig_seed(type_of(m));
      end
      // After ABORT a ROM whose last read had issued may or may not give its verdict
      if (aborted && rom && op_seen[m] == op_expected[m] && result[1] === 1'b1) begin
        model_fail = cmb_model_fail(m) != 0;
      end
      if (result[0] !== (aborted ? (op_seen[m] > 0 || result[0]) : launched)) begin
        fail($sformatf("%s: mem %0d TESTED %b, enabled %b, launched %b, %0d ops", what, m, result[0],
                       enables[m], launched, op_seen[m]));
      end
      if (result[1] !== model_fail || col_fail !== DATA_W'(model_col_fail)) begin
        fail($sformatf("%s: mem %0d result FAIL %b COLFAIL %h, expected %b %h", what, m, result[1],
                       col_fail, model_fail, model_col_fail));
      end
      if (result[0] === 1'b1 && result[25:16] >= sessions[9:0]) begin
        fail($sformatf("%s: mem %0d SESSION %0d, SESSIONS %0d", what, m, result[25:16], sessions));
      end
      // REPAIRED and UNREPAIRABLE stay clear outside repair mode
      if (result !== (result & (tb_repair_mode ? 32'h03FF_03FF : 32'h03FF_03F3))) begin
        fail($sformatf("%s: mem %0d RESULT_STATUS reserved bits set: %h", what, m, result));
      end
      if (result[RS_GRANT_LOST:RS_GRANT_TIMEOUT] !== grant_result_expected[m]) begin
        fail($sformatf("%s: mem %0d GRANT_LOST, GRANT_TIMEOUT %b, expected %b", what, m,
                       result[RS_GRANT_LOST:RS_GRANT_TIMEOUT], grant_result_expected[m]));
      end
      if (grant_result_expected[m] != 2'b00) any_grant_error = 1'b1;
      // Outside repair mode a tested memory has run exactly one pass. PASSES counts launches,
      // so a memory that timed out waiting for its grant shows 1 with TESTED clear.
      // After an ABORT a launched memory that never took its macro also shows 1 with TESTED
      // clear, and one the ABORT kept from its launch shows 0.
      if (aborted ? (result[7:4] > 4'd1 || result[7:4] < {3'b000, result[0]})
                  : (result[7:4] !== {3'b000, result[0] | grant_result_expected[m][0]})) begin
        fail($sformatf("%s: mem %0d PASSES %0d, TESTED %b", what, m, result[7:4], result[0]));
      end
      if (model_fail) begin
        any_fail = 1'b1;
        group_fail[m / NUM_COLLARS] = 1'b1;
      end
    end

    if (status[ST_FAIL] !== any_fail) begin
      fail($sformatf("%s: STATUS.FAIL %b, expected %b", what, status[ST_FAIL], any_fail));
    end
    if (status[ST_PASS] !== (!any_fail && !aborted && !any_grant_error)) begin
      fail($sformatf("%s: STATUS.PASS %b, expected %b", what, status[ST_PASS],
                     !any_fail && !aborted && !any_grant_error));
    end
    reg_expect(REG_GROUP_FAIL, group_fail, '1, {what, ": GROUP_FAIL"});
    if (launched_mems(enables) != '0 && !aborted && sessions == 0) begin
      fail($sformatf("%s: SESSIONS is 0", what));
    end

    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    if (word[31:8] !== '0) fail($sformatf("%s: CYCLES_HI reserved bits %h", what, word));
    if (cycles < span) fail($sformatf("%s: CYCLES %0d below the op span %0d", what, cycles, span));

    reg_read(REG_IRQ_STATUS, word);
    if (word[0] !== 1'b1) fail($sformatf("%s: IRQ_STATUS.DONE not set (%h)", what, word));
    $display("%s: done, %0d cycles, %0d sessions, STATUS %h, fail %b, peak weight %0d", what,
             cycles, sessions, status, any_fail, budget_peak);
  endtask

  // Clears DONE and ERROR causes
  static task clear_irq();
    reg_write(REG_IRQ_STATUS, 32'h7);
    reg_write(REG_ERROR, 32'hF);
  endtask

  // One complete test: model, host set-up, START, DONE, results
  static task run_full(input int prog_sel, input logic [NUM_MEMS-1:0] enables, input bit faulty,
                       input string what, input int budget = 16'hFFFF);
    logic [31:0] status;
    longint      limit;
    predict_and_arm(enables, faulty);
    host_setup(prog_sel, enables, budget);
    clear_irq();
    budget_peak = 0;
    reg_write(REG_CTRL, CMD_START);
    limit = 4 * model_total_ops(enables) + 20000;
    wait_done(limit, status);
    check_results(enables, 1'b0, what);
    if (irq !== 1'b1) fail($sformatf("%s: irq low with IRQ_STATUS.DONE and IRQ_EN.DONE set", what));
    clear_irq();
  endtask

  static task wait_repair_ready();
    int count;
    count = 0;
    while (repair_ready !== 1'b1 && count < 200000) begin
      @(posedge clk);
      count++;
    end
    if (repair_ready !== 1'b1) fail("repair_ready did not rise");
  endtask

  // Power-up: both resets, TAP in Run-Test/Idle with REGACC selected
  static task power_up();
    logic [63:0] out;
    rst_n = 1'b0;
    jtag.pulse_trst(40.0);
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_en = 1'b1;
    wait_repair_ready();
    jtag.reset_tap();
    jtag.select_regacc();
  endtask

endclass

task automatic host_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                           input logic [31:0] data, output logic [31:0] rdata,
                           output logic error);
  host_tasks::host_access(write, addr, data, rdata, error);
endtask

task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                         input bit expect_error = 1'b0);
  host_tasks::reg_write(addr, data, expect_error);
endtask

task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                        input bit expect_error = 1'b0);
  host_tasks::reg_read(addr, data, expect_error);
endtask

task automatic reg_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value,
                          input logic [31:0] mask = '1, input string what = "");
  host_tasks::reg_expect(addr, value, mask, what);
endtask

task automatic model_setup(input int prog_sel);
  host_tasks::model_setup(prog_sel);
endtask

task automatic predict_and_arm(input logic [NUM_MEMS-1:0] enables, input bit faulty);
  host_tasks::predict_and_arm(enables, faulty);
endtask

task automatic inject_faults(input int round, input int seed, input int per_memory);
  host_tasks::inject_faults(round, seed, per_memory);
endtask

task automatic host_program(input int prog_sel);
  host_tasks::host_program(prog_sel);
endtask

task automatic host_setup(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                          input int budget = 16'hFFFF);
  host_tasks::host_setup(prog_sel, enables, budget);
endtask

task automatic wait_status(input int bit_index, input bit value, input longint limit,
                           output logic [31:0] status, input int interval = 20);
  host_tasks::wait_status(bit_index, value, limit, status, interval);
endtask

task automatic wait_done(input longint limit, output logic [31:0] status);
  host_tasks::wait_done(limit, status);
endtask

task automatic read_result(input int mem, output logic [31:0] status,
                           output logic [DATA_W-1:0] col_fail);
  host_tasks::read_result(mem, status, col_fail);
endtask

task automatic check_results(input logic [NUM_MEMS-1:0] enables, input bit aborted,
                             input string what);
  host_tasks::check_results(enables, aborted, what);
endtask

task automatic clear_irq();
  host_tasks::clear_irq();
endtask

task automatic run_full(input int prog_sel, input logic [NUM_MEMS-1:0] enables, input bit faulty,
                        input string what, input int budget = 16'hFFFF);
  host_tasks::run_full(prog_sel, enables, faulty, what, budget);
endtask

task automatic wait_repair_ready();
  host_tasks::wait_repair_ready();
endtask

task automatic power_up();
  host_tasks::power_up();
endtask

// Grant model control. grant_set gives one memory a behaviour (cmb_tb_grant_pkg) with its
// delay and parameter, and turns the checker's functional-side rules off for the two
// behaviours that break them; grant_arm restarts every model, which a stale grant needs.
function automatic void grant_set(input int mem, input grant_behaviour_e behaviour,
                                  input int delay = 2, input int param = 4);
  grant_behaviour[mem]        = behaviour;
  grant_delay[mem]            = delay;
  grant_param[mem]            = param;
  grant_functional_check[mem] = !grant_violates(behaviour);
endfunction

function automatic void grant_set_all(input grant_behaviour_e behaviour, input int delay = 2,
                                      input int param = 4);
  for (int m = 0; m < NUM_MEMS; m++) grant_set(m, behaviour, delay, param);
endfunction

function automatic void grant_arm();
  grant_epoch++;
endfunction

// Macro content. content_seed gives every SRAM random start content from seed and takes it
// as the snapshot (after model_setup, before predict_and_arm); content_snapshot takes what
// the memories hold now; content_check compares every word of the enabled SRAMs with the
// snapshot, or with the model's final content for the memories in against_model.
task automatic content_request_all(input content_action_e action, input int seed,
                                   input logic [NUM_MEMS-1:0] against_model, input string what);
  int answers;
  answers = content_answers;
  content_request = '{mem: -1, action: action, seed: seed, against_model: against_model};
  content_what    = what;
  ->content_event;
  wait (content_answers == answers + int'(NUM_MEMS));
endtask

task automatic content_seed(input int seed);
  int plusarg_seed;
  if ($value$plusargs("CONTENT_SEED=%d", plusarg_seed)) seed = plusarg_seed;
  content_request_all(CONTENT_SEED, seed, '0, "seed");
endtask

task automatic content_snapshot();
  content_request_all(CONTENT_SNAPSHOT, 0, '0, "snapshot");
endtask

task automatic content_check(input logic [NUM_MEMS-1:0] enables,
                             input logic [NUM_MEMS-1:0] against_model, input string what);
  int differ;
  content_request_all(CONTENT_CHECK, 0, against_model, what);
  differ = 0;
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] || against_model[m]) differ += content_differ[m];
  end
  if (differ != 0) fail($sformatf("%s: %0d words differ from the content expected", what, differ));
endtask
