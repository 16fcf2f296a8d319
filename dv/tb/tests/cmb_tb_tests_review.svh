// Failing cases of the design review, run at the top level against the model

task automatic read_cycle_count(output longint cycles);
  logic [31:0] word;
  reg_read(REG_CYCLES_LO, word);
  cycles = longint'(word);
  reg_read(REG_CYCLES_HI, word);
  cycles += longint'(word[7:0]) << 32;
endtask

function automatic int total_ops_seen();
  int total;
  total = 0;
  for (int m = 0; m < NUM_MEMS; m++) total += op_seen[m];
  return total;
endfunction

// A memory's ops must follow one another with no idle cycle, as no delay or hold occurs
function automatic void expect_no_gap(input int mem, input string what);
  longint gaps;
  gaps = last_op_cycle[mem] - first_op_cycle[mem] + 1 - longint'(op_seen[mem]);
  if (gaps != 0) fail($sformatf("%s: mem %0d has %0d idle cycles between its first and last op", what, mem, gaps));
endfunction

// After a reset that met a START in flight: no replay, so after the load the
// block stays idle with no error, no session and no op
task automatic expect_no_replay(input int ops_before, input string what);
  repeat (3000) @(posedge clk);
  reg_expect(REG_STATUS, 32'h80, '1, {what, ": STATUS"});
  reg_expect(REG_ERROR, 32'h0, '1, {what, ": ERROR"});
  reg_expect(REG_SESSIONS, 32'h0, '1, {what, ": SESSIONS"});
  if (mem_test !== '0) fail($sformatf("%s: mem_test %b", what, mem_test));
  if (total_ops_seen() != ops_before) begin
    fail($sformatf("%s: %0d ops issued after the reset", what, total_ops_seen() - ops_before));
  end
endtask

// Polls REGACC after a reset until the capture is no longer pending, and expects not done
task automatic expect_not_done(input string what);
  jtag_status_e status;
  logic [11:0]  captured;
  logic [31:0]  data;
  int           polls;
  polls = 0;
  do begin
    jtag.regacc_scan(JCMD_NOP, '0, '0, status, captured, data);
    polls++;
  end while (status == JST_PENDING && polls < 200);
  if (status != JST_NONE || captured !== '0 || data !== '0) begin
    fail($sformatf("%s: capture %s %h %h, expected not done", what, status.name(), captured, data));
  end
endtask

// Each reset alone meets a JTAG START or write while its request waits
// for the system side and while its answer is up with TCK stopped
task automatic test_reset_handshake(input int seed);
  logic [31:0]  data;
  logic [11:0]  captured;
  jtag_status_e status;
  int           ops_before;

  power_up();
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();

  // System reset while the START request crosses to the system side. The
  // bridge takes the access on the TCK edge that leaves Update-DR, so the
  // reset follows that edge by 1 ns, inside the request's synchronizer.
  fork
    jtag.regacc_scan(JCMD_WRITE, REG_CTRL, CMD_START, status, captured, data);
    begin
      @(jtag.update_dr);
      @(posedge tck);
      #(1.0);
      rst_n = 1'b0;
    end
  join
  repeat (2) @(posedge clk);
  if (mem_test !== '0) fail($sformatf("START crossing: mem_test %b in reset", mem_test));
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  ops_before = total_ops_seen();
  expect_not_done("START crossing at system reset");
  wait_repair_ready();
  expect_no_replay(ops_before, "START crossing at system reset");

  // System reset in a running test, the START answered and TCK stopped
  model_setup(2);
  predict_and_arm(ALL_MEMS, 1'b0);
  host_setup(2, ALL_MEMS);
  clear_irq();
  jtag.regacc_scan(JCMD_WRITE, REG_CTRL, CMD_START, status, captured, data);
  repeat (400) @(posedge clk);
  reg_expect(REG_STATUS, 32'h1, 32'h1, "START answered: STATUS.BUSY");
  if (total_ops_seen() == 0) fail("START answered: no op issued");
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  if (mem_test !== '0) fail($sformatf("START answered: mem_test %b in reset", mem_test));
  repeat (8) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  ops_before = total_ops_seen();
  expect_not_done("START answered at system reset");
  wait_repair_ready();
  expect_no_replay(ops_before, "START answered at system reset");

  // A written value that a replay would bring back is overwritten by APB
  // before each TAP reset, so any second run of the JTAG write shows
  monitor_enabled = '0;
  for (int kind = 0; kind < 2; kind++) begin
    string what;
    what = kind == 0 ? "TRST" : "Test-Logic-Reset";

    // TAP reset while the request crosses: the write lands once
    fork
      jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h5, status, captured, data);
      begin
        @(jtag.update_dr);
        @(posedge tck);
        #(1.0);
        if (kind == 0) jtag.pulse_trst(30.0);
      end
    join
    if (kind == 1) jtag.reset_tap();
    repeat (100) @(posedge clk);
    reg_expect(REG_IRQ_EN, 32'h5, '1, {what, " while crossing: IRQ_EN written once"});
    reg_write(REG_IRQ_EN, 32'h2);
    jtag.select_regacc();
    use_jtag = 1'b1;
    reg_expect(REG_IRQ_EN, 32'h2, '1, {what, " while crossing: IRQ_EN after the APB write"});
    use_jtag = 1'b0;

    // Answer up with TCK stopped when the TAP resets: no second run
    jtag.regacc_scan(JCMD_WRITE, REG_IRQ_EN, 32'h4, status, captured, data);
    repeat (100) @(posedge clk);
    reg_expect(REG_IRQ_EN, 32'h4, '1, {what, " answered: IRQ_EN written"});
    reg_write(REG_IRQ_EN, 32'h1);
    if (kind == 0) jtag.pulse_trst(30.0);
    else jtag.reset_tap();
    jtag.select_regacc();

    // First access after the reset, then the register once more
    use_jtag = 1'b1;
    reg_expect(REG_ID, ID_VALUE, '1, {what, " answered: first access after the reset"});
    use_jtag = 1'b0;
    repeat (200) @(posedge clk);
    reg_expect(REG_IRQ_EN, 32'h1, '1, {what, " answered: IRQ_EN after the reset"});
  end

  // The block still runs a whole test
  reg_expect(REG_ERROR, 32'h0, '1, "ERROR after the TAP resets");
  model_setup(2);
  run_full(2, ALL_MEMS, 1'b0, "March C- after the resets");
endtask

// A complement March C- must catch idempotent couplings between the
// addresses at walk steps 1 and 2, whichever of them is the aggressor
task automatic test_descending_cfid(input int seed);
  logic [NUM_MEMS-1:0] enables;
  bit                  have_odd_depth;

  power_up();
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_w(SRC_D)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_UP, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_D), op_w(SRC_ND)));
  program_add(march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 2, op_r(SRC_ND), op_w(SRC_D)));
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b1, BG_SOLID, 0, 1, op_r(SRC_D)));
  program_add(end_elem());
  enables = ALL_MEMS;
  have_odd_depth = 1'b0;
  for (int m = 0; m < NUM_MEMS; m++) if (MEM_TYPES[type_of(m)].depth == 1536) have_odd_depth = 1'b1;
  if (!have_odd_depth) fail("no memory of 1,536 words in this build");

  for (int swap = 0; swap < 2; swap++) begin
    int aggressor [NUM_MEMS];
    int victim [NUM_MEMS];
    bit [255:0] col_fail;
    model_setup(0);
    cmb_model_predict();
    for (int m = 0; m < NUM_MEMS; m++) begin
      int depth;
      int write;
      int addr;
      int ascending[$];
      bit [255:0] data;
      bit [31:0]  mask;
      depth = int'(MEM_TYPES[type_of(m)].depth);

      // Step 1 visits walk index N-1 and step 2 walk index 1
      for (int s = 0; s < depth; s++) begin
        cmb_model_get_op(m, s, write, addr, data, mask);
        ascending.push_back(addr);
      end
      for (int s = 0; s < depth; s++) begin
        int row;
        int column;
        int index;
        cmb_model_coord(int'(type_of(m)), ascending[s], row, column);
        index = row * int'(MEM_TYPES[type_of(m)].mux) + column;
        if (index != (s % 2 == 0 ? s / 2 : depth - 1 - (s - 1) / 2)) begin
          fail($sformatf("mem %0d: ascending step %0d at walk index %0d", m, s, index));
          break;
        end
      end
      aggressor[m] = swap == 0 ? ascending[2] : ascending[1];
      victim[m]    = swap == 0 ? ascending[1] : ascending[2];

      // Both descending elements walk the ascending sequence backwards
      for (int element = 3; element <= 4; element++) begin
        int first;
        first = depth + 4 * depth + 2 * depth * (element - 3);
        for (int s = 0; s < depth; s++) begin
          cmb_model_get_op(m, first + 2 * s, write, addr, data, mask);
          if (addr != ascending[depth-1-s]) begin
            fail($sformatf("mem %0d: element %0d step %0d at %0d, ascending step %0d at %0d", m,
                           element, s, addr, depth - 1 - s, ascending[depth-1-s]));
            break;
          end
        end
      end

      // Bits 0 to 3: rising and falling aggressor, victim forced to 0 and to 1
      for (int k = 0; k < 4; k++) begin
        if (cmb_model_add_fault(m, FAULT_IDEM_CPL, victim[m], k, aggressor[m], k, k % 2, k / 2) < 0) begin
          fail($sformatf("mem %0d: model refused coupling %0d", m, k));
        end
      end
      session_fault_kinds[m][FAULT_IDEM_CPL] = 1'b1;
    end

    run_full(0, enables, 1'b1, $sformatf("complement March C- with CFid, aggressor at step %0d",
                                         swap == 0 ? 2 : 1));
    for (int m = 0; m < NUM_MEMS; m++) begin
      cmb_model_col_fail(m, col_fail);
      $display("mem %0d (depth %0d): aggressor %0d, victim %0d, failing bits %h", m,
               MEM_TYPES[type_of(m)].depth, aggressor[m], victim[m], col_fail[3:0]);
      if (col_fail[3:0] !== 4'hF || col_fail[255:4] !== '0) begin
        fail($sformatf("mem %0d: model column fails %h, every coupling must be caught on its own bit",
                       m, col_fail[15:0]));
      end
    end
  end
endtask

// The uCFdst level loop of the word test, thinned to (rP, wD) per level,
// then a read of each memory's own last level
function automatic void build_level_loop();
  elem_t elem;
  program_clear();
  program_add(march_elem(ORDER_EITHER, WALK_FAST_COL, 1'b0, BG_UCFDST, 0, 1, op_w(SRC_D)));
  elem = march_elem(ORDER_UP, WALK_FAST_COL, 1'b0, BG_UCFDST, 1, 2, op_r(SRC_P), op_w(SRC_D));
  elem.bg_mode    = BGM_LOOP;
  elem.loop_begin = 1'b1;
  elem.loop_end   = 1'b1;
  elem.loop_mode  = LOOP_LOG2B;
  elem.loop_count = 8'd0;
  program_add(elem);
  elem = march_elem(ORDER_DOWN, WALK_FAST_COL, 1'b0, BG_UCFDST, 0, 1, op_r(SRC_D));
  elem.bg_mode    = BGM_LAST;
  elem.loop_mode  = LOOP_LOG2B;
  elem.loop_count = 8'd1;
  program_add(elem);
  program_add(end_elem());
endfunction

// Runs the program on every memory at once with budget for all. Every memory
// must run its own levels at its own depth, the memories of 256 words and more
// with no idle cycle, and the run must stay within 15% of the model's bound.
task automatic run_levels(input int prog_sel, input string what);
  longint cycles;
  longint bound;
  model_setup(prog_sel);
  if (cmb_model_check_program() != 0) fail($sformatf("%s: model refuses the program", what));
  run_full(prog_sel, ALL_MEMS, 1'b0, what);
  read_cycle_count(cycles);
  bound = cmb_model_schedule_bound(16'hFFFF);
  if (prog_sel == 0) begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      int depth;
      int levels;
      depth  = int'(MEM_TYPES[type_of(m)].depth);
      levels = $clog2(int'(MEM_TYPES[type_of(m)].width));
      if (op_seen[m] != depth * (2 * levels + 2)) begin
        fail($sformatf("%s: mem %0d (B=%0d) issued %0d ops, expected %0d words of %0d", what, m,
                       MEM_TYPES[type_of(m)].width, op_seen[m], depth, 2 * levels + 2));
      end
    end
  end else begin
    check_ops_per_word(prog_sel, ALL_MEMS);
  end
  for (int m = 0; m < NUM_MEMS; m++) begin
    if (cmb_model_fail(m) != 0) fail($sformatf("%s: mem %0d fails in the model on a fault-free run", what, m));
    if (MEM_TYPES[type_of(m)].depth >= 256) expect_no_gap(m, what);
  end
  $display("FIGURE levels %s: %0d cycles, bound %0d (%0.3f), target 1.15", what, cycles, bound,
           real'(cycles) / real'(bound));
  if (real'(cycles) > 1.15 * real'(bound)) fail($sformatf("%s: run longer than 1.15 of the bound", what));
endtask

// Every memory of tb_mix at once, widths 4 to 256
task automatic test_loop_widths(input int seed);
  power_up();
  func_random = 1'b1;
  build_level_loop();
  run_levels(0, "level loop on every memory");
endtask

// Spad (8 levels) beside cache (6 levels) on tb_deep. +SELECTS= runs ROM
// programs instead, such as 4 for the March LR word test itself.
task automatic test_word_levels(input int seed);
  int    selects[$];
  string text;
  power_up();
  func_random = 1'b1;
  if ($value$plusargs("SELECTS=%s", text)) begin
    parse_list(text, selects);
    foreach (selects[i]) run_levels(selects[i], $sformatf("%s on every memory", rom_name(selects[i])));
  end else begin
    build_level_loop();
    run_levels(0, "level loop on every memory");
  end
endtask
