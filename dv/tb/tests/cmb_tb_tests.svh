// Test bodies and helpers, included in tb_top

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

task automatic host_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                           input logic [31:0] data, output logic [31:0] rdata,
                           output logic error);
  wait (!host_pending);
  host_write   = write;
  host_addr    = addr;
  host_data    = data;
  host_pending = 1'b1;
  wait (!host_pending);
  rdata = host_rdata;
  error = host_error;
  if (host_status != JST_OK && host_status != JST_ERR) begin
    fail($sformatf("jtag %s %03h: status %s", write ? "write" : "read", addr, host_status.name()));
  end
endtask

task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] data,
                         input bit expect_error = 1'b0);
  logic [31:0] unused;
  logic        error;
  host_access(1'b1, addr, data, unused, error);
  if (error !== expect_error) begin
    fail($sformatf("write %03h = %h: error %b, expected %b", addr, data, error, expect_error));
  end
endtask

task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [31:0] data,
                        input bit expect_error = 1'b0);
  logic error;
  host_access(1'b0, addr, '0, data, error);
  if (error !== expect_error) begin
    fail($sformatf("read %03h: error %b, expected %b", addr, error, expect_error));
  end
  if (error === 1'b1 && data !== '0) fail($sformatf("refused read %03h returned %h", addr, data));
endtask

task automatic reg_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value,
                          input logic [31:0] mask = '1, input string what = "");
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (value & mask)) begin
    fail($sformatf("%s register %03h = %h, expected %h (mask %h)", what, addr, data, value, mask));
  end
