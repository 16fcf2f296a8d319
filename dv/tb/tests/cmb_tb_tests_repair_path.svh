// Repair path: soft repair and per-memory re-tests, end to end

// The smoke test runs March C- on tb_one in repair mode with one stuck-at cell
// on memory 0 (ta), six stuck-at cells on memory 1 (tb) that its 2 rows and 1
// column cannot cover, one on memory 3 (td, no spares) and none on memory 2.
// Memory 0 either passes its re-test (REPAIRED after 2 passes) or, with a
// macro model that leaves the repair port unused, keeps failing until its
// third pass (UNREPAIRABLE after 3); both follow from the repair rules.
localparam logic [REG_ADDR_W-1:0] REG_RESULT_REPAIR_ROW01 = 12'h088;
localparam logic [REG_ADDR_W-1:0] REG_RESULT_REPAIR_ROW23 = 12'h08C;
localparam logic [REG_ADDR_W-1:0] REG_RESULT_REPAIR_COL = 12'h090;
localparam logic [31:0] MODE_REPAIR_3 = 32'h0000_0310;

task automatic repair_faults();
  void'(cmb_model_add_fault(0, FAULT_STUCK_AT, 5, 3, 0, 0, 1, 0));
  for (int k = 0; k < 6; k++) begin
    void'(cmb_model_add_fault(1, FAULT_STUCK_AT, 6 * k + 1, k, 0, 0, k % 2, 0));
  end
  void'(cmb_model_add_fault(3, FAULT_STUCK_AT, 9, 2, 0, 0, 0, 0));
endtask

task automatic repair_registers(input int mem, output logic [31:0] status,
                                output logic [31:0] rows01, output logic [31:0] rows23,
                                output logic [31:0] cols);
  reg_write(REG_RESULT_SEL, 32'(mem));
  reg_read(REG_RESULT_STATUS, status);
  reg_read(REG_RESULT_REPAIR_ROW01, rows01);
  reg_read(REG_RESULT_REPAIR_ROW23, rows23);
  reg_read(REG_RESULT_REPAIR_COL, cols);
endtask

// One repair run; returns whether memory 0 ended repaired
task automatic repair_run(input logic [NUM_MEMS-1:0] enables, input string what,
                          output bit repaired0);
  logic [31:0] status;
  logic [31:0] result;
  logic [31:0] rows01;
  logic [31:0] rows23;
  logic [31:0] cols;
  logic [31:0] sessions;
  int          passes0;
  bit          any_unrepaired;

  model_setup(2);
  repair_faults();
  predict_and_arm(enables, 1'b1);
  monitor_repeats = 1'b1;
  tb_repair_mode  = 1'b1;
  tb_max_passes   = 3;
  host_setup(2, enables);
  reg_write(REG_MODE, MODE_REPAIR_3);
  clear_irq();
  reg_write(REG_CTRL, CMD_START);
  wait_done(4 * 3 * model_total_ops(enables) + 20000, status);
  reg_read(REG_SESSIONS, sessions);

  // Memory 0: one cell, re-tested
  repair_registers(0, result, rows01, rows23, cols);
  passes0 = int'(result[7:4]);
  repaired0 = result[2];
  if (result[1:0] !== 2'b11) fail($sformatf("%s: mem 0 TESTED, FAIL %b", what, result[1:0]));
  if (!((result[3:2] == 2'b01 && passes0 == 2) || (result[3:2] == 2'b10 && passes0 == 3))) begin
    fail($sformatf("%s: mem 0 REPAIRED %b UNREPAIRABLE %b after %0d passes", what, result[2],
                   result[3], passes0));
  end
  if (rows01[10] !== 1'b1 && rows01[26] !== 1'b1 && cols[8] !== 1'b1) begin
    fail($sformatf("%s: mem 0 no spare enabled (rows %h cols %h)", what, rows01, cols));
  end
  if (rows23 !== '0) fail($sformatf("%s: mem 0 spare rows 2 and 3 %h", what, rows23));
  // Every memory of tb_one has its own type, so each first pass is a batch of its own
  if (sessions !== 32'($countones(enables) + passes0 - 1) || result[25:16] !== 10'(sessions - 1)) begin
    fail($sformatf("%s: SESSIONS %0d, mem 0 SESSION %0d after %0d passes", what, sessions,
                   result[25:16], passes0));
  end
  any_unrepaired = !repaired0;

  // Memories 1 to 3: one pass each
  for (int m = 1; m < NUM_MEMS; m++) begin
    bit faulty;
    bit spares;
    faulty = (m != 2);
    spares = (m != 3);
    repair_registers(m, result, rows01, rows23, cols);
    if (!enables[m]) begin
      if (result !== '0) fail($sformatf("%s: mem %0d not enabled, RESULT_STATUS %h", what, m, result));
      continue;
    end
    if (result[7:0] !== {4'd1, faulty, 1'b0, faulty, 1'b1}) begin
      fail($sformatf("%s: mem %0d RESULT_STATUS %h, expected one pass, FAIL and UNREPAIRABLE %b",
                     what, m, result, faulty));
    end
    if ({rows01, rows23, cols} !== '0) begin
      fail($sformatf("%s: mem %0d repair register %h %h %h", what, m, rows01, rows23, cols));
    end
    if (faulty) any_unrepaired = 1'b1;
    if (!spares && faulty && result[3] !== 1'b1) fail($sformatf("%s: td not unrepairable", what));
  end

  // Status: a repaired memory does not count as failed
  if (status[ST_PASS] !== !any_unrepaired || status[ST_FAIL] !== any_unrepaired) begin
    fail($sformatf("%s: STATUS %h, expected PASS %b", what, status, !any_unrepaired));
  end
  reg_expect(REG_GROUP_FAIL, 32'(any_unrepaired), '1, {what, ": GROUP_FAIL"});
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (enables[m] && op_seen[m] != op_expected[m]) begin
      fail($sformatf("%s: mem %0d stopped at op %0d of %0d", what, m, op_seen[m], op_expected[m]));
    end
  end
  $display("%s: mem 0 %s after %0d passes, %0d sessions, STATUS %h", what,
           repaired0 ? "repaired" : "unrepairable", passes0, sessions, status);
  monitor_repeats = 1'b0;
  tb_repair_mode  = 1'b0;
  clear_irq();
endtask

task automatic test_repair_path(input int seed);
  bit repaired0;
  power_up();
  apb.idle_max = seed % 3;
  repair_run(ALL_MEMS, "repair all", repaired0);

  // After a system reset the soft repairs are gone and memory 0 starts over
  power_up();
  repair_run(4'b0101, "repair mem 0 and 2", repaired0);
endtask