endtask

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
task automatic model_setup(input int prog_sel);
  cmb_model_reset();
  for (int m = 0; m < NUM_MEMS; m++) cmb_model_add_memory(m, int'(type_of(m)));
  if (prog_sel == 0) begin
    for (int e = 0; e < PROG_RAM_ELEMS; e++) begin
      for (int w = 0; w < ELEM_WORDS; w++) cmb_model_set_program_word(e, w, program_word(e, w));
    end
  end
  cmb_model_select_program(prog_sel);
endtask

// Predicts, clears the macro storage and arms the op-stream monitors
task automatic predict_and_arm(input logic [NUM_MEMS-1:0] enables, input bit faulty);
  cmb_model_predict();
  for (int m = 0; m < NUM_MEMS; m++) cmb_mem_clear(m);
  monitor_enabled = enables;
  monitor_faulty  = faulty;
  @(posedge clk);
  monitor_arm <= 1'b1;
  @(posedge clk);
  monitor_arm <= 1'b0;
  @(posedge clk);
endtask

// Random faults of the given kinds, spread over the memories
task automatic inject_faults(input int round, input int seed, input int per_memory);
  for (int m = 0; m < NUM_MEMS; m++) begin
    for (int k = 0; k < per_memory; k++) begin
      int kind;
      kind = (round + m + k * 3) % FAULT_KINDS;
      cmb_model_random_faults(m, kind, 1 + (seed + m + k) % 2, seed * 131 + round * 17 + m * 7 + k);
    end
  end
endtask

// Host set-up of one test
task automatic host_program(input int prog_sel);
  if (prog_sel == 0) begin
    for (int e = 0; e < program_length; e++) begin
      for (int w = 0; w < ELEM_WORDS; w++) reg_write(REG_PROG_RAM + 12'(16 * e + 4 * w), program_word(e, w));
    end
  end
  reg_write(REG_PROG_SEL, 32'(prog_sel));
endtask

task automatic host_setup(input int prog_sel, input logic [NUM_MEMS-1:0] enables,
                          input int budget = 16'hFFFF);
  host_program(prog_sel);
  reg_write(REG_MEM_EN, 32'(enables));
  reg_write(REG_BUDGET, 32'(budget));
  budget_shadow = budget;
  reg_write(REG_IRQ_EN, 32'h7);
endtask

task automatic wait_status(input int bit_index, input bit value, input longint limit,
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

task automatic wait_done(input longint limit, output logic [31:0] status);
  wait_status(ST_DONE, 1'b1, limit, status, use_jtag ? 1 : 40);
endtask

// Expected number of ops from the model, for sizing waits
function automatic longint model_total_ops(input logic [NUM_MEMS-1:0] enables);
  longint total;
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) if (enables[m]) total += cmb_model_op_count(m);
  return total;
endfunction

// Results of one memory through the result window
task automatic read_result(input int mem, output logic [31:0] status,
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
task automatic check_results(input logic [NUM_MEMS-1:0] enables, input bit aborted,
                             input string what);
  logic [31:0]       status;
  logic [31:0]       result;
  logic [31:0]       word;
  logic [DATA_W-1:0] col_fail;
  bit   [DATA_W-1:0] model_col_fail;
  bit                model_fail;
  bit                any_fail;
  logic [31:0]       group_fail;
  logic [31:0]       sessions;
  longint            span;
  longint            cycles;

  any_fail   = 1'b0;
  group_fail = '0;
  span       = 0;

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
    model_fail = cmb_model_fail(m) != 0 && enables[m];
    cmb_model_col_fail(m, model_col_fail);
    if (!enables[m]) model_col_fail = '0;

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
    if (!aborted && (seen_fail[m] != model_fail || seen_col_fail[m] != model_col_fail)) begin
      fail($sformatf("%s: mem %0d reads seen at the pins fail %b col %h, model fail %b col %h",
                     what, m, seen_fail[m], seen_col_fail[m], model_fail, model_col_fail));
    end
    if (aborted) begin
      model_fail     = seen_fail[m];
      model_col_fail = seen_col_fail[m];
    end

    // Result window
    read_result(m, result, col_fail);
    if (result[0] !== (aborted ? (op_seen[m] > 0 || result[0]) : enables[m])) begin
      fail($sformatf("%s: mem %0d TESTED %b, enabled %b, %0d ops", what, m, result[0], enables[m],
                     op_seen[m]));
    end
    if (result[1] !== model_fail || col_fail !== DATA_W'(model_col_fail)) begin
      fail($sformatf("%s: mem %0d result FAIL %b COLFAIL %h, expected %b %h", what, m, result[1],
                     col_fail, model_fail, model_col_fail));
    end
    if (result[0] === 1'b1 && result[25:16] >= sessions[9:0]) begin
      fail($sformatf("%s: mem %0d SESSION %0d, SESSIONS %0d", what, m, result[25:16], sessions));
    end
    if (result !== (result & 32'h03FF_0003)) begin
      fail($sformatf("%s: mem %0d RESULT_STATUS reserved bits set: %h", what, m, result));
    end
    if (model_fail) begin
      any_fail = 1'b1;
      group_fail[m / NUM_COLLARS] = 1'b1;
    end
  end

  if (status[ST_FAIL] !== any_fail) begin
    fail($sformatf("%s: STATUS.FAIL %b, expected %b", what, status[ST_FAIL], any_fail));
  end
  if (status[ST_PASS] !== (!any_fail && !aborted)) begin
    fail($sformatf("%s: STATUS.PASS %b, expected %b", what, status[ST_PASS], !any_fail && !aborted));
  end
  reg_expect(REG_GROUP_FAIL, group_fail, '1, {what, ": GROUP_FAIL"});
  if (enables != '0 && !aborted && sessions == 0) fail($sformatf("%s: SESSIONS is 0", what));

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
task automatic clear_irq();
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_write(REG_ERROR, 32'hF);
endtask

// One complete test: model, host set-up, START, DONE, results
task automatic run_full(input int prog_sel, input logic [NUM_MEMS-1:0] enables, input bit faulty,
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

task automatic wait_repair_ready();
  int count;
  count = 0;
  while (repair_ready !== 1'b1 && count < 1000) begin
    @(posedge clk);
    count++;
  end
  if (repair_ready !== 1'b1) fail("repair_ready did not rise");
endtask

// Power-up: both resets, TAP in Run-Test/Idle with REGACC selected
task automatic power_up();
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

// Tests -------------------------------------------------------------------

// Reset values, identification and refused accesses
task automatic test_registers();
  logic [31:0] data;
  logic [63:0] out;
  logic [3:0]  captured;
  jtag_status_e status;
  logic error;
  int ready_delay;

  rst_n = 1'b0;
  jtag.pulse_trst(40.0);
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check_en = 1'b1;
  wait_repair_ready();
  repeat (2) @(posedge clk);
  ready_delay = int'(repair_ready_cycle - reset_release_cycle);
  $display("repair_ready rose %0d cycles after rst_n (cycles %0d and %0d)", ready_delay, repair_ready_cycle, reset_release_cycle);
  if (ready_delay > 8) fail($sformatf("repair_ready rose %0d cycles after reset", ready_delay));

  // IDCODE after TAP reset, then BYPASS
  jtag.reset_tap();
  jtag.scan_dr('0, 32, out);
  if (out[31:0] !== IDCODE) fail($sformatf("IDCODE %h, expected %h", out[31:0], IDCODE));
  jtag.scan_ir(4'hF, captured);
  if (captured !== 4'b0001) fail($sformatf("Capture-IR %b", captured));
  jtag.scan_dr(64'h2, 2, out);
  if (out[0] !== 1'b0) fail($sformatf("BYPASS captured %b", out[0]));
  jtag.scan_ir(4'h3, captured);
  jtag.scan_dr(64'h1, 2, out);
  if (out[1:0] !== 2'b10) fail($sformatf("unused instruction 3 is not one-bit bypass (%b)", out[1:0]));
  jtag.select_regacc();

  // First REGACC capture after TAP reset reports no access
  jtag.regacc_scan(JCMD_NOP, '0, '0, status, out[11:0], data);
  if (status != JST_NONE) fail($sformatf("first capture after TAP reset: %s", status.name()));

  // Reset values through APB
  reg_expect(REG_ID, ID_VALUE, '1, "ID");
  reg_expect(REG_CTRL, 32'h0, '1, "CTRL");
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR");
  reg_expect(REG_MODE, 32'h300, '1, "MODE");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET");
  reg_expect(REG_PROG_SEL, 32'h2, '1, "PROG_SEL");
  reg_expect(REG_IRQ_EN, 32'h0, '1, "IRQ_EN");
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS");
  reg_expect(REG_CYCLES_LO, 32'h0, '1, "CYCLES_LO");
  reg_expect(REG_CYCLES_HI, 32'h0, '1, "CYCLES_HI");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS");
  reg_expect(REG_GROUP_FAIL, 32'h0, '1, "GROUP_FAIL");
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN[0]");
  for (int w = 1; w < 8; w++) reg_expect(REG_MEM_EN + 12'(4 * w), 32'h0, '1, "MEM_EN");
  reg_expect(REG_RESULT_SEL, 32'h0, '1, "RESULT_SEL");
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS");
  for (int w = 0; w < 8; w++) reg_expect(REG_RESULT_COLFAIL + 12'(4 * w), 32'h0, '1, "COLFAIL");
  for (int e = 0; e < PROG_RAM_ELEMS; e += 7) begin
    for (int w = 0; w < 4; w++) reg_expect(REG_PROG_RAM + 12'(16 * e + 4 * w), 32'h0, '1, "PROG_RAM");
  end

  // The same through JTAG
  use_jtag = 1'b1;
  reg_expect(REG_ID, ID_VALUE, '1, "ID by JTAG");
  reg_expect(REG_MODE, 32'h300, '1, "MODE by JTAG");
  reg_read(12'h034, data, 1'b1);
  reg_write(REG_ID, 32'h1234_5678, 1'b1);
  reg_write(REG_IRQ_EN, 32'h5);
  reg_expect(REG_IRQ_EN, 32'h5, '1, "IRQ_EN by JTAG");
  use_jtag = 1'b0;
  reg_expect(REG_IRQ_EN, 32'h5, '1, "IRQ_EN written by JTAG");
  reg_write(REG_IRQ_EN, 32'h0);

  // Refused accesses change nothing
  reg_write(REG_ID, 32'hFFFF_FFFF, 1'b1);
  reg_expect(REG_ID, ID_VALUE, '1, "ID after write");
  reg_write(REG_STATUS, 32'hFFFF_FFFF, 1'b1);
  reg_write(REG_CYCLES_LO, 32'h1, 1'b1);
  reg_write(REG_RESULT_STATUS, 32'h1, 1'b1);
  reg_read(12'h034, data, 1'b1);
  reg_read(12'h03C, data, 1'b1);
  reg_read(12'h090, data, 1'b1);
  reg_read(12'h3FC, data, 1'b1);
  reg_read(12'h600, data, 1'b1);
  reg_write(12'h034, 32'h1, 1'b1);
  apb.write_strobe(REG_BUDGET, 32'h0000_1234, 4'b0111, error);
  if (error !== 1'b1) fail("write with a strobe low accepted");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET after a strobe-low write");
  apb.write_strobe(REG_MODE, 32'h0000_0001, 4'b0000, error);
  if (error !== 1'b1) fail("write with no strobe accepted");
  reg_expect(REG_MODE, 32'h300, '1, "MODE after a no-strobe write");

  // Read-write fields
  reg_write(REG_MODE, 32'hFFFF_F0F2);
  reg_expect(REG_MODE, 32'h0000_0012, 32'h0000_0F13, "MODE fields");
  reg_write(REG_MODE, 32'h300);
  reg_write(REG_BUDGET, 32'hFFFF_0007);
  reg_expect(REG_BUDGET, 32'h0000_0007, 32'h0000_FFFF, "BUDGET");
  reg_write(REG_BUDGET, 32'hFFFF);
  reg_write(REG_MEM_EN, 32'hFFFF_FFFF);
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN absent bits");
  reg_write(REG_MEM_EN + 12'h4, 32'hFFFF_FFFF);
  reg_expect(REG_MEM_EN + 12'h4, 32'h0, '1, "MEM_EN[1] absent");
  reg_write(REG_PROG_RAM + 12'h1F4, 32'hA5A5_5A5A);
  reg_expect(REG_PROG_RAM + 12'h1F4, 32'hA5A5_5A5A, '1, "PROG_RAM[31][1]");
  reg_write(REG_PROG_RAM + 12'h1F4, 32'h0);
  reg_write(REG_RESULT_SEL, 32'(NUM_MEMS), 1'b1);
  reg_write(REG_RESULT_SEL, 32'(NUM_MEMS - 1));
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS of an untested memory");

  // Commands while idle
  reg_write(REG_CTRL, 32'h0, 1'b1);
  reg_expect(REG_ERROR, 32'h8, '1, "ERROR.CMD_ERR");
  reg_expect(REG_STATUS, 32'h280, '1, "STATUS with ERROR");
  reg_write(REG_ERROR, 32'h8);
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR cleared");
  reg_write(REG_CTRL, CMD_START | CMD_PAUSE, 1'b1);
  reg_expect(REG_ERROR, 32'h8, '1, "ERROR.CMD_ERR for two bits");
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_CTRL, CMD_ABORT);
  reg_write(REG_CTRL, CMD_PAUSE);
  reg_write(REG_CTRL, CMD_RESUME);
  reg_write(REG_CTRL, CMD_CONTINUE);
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after idle commands");
  reg_write(REG_CTRL, CMD_BURN, 1'b1);
  reg_expect(REG_STATUS, 32'h080, 32'h0000_010F, "STATUS after BURN");
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_IRQ_STATUS, 32'h7);
  reg_expect(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS cleared");
  if (irq !== 1'b0) fail("irq high with IRQ_EN clear");
endtask

// March test on every memory, fault-free, functional traffic running
task automatic test_march(input int prog_sel, input int seed);
  power_up();
  apb.idle_max = 3;
  func_random  = 1'b1;
  model_setup(prog_sel);
  if (cmb_model_check_program() != 0) fail("model refuses a ROM program");
  run_full(prog_sel, ALL_MEMS, 1'b0, prog_sel == 1 ? "MATS+" : "March C-");

  // Once more with a random subset of memories
  model_setup(prog_sel);
  begin
    logic [NUM_MEMS-1:0] enables;
    enables = NUM_MEMS'($urandom) | NUM_MEMS'(1 << (seed % NUM_MEMS));
    run_full(prog_sel, enables, 1'b0, "subset");
  end
endtask

// Sampled faults of every model, several rounds
task automatic test_faults(input int prog_sel, input int seed);
  power_up();
  apb.idle_max = 2;
  for (int round = 0; round < FAULT_KINDS; round += 2) begin
    model_setup(prog_sel);
    inject_faults(round, seed, 2);
    run_full(prog_sel, ALL_MEMS, 1'b1, $sformatf("faults round %0d", round));
  end
endtask

// A user program with every walk and data feature
function automatic void build_user_program(input int delay_count);
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b0, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_ND),
                    op_w(SRC_D, 1'b1));
  elem.hammer_count = 8'd3;
  program_add(elem);
  program_add(delay_elem(delay_count, 1));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 3, op_r(SRC_D),
                         op_r(SRC_D, 1'b1), op_w(SRC_ND)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_ROW_STRIPE, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_ROW_STRIPE, 0, 3, op_r(SRC_D),
                    op_w(SRC_ND, 1'b0, 1'b1), op_r(SRC_ND, 1'b0, 1'b1));
  elem.mask_pattern = 4'b0101;
  program_add(elem);
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b0, BG_COL_STRIPE, 0, 2, op_w(SRC_D),
                         op_r(SRC_D, 1'b1)));
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_COL_STRIPE, 0, 2, op_r(SRC_D),
                    op_w(SRC_ND, 1'b1, 1'b1));
  elem.mask_pattern = 4'b1010;
  elem.hammer_count = 8'd0;
  program_add(elem);
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_SOLID, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
endfunction

task automatic test_user(input bit via_jtag, input int seed);
  power_up();
  use_jtag     = via_jtag;
  apb.idle_max = 4;
  func_random  = !via_jtag;
  build_user_program(150);
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses the user program");
  run_full(0, ALL_MEMS, 1'b0, via_jtag ? "user program by JTAG" : "user program by APB");

  // Again with faults; the program stays in the RAM
  model_setup(0);
  inject_faults(seed, seed, 2);
  func_random = 1'b0;
  run_full(0, ALL_MEMS, 1'b1, "user program with faults");
endtask

// The user program again, with random bits in every field that its elements do
// not use: op slots past the op count, delay fields of march elements, march
// fields of the delay and END elements
task automatic test_unused_fields(input int seed);
  elem_t elem;
  power_up();
  build_user_program(150);
  for (int e = 0; e < program_length; e++) begin
    elem = program_elems[e];
    for (int k = int'(elem.op_count); k < MAX_OPS; k++) begin
      elem.ops[k] = op_t'($urandom);
    end
    if (elem.kind == KIND_MARCH) begin
      elem.delay_count = 24'($urandom);
      elem.delay_shift = 4'($urandom);
    end else begin
      elem.order     = order_e'($urandom_range(0, 2));
      elem.op_count  = 4'($urandom);
      elem.bg_set    = bg_set_e'($urandom_range(0, 9));
      elem.ops       = (MAX_OPS * $bits(op_t))'({$urandom, $urandom});
      elem.loop_mode = loop_mode_e'($urandom_range(0, 2));
    end
    program_elems[e] = elem;
  end
  model_setup(0);
  if (cmb_model_check_program() != 0) fail("model refuses the program with unused fields set");
  run_full(0, ALL_MEMS, 1'b0, "user program with unused fields set");
endtask

// Descending order with complement on the deepest memory, op by op
task automatic test_descending(input int seed);
  elem_t elem;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 2, op_r(SRC_ND),
                         op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  run_full(0, ALL_MEMS, 1'b0, "descending with complement");

  // March C- with complement walks; idempotent coupling between addresses 1 and N-1
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  for (int m = 0; m < NUM_MEMS; m++) begin
    int depth;
    depth = int'(MEM_TYPES[type_of(m)].depth);
    void'(cmb_model_add_fault(m, FAULT_IDEM_CPL, depth - 1, 0, 1, 0, 1, 1));
    void'(cmb_model_add_fault(m, FAULT_IDEM_CPL, 1, 1, depth - 1, 1, 0, 0));
  end
  run_full(0, ALL_MEMS, 1'b1, "complement March C- with CFid");
endtask

// ABORT in mid-test, then a full run
task automatic test_abort(input int seed);
  logic [31:0] status;
  longint      total;
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  total = model_total_ops(ALL_MEMS);
  repeat (50 + $urandom_range(total / NUM_MEMS)) @(posedge clk);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "aborted March C-");
  reg_write(REG_CTRL, CMD_ABORT);
  clear_irq();

  // PAUSE, then ABORT while paused
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  reg_write(REG_CTRL, CMD_START);
  repeat (50 + $urandom_range(total / NUM_MEMS)) @(posedge clk);
  reg_write(REG_CTRL, CMD_PAUSE);
  wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
  reg_write(REG_CTRL, CMD_ABORT);
  wait_done(20000, status);
  check_results(ALL_MEMS, 1'b1, "March C- aborted while paused");
  clear_irq();

  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after ABORT");
endtask

// PAUSE and RESUME several times; nothing moves while paused
task automatic test_pause(input int seed);
  logic [31:0] status;
  longint      total;
  int          held [NUM_MEMS];
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  total = model_total_ops(ALL_MEMS);
  for (int round = 0; round < 3; round++) begin
    repeat (20 + $urandom_range(total / (4 * NUM_MEMS))) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_BUSY] !== 1'b1) break;
    reg_write(REG_CTRL, CMD_PAUSE);
    wait_status(ST_PAUSED, 1'b1, 5000, status, 1);
    monitor_quiet = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) held[m] = op_seen[m];
    reg_write(REG_CTRL, CMD_PAUSE);
    repeat (100 + $urandom_range(300)) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b1 || status[ST_BUSY] !== 1'b1) begin
      fail($sformatf("STATUS %h while paused", status));
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != held[m]) fail($sformatf("mem %0d moved while paused", m));
    end
    $display("paused at ops %p", held);
    monitor_quiet = 1'b0;
    reg_write(REG_CTRL, CMD_RESUME);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0) fail($sformatf("STATUS %h after RESUME", status));

    // RESUME while still pausing
    reg_write(REG_CTRL, CMD_PAUSE);
    reg_write(REG_CTRL, CMD_RESUME);
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[ST_PAUSED] !== 1'b0) fail($sformatf("STATUS %h after PAUSE and RESUME", status));
  end
  wait_done(4 * total + 20000, status);
  check_results(ALL_MEMS, 1'b0, "March C- with pauses");
endtask

// System reset alone in mid-test, with a JTAG access in flight and another
// started during reset, then accesses in the first cycle after reset
task automatic test_system_reset(input int seed);
  logic [31:0]  status;
  logic [31:0]  data;
  logic         error;
  jtag_status_e jstatus;
  power_up();
  func_random = 1'b1;
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  reg_write(REG_IRQ_EN, 32'h0);
  reg_write(REG_CTRL, CMD_START);
  repeat (100 + $urandom_range(200)) @(posedge clk);

  // Reset lands just after Update-DR of a JTAG write
  fork
    jtag.write(REG_IRQ_EN, 32'h7, jstatus);
    begin
      @(jtag.update_dr);
      #(1.0 + $urandom_range(3));
      rst_n = 1'b0;
    end
  join
  if (jstatus != JST_NONE) fail($sformatf("JTAG write cut by system reset: %s", jstatus.name()));
  repeat (2) @(posedge clk);
  if (mem_test !== '0) fail($sformatf("mem_test %b in system reset", mem_test));

  // A JTAG access started during reset is not done either
  jtag.write(REG_IRQ_EN, 32'h6, jstatus);
  if (jstatus != JST_NONE) fail($sformatf("JTAG write during system reset: %s", jstatus.name()));
  repeat (10) @(posedge clk);

  // Release; APB and JTAG accesses start in the first cycle after it
  apb.idle_max = 0;
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.read(REG_ID, data, error);
      if (error !== 1'b0 || data !== ID_VALUE) begin
        fail($sformatf("APB read in the first cycle after reset: %h error %b", data, error));
      end
    end
    begin
      @(posedge clk);
      jtag.read(REG_ID, data, jstatus);
      if (jstatus != JST_OK) fail($sformatf("JTAG read right after system reset: %s", jstatus.name()));
      else if (data !== ID_VALUE) fail($sformatf("JTAG read right after system reset: %h", data));
    end
  join
  wait_repair_ready();

  // Nothing of the old test or of the dropped writes is left
  reg_expect(REG_IRQ_EN, 32'h0, '1, "IRQ_EN after the dropped writes");
  reg_expect(REG_STATUS, 32'h80, '1, "STATUS after reset");
  reg_expect(REG_MODE, 32'h300, '1, "MODE after reset");
  reg_expect(REG_PROG_SEL, 32'h2, '1, "PROG_SEL after reset");
  reg_expect(REG_CYCLES_LO, 32'h0, '1, "CYCLES_LO after reset");
  reg_expect(REG_SESSIONS, 32'h0, '1, "SESSIONS after reset");
  reg_write(REG_RESULT_SEL, 32'h0);
  reg_expect(REG_RESULT_STATUS, 32'h0, '1, "RESULT_STATUS after reset");
  if (mem_test !== '0) fail("mem_test after reset");

  // A full test still runs
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after system reset");
endtask

// START in the first cycle after a system reset: refused with NOT_READY
// while repair_ready is low, and accepted only once it has risen
task automatic test_start_after_reset(input int seed);
  logic [31:0] status;
  logic        error;
  longint      start_cycle;
  power_up();
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  apb.idle_max = 0;
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.write(REG_CTRL, CMD_START, error);
      start_cycle = cycle;
    end
  join
  if (error === 1'b1) begin
    reg_expect(REG_ERROR, 32'h4, 32'h4, "ERROR.NOT_READY after an early START");
    $display("START right after reset refused at cycle %0d, repair_ready at %0d", start_cycle,
             repair_ready_cycle);
  end else begin
    $display("START right after reset accepted at cycle %0d, repair_ready at %0d", start_cycle,
             repair_ready_cycle);
    if (repair_ready_cycle < 0 || repair_ready_cycle > start_cycle) begin
      fail("START accepted before repair_ready");
    end
    reg_write(REG_CTRL, CMD_ABORT);
    wait_done(20000, status);
  end
  wait_repair_ready();
  reg_write(REG_ERROR, 32'hF);

  // BURN in the first cycle: always refused, with NOT_READY while not ready
  rst_n = 1'b0;
  repeat (5) @(posedge clk);
  fork
    begin
      @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      apb.write(REG_CTRL, CMD_BURN, error);
      start_cycle = cycle;
    end
  join
  if (error !== 1'b1) fail("BURN accepted right after reset");
  if (repair_ready_cycle < 0 || repair_ready_cycle > start_cycle) begin
    reg_expect(REG_ERROR, 32'h4, 32'h4, "ERROR.NOT_READY after an early BURN");
  end
  wait_repair_ready();
  reg_write(REG_ERROR, 32'hF);

  // START again once ready runs the whole test
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after an early START");
endtask

// TRST alone during a JTAG access and during a retention delay
task automatic test_trst(input int seed);
  logic [31:0]  status;
  logic [31:0]  data;
  logic [11:0]  captured;
  jtag_status_e jstatus;
  int           depth_max;
  bit           in_delay;
  power_up();
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 1, op_w(SRC_D)));
  program_add(delay_elem(4000, 4));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_CHECKER, 0, 2, op_r(SRC_D),
                         op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_ROW, 1'b1, BG_CHECKER, 0, 1, op_r(SRC_ND)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);

  // Wait until every memory has written its first element and sits in the delay
  in_delay = 1'b0;
  for (int tries = 0; tries < 20000 && !in_delay; tries++) begin
    @(posedge clk);
    in_delay = 1'b1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth)) in_delay = 1'b0;
    end
  end
  if (!in_delay) fail("memories never reached the retention delay");
  repeat (50) @(posedge clk);

  // JTAG write handed over, TCK stopped, then TRST
  jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h1, jstatus, captured, data);
  #(200.0);
  jtag.pulse_trst(30.0);

  // Access in the first TCK cycles after TRST: pending until the
  // acknowledge is seen low, then the answer of the old access is gone
  jtag.select_regacc();
  jtag.regacc_scan(JCMD_NOP, '0, '0, jstatus, captured, data);
  if (jstatus != JST_NONE && jstatus != JST_PENDING) begin
    fail($sformatf("first capture after TRST: %s", jstatus.name()));
  end
  use_jtag = 1'b1;
  reg_expect(REG_ID, ID_VALUE, '1, "ID right after TRST");
  reg_expect(REG_IRQ_EN, 32'h1, '1, "IRQ_EN written once before TRST");

  // TRST right after Update-DR of a write of the same value
  jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h1, jstatus, captured, data);
  jtag.pulse_trst(20.0);
  jtag.select_regacc();
  reg_expect(REG_IRQ_EN, 32'h1, '1, "IRQ_EN after a write cut by TRST");

  // Test-Logic-Reset by TMS alone
  jtag.reset_tap();
  jtag.select_regacc();
  reg_expect(REG_STATUS, 32'h1, 32'h1, "STATUS.BUSY during the delay");
  use_jtag = 1'b0;

  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail("test ended during the TRST sequence, delay too short");
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != int'(MEM_TYPES[type_of(m)].depth)) fail($sformatf("mem %0d left the delay early", m));
  end
  wait_done(200000, status);
  check_results(ALL_MEMS, 1'b0, "retention test across TRST");
endtask

// Each case of the program check, the budget check and busy refusals
task automatic expect_start_error(input int error_bit, input string what);
  logic [31:0] status;
  logic [31:0] data;
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_status(ST_BUSY, 1'b0, 2000, status, 2);
  reg_read(REG_ERROR, data);
  if (data !== 32'(1 << error_bit)) begin
    fail($sformatf("%s: ERROR %h, expected bit %0d", what, data, error_bit));
  end
  if (status[ST_DONE] !== 1'b0 || status[ST_ERROR] !== 1'b1) begin
    fail($sformatf("%s: STATUS %h, expected ERROR without DONE", what, status));
  end
  reg_expect(REG_IRQ_STATUS, 32'h4, 32'h4, {what, ": IRQ_STATUS.ERROR"});
  reg_expect(REG_SESSIONS, 32'h0, '1, {what, ": SESSIONS"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (op_seen[m] != 0) fail($sformatf("%s: mem %0d issued %0d ops", what, m, op_seen[m]));
  end
  reg_write(REG_ERROR, 32'hF);
  reg_write(REG_IRQ_STATUS, 32'h7);
endtask

task automatic try_bad_program(input elem_t bad, input int position, input string what);
  elem_t good;
  good = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D));
  program_clear();
  for (int e = 0; e < position; e++) program_add(good);
  program_add(bad);
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail($sformatf("%s: model accepts the program", what));
  host_program(0);
  expect_start_error(ERR_PROG, what);
endtask

task automatic test_errors(input int seed);
  logic [31:0] last_word;
  elem_t       good;
  elem_t       bad;
  logic [31:0] status;
  logic [31:0] data;
  power_up();
  model_setup(2);
  predict_and_arm('0, 1'b0);
  good = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 2, op_w(SRC_D), op_r(SRC_D));

  // No END within 32 elements
  program_clear();
  for (int e = 0; e < PROG_RAM_ELEMS; e++) program_add(good);
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("no END: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "no END");

  bad = good;
  bad.kind = KIND_RSVD;
  try_bad_program(bad, 1, "reserved kind");
  bad = good;
  bad.order = ORDER_RSVD;
  try_bad_program(bad, 0, "reserved order");
  bad = good;
  bad.bg_mode = BGM_RSVD;
  try_bad_program(bad, 2, "reserved index mode");
  bad = good;
  bad.intra = INTRA_RSVD;
  try_bad_program(bad, 1, "reserved intra-word class");
  bad = good;
  bad.loop_mode = LOOP_RSVD;
  try_bad_program(bad, 1, "reserved loop count mode");
  bad = good;
  bad.bg_set = bg_set_e'(4'd10);
  try_bad_program(bad, 0, "background set 10");
  bad = good;
  bad.bg_set = bg_set_e'(4'd15);
  try_bad_program(bad, 3, "background set 15");
  bad = good;
  bad.op_count = 4'd0;
  try_bad_program(bad, 1, "op count 0");
  bad = good;
  bad.op_count = 4'd9;
  try_bad_program(bad, 1, "op count 9");
  bad = good;
  bad.loop_end = 1'b1;
  try_bad_program(bad, 1, "loop end without begin");
  bad = good;
  bad.loop_begin = 1'b1;
  bad.loop_count = 8'd0;
  bad.loop_end   = 1'b1;
  try_bad_program(bad, 0, "fixed loop count 0");

  program_clear();
  good.loop_begin = 1'b1;
  good.loop_count = 8'd2;
  program_add(good);
  program_add(good);
  good.loop_begin = 1'b0;
  good.loop_end   = 1'b1;
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("loop begin in a loop: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "loop begin inside a loop");

  program_clear();
  good.loop_begin = 1'b1;
  good.loop_end   = 1'b0;
  program_add(good);
  program_add(end_elem());
  model_setup(0);
  if (cmb_model_check_program() == 0) fail("END in a loop: model accepts the program");
  host_program(0);
  expect_start_error(ERR_PROG, "END inside a loop");

  // Budget below the heaviest enabled type, then just enough
  begin
    int heaviest;
    heaviest = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (MEM_TYPES[type_of(m)].weight > heaviest) heaviest = MEM_TYPES[type_of(m)].weight;
    end
    reg_write(REG_PROG_SEL, 32'h2);
    reg_write(REG_BUDGET, 32'(heaviest - 1));
    expect_start_error(ERR_BUDGET, "budget below the heaviest weight");
    reg_write(REG_BUDGET, 32'h0);
    expect_start_error(ERR_BUDGET, "budget 0");
    model_setup(2);
    run_full(2, ALL_MEMS, 1'b0, "budget equal to the heaviest weight", heaviest);
  end

  // A long test to be busy in: START again and configuration writes are refused
  program_clear();
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(delay_elem(4000, 2));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  model_setup(0);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(0, ALL_MEMS);
  reg_read(REG_PROG_RAM + 12'h1F0, last_word);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL, CMD_START, 1'b1);
  reg_write(REG_MODE, 32'h1, 1'b1);
  reg_write(REG_BUDGET, 32'h5, 1'b1);
  reg_write(REG_PROG_SEL, 32'h1, 1'b1);
  reg_write(REG_MEM_EN, 32'h1, 1'b1);
  reg_write(REG_PROG_RAM + 12'h10, 32'h0, 1'b1);
  reg_write(REG_PROG_RAM + 12'h1F0, 32'h1234, 1'b1);
  reg_expect(REG_MODE, 32'h300, '1, "MODE after a busy write");
  reg_expect(REG_BUDGET, 32'hFFFF, '1, "BUDGET after a busy write");
  reg_expect(REG_PROG_SEL, 32'h0, '1, "PROG_SEL after a busy write");
  reg_expect(REG_MEM_EN, 32'(ALL_MEMS), '1, "MEM_EN after a busy write");
  reg_expect(REG_PROG_RAM + 12'h10, program_word(1, 0), '1, "PROG_RAM after a busy write");
  reg_expect(REG_PROG_RAM + 12'h1F0, last_word, '1, "PROG_RAM[31] after a busy write");
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after refused busy writes");
  reg_write(REG_IRQ_EN, 32'h3);
  reg_write(REG_IRQ_EN, 32'h7);
  reg_write(REG_RESULT_SEL, 32'h0);
  reg_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1) fail("test ended before the busy checks, delay too short");
  wait_done(100000, status);
  check_results(ALL_MEMS, 1'b0, "test with refused writes");
endtask

// Slow TCK with gaps, set-up and results by JTAG while APB traffic runs
task automatic test_jtag_slow(input int seed);
  logic [31:0] status;
  bit          stop;
  int          apb_reads;
  power_up();
  jtag.half_period = 100.0;
  jtag.gap_min     = 0.0;
  jtag.gap_max     = 1000.0;
  use_jtag         = 1'b1;
  apb.idle_max     = 2;
  stop             = 1'b0;
  apb_reads        = 0;
  model_setup(1);
  fork
    begin
      run_full(1, ALL_MEMS, 1'b0, "MATS+ by slow JTAG beside APB traffic");
      stop = 1'b1;
    end
    begin
      logic [31:0] data;
      logic        error;
      while (!stop) begin
        apb.read(REG_ID, data, error);
        if (data !== ID_VALUE || error !== 1'b0) fail($sformatf("APB ID read %h", data));
        apb.read(REG_BUDGET, data, error);
        apb_reads += 2;
      end
    end
  join
  $display("%0d APB reads beside %0d JTAG scans", apb_reads, jtag.scans);

  // Fast TCK with random gaps
  jtag.half_period = 10.0;
  jtag.gap_max     = 300.0;
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- by JTAG with gaps");
endtask

// Issue efficiency: March C- on one deep memory alone
task automatic test_issue_efficiency(input int seed);
  logic [31:0] word;
  longint      cycles;
  longint      ops;
  longint      allowed;
  power_up();
  for (int m = 0; m < NUM_MEMS; m++) begin
    int type_id;
    logic [NUM_MEMS-1:0] enables;
    type_id = int'(type_of(m));
    if (MEM_TYPES[type_id].depth < 1024) continue;
    enables = '0;
    enables[m] = 1'b1;
    model_setup(2);
    run_full(2, enables, 1'b0, $sformatf("March C- on mem %0d alone", m));
    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    ops = cmb_model_ops_per_memory(type_id);
    allowed = ops + ops / 200 + 63;
    $display("FIGURE issue-efficiency mem %0d depth %0d: %0d cycles for %0d ops, fill %0d (%0.3f%% over ops), limit %0d: %s",
             m, MEM_TYPES[type_id].depth, cycles, ops, cycles - ops,
             100.0 * real'(cycles - ops) / real'(ops), allowed, cycles <= allowed ? "met" : "MISSED");
    if (cycles > allowed) fail($sformatf("issue efficiency missed on mem %0d", m));
  end
endtask

// Scheduling: measured cycles against the model's bound
task automatic test_scheduling(input int seed, input string budgets);
  int     budget_list [$];
  int     value;
  string  rest;
  longint cycles;
  longint bound;
  logic [31:0] word;
  power_up();
  rest = budgets;
  while (rest.len() > 0) begin
    int comma;
    comma = -1;
    for (int i = 0; i < rest.len(); i++) if (rest[i] == ",") begin comma = i; break; end
    if (comma < 0) begin
      budget_list.push_back(rest.atoi());
      rest = "";
    end else begin
      budget_list.push_back(rest.substr(0, comma - 1).atoi());
      rest = rest.substr(comma + 1, rest.len() - 1);
    end
  end
  foreach (budget_list[i]) begin
    value = budget_list[i];
    model_setup(2);
    run_full(2, ALL_MEMS, 1'b0, $sformatf("March C- at budget %0d", value), value);
    reg_read(REG_CYCLES_LO, word);
    cycles = longint'(word);
    reg_read(REG_CYCLES_HI, word);
    cycles += longint'(word[7:0]) << 32;
    bound = cmb_model_schedule_bound(value);
    $display("FIGURE scheduling budget %0d: %0d cycles, bound %0d, ratio %0.3f, peak weight %0d: %s",
             value, cycles, bound, real'(cycles) / real'(bound), budget_peak,
             real'(cycles) <= 1.15 * real'(bound) ? "met" : "MISSED (requirement is within 15%)");
    if (real'(cycles) > 1.15 * real'(bound)) begin
      fail($sformatf("scheduling at budget %0d is %0.3f of the bound", value,
                     real'(cycles) / real'(bound)));
    end
  end
endtask

// Dispatch
task automatic run_test(input string name, input int seed);
  string budgets;
  case (name)
    "registers":        test_registers();
    "mats":             test_march(1, seed);
    "march":            test_march(2, seed);
    "mats_faults":      test_faults(1, seed);
    "march_faults":     test_faults(2, seed);
    "user_apb":         test_user(1'b0, seed);
    "user_jtag":        test_user(1'b1, seed);
    "unused_fields":    test_unused_fields(seed);
    "descending":       test_descending(seed);
    "abort":            test_abort(seed);
    "pause":            test_pause(seed);
    "system_reset":     test_system_reset(seed);
    "start_after_reset": test_start_after_reset(seed);
    "trst":             test_trst(seed);
    "errors":           test_errors(seed);
    "jtag_slow":        test_jtag_slow(seed);
    "issue_efficiency": test_issue_efficiency(seed);
    "scheduling": begin
      if (!$value$plusargs("BUDGETS=%s", budgets)) budgets = "65535";
      test_scheduling(seed, budgets);
    end
    default: fail($sformatf("unknown test '%s'", name));
  endcase
endtask

task automatic finish_test();
  int total;
  repeat (10) @(posedge clk);
  total = tb_errors + apb.errors + jtag.errors;
  for (int m = 0; m < NUM_MEMS; m++) total += monitor_errors[m] + sram_errors[m];
  $display("errors: testbench %0d, APB %0d, JTAG %0d, total %0d", tb_errors, apb.errors,
           jtag.errors, total);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask
