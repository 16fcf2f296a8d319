  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic do_reset();
    rst_n = 1'b0;
    ctrl.start = 0;
    ctrl.abort = 0;
    ctrl.abort_early = 0;
    ctrl.pause = 0;
    ctrl.resume = 0;
    ctrl.cont = 0;
    idle_cycles(3);
    rst_n = 1'b1;
    idle_cycles(0);
  endtask

  task automatic scenario_sweep();
    int unsigned outcome;
    int unsigned budget;
    string       rest;
    int          comma;
    rest = budget_list;
    while (rest.len() > 0) begin
      comma = -1;
      for (int i = 0; i < rest.len(); i++) begin
        if (rest[i] == ",") begin
          comma = i;
          break;
        end
      end
      if (comma < 0) begin
        budget = rest.atoi();
        rest = "";
      end else begin
        budget = rest.substr(0, comma - 1).atoi();
        rest = rest.substr(comma + 1, rest.len() - 1);
      end
      run_test(budget, all_present(), outcome);
      expect_outcome(outcome, 0, "sweep");
      check_done($sformatf("prog%0d", prog_select));
      idle_cycles($urandom_range(0, 3));
    end
  endtask

  // A random valid RAM program
  task automatic random_program(int unsigned max_elems);
    int unsigned count;
    int unsigned loop_first;
    int unsigned loop_last;
    bit          with_loop;
    count = $urandom_range(1, max_elems);
    with_loop = $urandom_range(0, 1);
    loop_first = $urandom_range(0, count - 1);
    loop_last = $urandom_range(loop_first, count - 1);
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = elem_t'({$urandom, $urandom, $urandom, $urandom});
    for (int i = 0; i < count; i++) begin
      elem_t e;
      e = elem_t'({$urandom, $urandom, $urandom, $urandom});
      if ($urandom_range(0, 9) == 0 && !(with_loop && (i == loop_first || i == loop_last))) begin
        e.kind = KIND_DELAY;
        e.delay_count = 24'($urandom_range(0, 40));
        e.delay_shift = 4'($urandom_range(0, 2));
      end else begin
        e.kind = KIND_MARCH;
        e.order = order_e'($urandom_range(0, 2));
        e.bg_mode = bg_mode_e'($urandom_range(0, 2));
        e.intra = intra_e'($urandom_range(0, 2));
        e.loop_mode = loop_mode_e'($urandom_range(0, 2));
        e.bg_set = bg_set_e'($urandom_range(0, 9));
        e.op_count = 4'($urandom_range(1, 8));
        e.hammer_count = 8'($urandom_range(0, 3));
        e.loop_count = 8'($urandom_range(0, 2));
        for (int k = 0; k < MAX_OPS; k++) begin
          e.ops[k].hammer = ($urandom_range(0, 4) == 0);
          e.ops[k].mask = ($urandom_range(0, 5) == 0);
        end
        // A signature element in one of five, with reads only as the check requires
        e.signature = ($urandom_range(0, 4) == 0);
        if (e.signature) begin
          for (int k = 0; k < MAX_OPS; k++) begin
            e.ops[k].write = 1'b0;
            e.ops[k].hammer = 1'b0;
            e.ops[k].mask = 1'b0;
          end
        end
        // A paired element in one of two, without complement or a masked write
        e.pair = (e.signature || $urandom_range(0, 1) == 0) ? PAIR_OFF : pair_e'($urandom_range(1, 4));
        if (e.pair != PAIR_OFF) begin
          e.complement = 1'b0;
          for (int k = 0; k < MAX_OPS; k++) begin
            if (e.ops[k].write) e.ops[k].mask = 1'b0;
          end
        end
        e.loop_begin = with_loop && (i == loop_first);
        e.loop_end = with_loop && (i == loop_last);
        if (e.loop_begin && e.loop_mode == LOOP_FIXED) e.loop_count = 8'($urandom_range(1, 3));
      end
      ram_prog[i] = e;
    end
    ram_prog[count] = mk_end();
    for (int i = count + 1; i < RAM_LEN; i++) begin
      if ($urandom_range(0, 1) == 0) ram_prog[i].kind = KIND_RSVD;
    end
  endtask

  task automatic scenario_random_programs(int unsigned runs);
    int unsigned outcome;
    logic [NUM_MEMS-1:0] enable;
    int unsigned budget;
    int unsigned draws;
    prog_select = 0;
    for (int r = 0; r < runs; r++) begin
      draws = 0;
      do begin
        random_program(10);
        for (int m = 0; m < mem_limit; m++) enable[m] = ($urandom_range(0, 3) != 0);
        budget = max_weight(enable) + $urandom_range(0, 12);
        if (budget == 0) budget = 1;
        draws++;
      end while (max_cycles != 0 && schedule_bound(budget, enable) > max_cycles && draws < 1000);
      if (max_cycles != 0 && schedule_bound(budget, enable) > max_cycles) begin
        fail($sformatf("random program %0d: no draw under %0d cycles", r, max_cycles));
      end
      run_test(budget, enable, outcome);
      expect_outcome(outcome, 0, $sformatf("random program %0d", r));
      check_done($sformatf("ram%0d", r));
    end
  endtask

  // Each malformed program of the program check, then the budget error
  task automatic scenario_errors();
    int unsigned outcome;
    op_t         w0;
    elem_t       good;
    int unsigned budget;
    w0 = mk_op(1, SRC_D);
    good = mk_march(ORDER_UP, 1, w0);
    prog_select = 0;
    for (int k = 0; k < 18; k++) begin
      for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = good;
      ram_prog[5] = mk_end();
      case (k)
        0: for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = good;
        1: ram_prog[2].kind = KIND_RSVD;
        2: ram_prog[2].order = ORDER_RSVD;
        3: ram_prog[2].bg_mode = BGM_RSVD;
        4: ram_prog[2].intra = INTRA_RSVD;
        5: ram_prog[2].loop_mode = LOOP_RSVD;
        6: ram_prog[2].bg_set = bg_set_e'(4'd10);
        7: ram_prog[2].bg_set = bg_set_e'(4'd15);
        8: ram_prog[2].op_count = 4'd0;
        9: ram_prog[2].op_count = 4'd9;
        10: ram_prog[2].loop_end = 1'b1;
        11: begin
          ram_prog[1].loop_begin = 1'b1;
          ram_prog[1].loop_count = 8'd2;
          ram_prog[3].loop_begin = 1'b1;
          ram_prog[3].loop_count = 8'd2;
          ram_prog[4].loop_end = 1'b1;
        end
        12: begin
          ram_prog[3].loop_begin = 1'b1;
          ram_prog[3].loop_count = 8'd2;
        end
        13: begin
          ram_prog[3].loop_begin = 1'b1;
          ram_prog[3].loop_end = 1'b1;
          ram_prog[3].loop_count = 8'd0;
        end
        // Signature elements with a write, a hammer op or a masked op
        14: ram_prog[2] = mk_sig(ORDER_UP, 2, mk_op(0, SRC_D), mk_op(1, SRC_D));
        15: ram_prog[2] = mk_sig(ORDER_DOWN, 1, mk_op(0, SRC_D, 1));
        16: ram_prog[2] = mk_sig(ORDER_UP, 2, mk_op(0, SRC_ND), mk_op(0, SRC_D, 0, 1));
        default: begin
          ram_prog[31] = mk_end();
          ram_prog[5] = good;
          ram_prog[30].kind = KIND_RSVD;
        end
      endcase
      run_test(max_weight(all_present()), all_present(), outcome);
      expect_outcome(outcome, 1, $sformatf("program error case %0d", k));
      idle_cycles($urandom_range(0, 2));
    end

    // Elements after END are not part of the program
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = good;
    ram_prog[3] = mk_end();
    ram_prog[4].kind = KIND_RSVD;
    ram_prog[5].op_count = 4'd0;
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "garbage after END");
    check_done("after-end");

    // A write past the op count of a signature element is not read
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = good;
    ram_prog[1] = mk_sig(ORDER_UP, 1, mk_op(0, SRC_D), mk_op(1, SRC_D, 1, 1));
    ram_prog[4] = mk_end();
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "write past a signature element's op count");
    check_done("sig-op-count");

    // END in the last RAM element
    for (int i = 0; i < RAM_LEN - 1; i++) ram_prog[i] = good;
    ram_prog[RAM_LEN-1] = mk_end();
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "END in the last element");
    check_done("last-end");

    // Budget one below the heaviest enabled memory, then that memory disabled
    prog_select = control_select(2);
    budget = max_weight(all_present()) - 1;
    run_test(budget, all_present(), outcome);
    expect_outcome(outcome, 2, "budget error");
    begin
      logic [NUM_MEMS-1:0] light;
      for (int m = 0; m < mem_limit; m++) begin
        light[m] = (program_weight(mem_type(m / NC, m % NC)) <= budget);
      end
      if (light != '0) begin
        run_test(budget, light, outcome);
        expect_outcome(outcome, 0, "heavy memories disabled");
        check_done("light");
      end
    end

    // Both errors at once, and no memory enabled
    ram_prog[2].kind = KIND_RSVD;
    prog_select = 0;
    run_test(0, all_present(), outcome);
    expect_outcome(outcome, 3, "program and budget error");
    prog_select = 2;
    run_test(0, '0, outcome);
    expect_outcome(outcome, 0, "nothing enabled");
    if (!ctrl.done || sb_launches != 0) fail("nothing enabled: expected DONE and no launch");
  endtask

  // Launched memories of each kind: bit 0 some ROM, bit 1 some SRAM
  function automatic logic [1:0] kinds_launched();
    logic [1:0] kinds;
    kinds = '0;
    for (int m = 0; m < mem_limit; m++) begin
      if (sb_launched[m]) begin
        if (MEM_TYPES[mem_type(m / NC, m % NC)].kind == MEM_ROM) kinds[0] = 1'b1;
        else kinds[1] = 1'b1;
      end
    end
    return kinds;
  endfunction

  function automatic int unsigned heaviest(bit rom);
    int unsigned w;
    w = 0;
    for (int m = 0; m < mem_limit; m++) begin
      int unsigned t;
      t = mem_type(m / NC, m % NC);
      if ((MEM_TYPES[t].kind == MEM_ROM) == rom && MEM_TYPES[t].weight > w) w = MEM_TYPES[t].weight;
    end
    return w;
  endfunction

  // ROM types under SRAM, ROM, mixed and delay-only programs
  task automatic scenario_rom();
    int unsigned outcome;
    int unsigned rom_weight;
    int unsigned ram_weight;
    op_t         w0, w1, r0, r1;
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    rom_weight = heaviest(1);
    ram_weight = heaviest(0);
    if (rom_weight == 0 || ram_weight == 0) fail("rom: the build needs ROM and SRAM types");

    // March C- launches the SRAMs alone, the ROM program the ROMs alone
    prog_select = 2;
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "rom: March C-");
    check_done("rom-marchc");
    if (kinds_launched() != 2'b10) fail($sformatf("rom: March C- launched kinds %b", kinds_launched()));
    prog_select = PROG_ROM_SIG;
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "rom: ROM program");
    check_done("rom-sig");
    if (kinds_launched() != 2'b01) fail($sformatf("rom: ROM program launched kinds %b", kinds_launched()));

    // A budget below the heaviest ROM refuses only the ROM program
    if (ram_weight < rom_weight) begin
      prog_select = 2;
      run_test(rom_weight - 1, all_present(), outcome);
      expect_outcome(outcome, 0, "rom: March C- under a budget below a ROM's weight");
      check_done("rom-marchc-tight");
      prog_select = PROG_ROM_SIG;
      run_test(rom_weight - 1, all_present(), outcome);
      expect_outcome(outcome, 2, "rom: ROM program under a budget below a ROM's weight");
      run_test(rom_weight, all_present(), outcome);
      expect_outcome(outcome, 0, "rom: ROM program at the heaviest ROM's weight");
      check_done("rom-sig-tight");
    end else begin
      fail("rom: the build needs a ROM heavier than every SRAM");
    end

    // A user program with SRAM and signature elements launches both kinds
    prog_select = 0;
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
    ram_prog[0] = mk_march(ORDER_EITHER, 1, w0);
    ram_prog[1] = mk_march(ORDER_UP, 2, r0, w1);
    ram_prog[2] = mk_sig(ORDER_UP, 1, r1);
    ram_prog[3] = mk_delay(20, 1);
    ram_prog[4] = mk_march(ORDER_DOWN, 1, r1);
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "rom: user program with a signature element");
    check_done("rom-user");
    if (kinds_launched() != 2'b11) fail($sformatf("rom: user program launched kinds %b", kinds_launched()));

    // Retention delays alone launch nothing and end at once
    ram_prog[0] = mk_delay(100, 2);
    ram_prog[1] = mk_delay(7, 0);
    ram_prog[2] = mk_end();
    run_test(0, all_present(), outcome);
    expect_outcome(outcome, 0, "rom: delays only");
    check_done("rom-delays");
    if (sb_launches != 0 || ctrl.sessions != 0) fail("rom: delays only launched a batch");

    // Signature elements only in a loop, with the ROMs disabled: nothing runs
    ram_prog[0] = mk_sig(ORDER_UP, 2, r0, r1);
    ram_prog[0].loop_begin = 1'b1;
    ram_prog[0].loop_count = 8'd2;
    ram_prog[1] = mk_delay(9, 1);
    ram_prog[2] = mk_sig(ORDER_DOWN, 1, r0);
    ram_prog[2].loop_end = 1'b1;
    ram_prog[3] = mk_end();
    begin
      logic [NUM_MEMS-1:0] srams;
      for (int m = 0; m < mem_limit; m++) srams[m] = (MEM_TYPES[mem_type(m / NC, m % NC)].kind != MEM_ROM);
      run_test(0, srams, outcome);
      expect_outcome(outcome, 0, "rom: signature loop with the ROMs disabled");
      check_done("rom-sig-srams");
      if (sb_launches != 0) fail("rom: an SRAM launched under signature elements");
      run_test(rom_weight, all_present(), outcome);
      expect_outcome(outcome, 0, "rom: signature loop");
      check_done("rom-sig-loop");
    end
  endtask

  // Memories of the two-port types, or of the others
  function automatic logic [NUM_MEMS-1:0] port_set(bit two_port);
    logic [NUM_MEMS-1:0] set;
    for (int m = 0; m < mem_limit; m++) set[m] = (MEM_TYPES[mem_type(m / NC, m % NC)].kind == MEM_1R1W) == two_port;
    return set;
  endfunction

  function automatic logic [NUM_MEMS-1:0] type_set(int unsigned t);
    logic [NUM_MEMS-1:0] set;
    for (int m = 0; m < mem_limit; m++) set[m] = (mem_type(m / NC, m % NC) == t);
    return set;
  endfunction

  task automatic expect_paired(logic [NUM_TYPES-1:0] expected, string label);
    for (int t = 0; t < type_limit; t++) begin
      if (type_used(t) && sb_paired[t] != expected[t]) begin
        fail($sformatf("%s: testbench flags type %0d paired=%0b, expected %0b", label, t, sb_paired[t], expected[t]));
      end
    end
  endtask

  // Paired weights: flags, launch weights, tight budgets, the budget check and the program check
  task automatic scenario_pair();
    int unsigned         outcome;
    op_t                 w0, w1, r0, r1;
    logic [NUM_TYPES-1:0] two_port_types;
    int unsigned         heavy;
    int unsigned         first;
    int unsigned         second;
    logic [NUM_MEMS-1:0] two_port;
    int unsigned         budgets [4];
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    two_port = port_set(1);
    if (two_port == '0 || port_set(0) == '0) fail("pair: the build needs two-port and single-port types");

    // The two-port type with the largest paired weight, and two two-port types to fill a budget
    two_port_types = '0;
    heavy = NUM_TYPES;
    first = NUM_TYPES;
    second = NUM_TYPES;
    for (int t = 0; t < type_limit; t++) begin
      if (!type_used(t) || MEM_TYPES[t].kind != MEM_1R1W) continue;
      two_port_types[t] = 1'b1;
      if (heavy == NUM_TYPES || MEM_TYPES[t].pair_weight > MEM_TYPES[heavy].pair_weight) heavy = t;
      if (first == NUM_TYPES) first = t;
      else if (second == NUM_TYPES) second = t;
    end
    if (second == NUM_TYPES || MEM_TYPES[heavy].pair_weight <= MEM_TYPES[heavy].weight) begin
      fail("pair: the build needs two two-port types, one heavier when paired");
      return;
    end

    // March with paired writes in two relations
    prog_select = 0;
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
    ram_prog[0] = mk_march(ORDER_EITHER, 1, w0);
    ram_prog[1] = mk_pair(mk_march(ORDER_UP, 2, r0, w1), PAIR_COL_NEXT, SRC_D);
    ram_prog[2] = mk_pair(mk_march(ORDER_DOWN, 2, r1, w0), PAIR_ROW_PREV, SRC_ND);
    ram_prog[3] = mk_march(ORDER_EITHER, 1, r0);
    budgets = '{65535, 16, 12, MEM_TYPES[heavy].pair_weight + 1};
    foreach (budgets[i]) begin
      int unsigned budget;
      budget = budgets[i];
      run_test(budget, all_present(), outcome);
      expect_outcome(outcome, 0, $sformatf("pair: paired march at budget %0d", budget));
      check_done($sformatf("pair-march-%0d", budget));
      expect_paired(two_port_types, "pair: paired march");
    end

    // Two two-port types fill a budget of their paired weights exactly, and one unit
    // less keeps them apart though their plain weights would fit
    run_test(MEM_TYPES[first].pair_weight + MEM_TYPES[second].pair_weight, type_set(first) | type_set(second),
             outcome);
    expect_outcome(outcome, 0, "pair: budget filled by paired weights");
    check_done("pair-full");
    if (sb_peak_weight != MEM_TYPES[first].pair_weight + MEM_TYPES[second].pair_weight) begin
      fail($sformatf("pair: peak weight %0d, expected the budget %0d", sb_peak_weight,
                     MEM_TYPES[first].pair_weight + MEM_TYPES[second].pair_weight));
    end
    run_test(MEM_TYPES[first].pair_weight + MEM_TYPES[second].pair_weight - 1, type_set(first) | type_set(second),
             outcome);
    expect_outcome(outcome, 0, "pair: budget one below both paired weights");
    check_done("pair-apart");
    if (sb_peak_weight > MEM_TYPES[first].pair_weight && sb_peak_weight > MEM_TYPES[second].pair_weight) begin
      fail($sformatf("pair: peak weight %0d, the two types should run apart", sb_peak_weight));
    end

    // BUDGET_ERR one below the heaviest paired weight, and none at it
    run_test(MEM_TYPES[heavy].pair_weight - 1, type_set(heavy), outcome);
    expect_outcome(outcome, 2, "pair: budget one below a paired weight");
    run_test(MEM_TYPES[heavy].pair_weight - 1, all_present(), outcome);
    expect_outcome(outcome, 2, "pair: budget one below a paired weight, all enabled");
    run_test(MEM_TYPES[heavy].pair_weight, type_set(heavy), outcome);
    expect_outcome(outcome, 0, "pair: budget at a paired weight");
    check_done("pair-exact");
    if (sb_peak_weight != MEM_TYPES[heavy].pair_weight) fail($sformatf("pair: peak weight %0d", sb_peak_weight));

    // Paired elements without a write inside the op count: plain weights
    ram_prog[1] = mk_pair(mk_march(ORDER_UP, 1, r0), PAIR_COL_PREV, SRC_D);
    ram_prog[2] = mk_pair(mk_march(ORDER_DOWN, 1, r0, w1), PAIR_ROW_NEXT, SRC_D);
    run_test(MEM_TYPES[heavy].weight, type_fits(MEM_TYPES[heavy].weight), outcome);
    expect_outcome(outcome, 0, "pair: paired reads only");
    check_done("pair-no-write");
    expect_paired('0, "pair: paired reads only");

    // A paired element that only adjacent single-port types take part in
    ram_prog[1] = mk_pair(mk_march(ORDER_UP, 2, r0, w1), PAIR_COL_NEXT, SRC_D);
    ram_prog[1].intra = INTRA_RESTRICTED;
    ram_prog[2] = mk_march(ORDER_DOWN, 1, r0);
    begin
      bit single_part;
      single_part = 0;
      for (int t = 0; t < type_limit; t++) begin
        if (type_used(t) && MEM_TYPES[t].kind == MEM_1R1W && takes_part(t, ram_prog[1])) begin
          fail($sformatf("pair: two-port type %0d takes part in the restricted element", t));
        end
        if (type_used(t) && MEM_TYPES[t].kind != MEM_1R1W && takes_part(t, ram_prog[1])) single_part = 1;
      end
      if (!single_part) fail("pair: no single-port type takes part in the restricted element");
    end
    run_test(MEM_TYPES[heavy].weight, type_fits(MEM_TYPES[heavy].weight), outcome);
    expect_outcome(outcome, 0, "pair: paired element of single-port types");
    check_done("pair-single");
    expect_paired('0, "pair: paired element of single-port types");

    // Legal: a masked read, a masked write past the op count, and a delay with any pair field
    ram_prog[1] = mk_pair(mk_march(ORDER_UP, 2, mk_op(0, SRC_D, 0, 1), w1), PAIR_ROW_NEXT, SRC_P);
    ram_prog[2] = mk_pair(mk_march(ORDER_DOWN, 1, r1, mk_op(1, SRC_D, 0, 1)), PAIR_ROW_PREV, SRC_NP);
    ram_prog[3] = mk_delay(5, 1);
    ram_prog[3].pair = pair_e'(3'd7);
    ram_prog[3].complement = 1'b1;
    ram_prog[4] = mk_march(ORDER_EITHER, 1, r0);
    run_test(65535, all_present(), outcome);
    expect_outcome(outcome, 0, "pair: legal corner elements");
    check_done("pair-legal");

    // Refusals: reserved relations, complement, a masked write, a signature element
    for (int k = 0; k < 7; k++) begin
      elem_t bad;
      bad = mk_pair(mk_march(ORDER_UP, 2, r0, w1), PAIR_COL_NEXT, SRC_D);
      case (k)
        0, 1, 2: bad.pair = pair_e'(3'(5 + k));
        3: bad.complement = 1'b1;
        4: bad.ops[1].mask = 1'b1;
        5: bad = mk_pair(mk_march(ORDER_DOWN, 2, mk_op(1, SRC_ND, 1, 1), r1), PAIR_ROW_PREV, SRC_ND);
        default: bad = mk_pair(mk_sig(ORDER_UP, 1, r0), PAIR_COL_PREV, SRC_D);
      endcase
      // The refusal does not depend on which types take part
      if (k == 3) bad.intra = INTRA_RESTRICTED;
      ram_prog[2] = bad;
      run_test(65535, all_present(), outcome);
      expect_outcome(outcome, 1, $sformatf("pair: refused element %0d", k));
      idle_cycles($urandom_range(0, 2));
    end
  endtask

  function automatic logic [NUM_MEMS-1:0] type_fits(int unsigned budget);
    logic [NUM_MEMS-1:0] set;
    for (int m = 0; m < mem_limit; m++) set[m] = MEM_TYPES[mem_type(m / NC, m % NC)].weight <= budget;
    return set;
  endfunction

  // ABORT at a random point of a running test, then a clean test
  task automatic scenario_abort(int unsigned runs);
    int unsigned outcome;
    int unsigned when;
    int unsigned launches_at_abort;
    longint unsigned waited;
    prog_select = control_select(2);
    for (int r = 0; r < runs; r++) begin
      begin_test(max_weight(all_present()) * 2, all_present());
      when = $urandom_range(1, (r == 0) ? 5 : 400);
      command(CMD_START);
      idle_cycles(when);
      if (!ctrl.busy) begin
        sb_in_test = 0;
        continue;
      end
      if (r % 2 == 1) begin
        command(CMD_PAUSE);
        idle_cycles($urandom_range(0, 10));
      end
      launches_at_abort = sb_launches;
      command(CMD_ABORT);
      waited = 0;
      while (ctrl.busy) begin
        idle_cycles(1);
        waited++;
        if (waited > 100000) begin
          fail("abort: still busy");
          break;
        end
      end
      sb_in_test = 0;
      if (sb_launches > launches_at_abort + 1) fail("abort: launches after ABORT");
      if (!ctrl.done || !ctrl.aborted) fail("abort: DONE and ABORTED expected");
      if (mon_busy != '0) fail("abort: DONE while a context is busy");
      $display("abort run %0d after %0d cycles: %0d launches, %0d cycles", r, when, sb_launches, ctrl.cycles);
      run_test(max_weight(all_present()), all_present(), outcome);
      expect_outcome(outcome, 0, "test after abort");
      check_done("after-abort");
    end
  endtask

  // PAUSE and RESUME at random points; no launch while paused
  task automatic scenario_pause(int unsigned runs);
    int unsigned launches_at_pause;
    longint unsigned waited;
    prog_select = control_select(2);
    for (int r = 0; r < runs; r++) begin
      begin_test(max_weight(all_present()) + r, all_present());
      command(CMD_START);
      for (int p = 0; p < 3; p++) begin
        idle_cycles($urandom_range(1, 300));
        if (!ctrl.busy) break;
        command(CMD_PAUSE);
        launches_at_pause = sb_launches;
        waited = 0;
        while (!ctrl.paused && ctrl.busy) begin
          idle_cycles(1);
          waited++;
          if (waited > 1000) begin
            fail("pause: PAUSED not set");
            break;
          end
        end
        idle_cycles($urandom_range(0, 50));
        if (sb_launches > launches_at_pause + 1) fail("pause: launch while paused");
        if (ctrl.busy && !ctrl.paused) fail("pause: PAUSED dropped while holding");
        if (p == 1) command(CMD_PAUSE);
        command(CMD_RESUME);
        idle_cycles(1);
        if (ctrl.paused) fail("pause: PAUSED still set after RESUME");
      end
      waited = 0;
      while (ctrl.busy) begin
        idle_cycles(1);
        waited++;
        if (run_limit != 0 && waited > run_limit) begin
          fail("pause: never finished");
          break;
        end
      end
      sb_in_test = 0;
      check_done("pause");
    end
  endtask

  // START in the first cycle after reset, and a reset in the middle of a test
  task automatic scenario_reset();
    int unsigned outcome;
    prog_select = control_select(1);
    run_test(max_weight(all_present()), all_present(), outcome);
    expect_outcome(outcome, 0, "start after reset");
    check_done("first-cycle");
    begin_test(max_weight(all_present()), all_present());
    command(CMD_START);
    idle_cycles($urandom_range(5, 200));
    sb_in_test = 0;
    do_reset();
    if (ctrl.busy || ctrl.done || ctrl.sessions != 0 || ctrl.cycles != 0) fail("reset: status not cleared");
    if (mon_outputs != '0) fail("reset: group outputs not idle");
    run_test(max_weight(all_present()), all_present(), outcome);
    expect_outcome(outcome, 0, "start after mid-test reset");
    check_done("after-reset");
  endtask

  // Group fail flags follow the groups from the first launch and clear at START
  task automatic scenario_fail_flags();
    int unsigned outcome;
    prog_select = 1;
    fail_percent = 100;
    run_test(65535, all_present(), outcome);
    check_done("fail-flags");
    if (!ctrl.any_fail || ctrl.group_fail != '1) fail("fail flags: every group should show a fail");
    fail_percent = 0;
    begin_test(65535, all_present());
    command(CMD_START);
    if (ctrl.any_fail || ctrl.group_fail != '0) fail("fail flags: not cleared by START");
    while (ctrl.busy) idle_cycles(1);
    sb_in_test = 0;
    check_done("no-fail");
    if (ctrl.any_fail) fail("fail flags: fail without a failing group");
  endtask

  initial begin
    string steps[$];
    int unsigned max_passes_arg;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "sweep";
    if (!$value$plusargs("budgets=%s", budget_list)) budget_list = "65535";
    if (!$value$plusargs("prog=%d", prog_select)) prog_select = 2;
    if (!$value$plusargs("store_latency=%d", store_latency)) store_latency = 1;
    if (!$value$plusargs("extra=%d", max_extra)) max_extra = 0;
    if (!$value$plusargs("fail_percent=%d", fail_percent)) fail_percent = 10;
    if (!$value$plusargs("retest=%d", retest_percent)) retest_percent = 0;
    if (!$value$plusargs("retest_mem=%d", retest_mem)) retest_mem = -1;
    if (!$value$plusargs("control_prog=%d", control_prog)) control_prog = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("watchdog=%d", run_limit)) run_limit = 0;
    if (control_prog >= PROGS) fail($sformatf("no program %0d", control_prog));
    enforce_target = $test$plusargs("enforce_target");
    errors = 0;
    target_misses = 0;
    target_runs = 0;
    sb_in_test = 0;
    owed = OWE_NONE;
    first_margin = 64'h7fff_ffff_ffff_ffff;
    build_roms();
    for (int m = 0; m < mem_limit; m++) type_present[mem_type(m / NC, m % NC)] = 1;
    for (int i = 0; i < RAM_LEN; i++) ram_prog[i] = mk_end();
    ctrl.budget = '0;
    ctrl.mem_enable = '0;
    ctrl.prog_sel = '0;
    ctrl.diag_mode = DIAG_GONOGO;
    ctrl.repair_mode = (retest_percent != 0) || (retest_mem >= 0);
    ctrl.transparent = 1'b0;
    ctrl.infield = 1'b0;
    ctrl.grant_timeout = '0;
    if (!$value$plusargs("max_passes=%d", max_passes_arg)) max_passes_arg = 3;
    ctrl.max_passes = PASS_W'(max_passes_arg);
    do_reset();

    // Each scenario has one call site, which keeps the Verilator model small
    case (test_name)
      "control": steps = '{"reset", "errors", "abort", "pause", "flags"};
      "all": steps = '{"reset", "errors", "random", "abort", "pause", "flags"};
      default: steps = '{test_name};
    endcase
    foreach (steps[i]) begin
      case (steps[i])
        "sweep": scenario_sweep();
        "errors": scenario_errors();
        "random": scenario_random_programs((test_name == "all") ? 10 : 20);
        "abort": scenario_abort((test_name == "all") ? 6 : ((test_name == "control") ? 4 : 8));
        "pause": scenario_pause((test_name == "all") ? 3 : ((test_name == "control") ? 2 : 4));
        "reset": scenario_reset();
        "flags": scenario_fail_flags();
        "rom": scenario_rom();
        "pair": scenario_pair();
        "transparent": scenario_transparent();
        "pattern": scenario_pattern();
        "word_cycles": scenario_word_cycles();
        default: fail($sformatf("unknown test %s", test_name));
      endcase
    end

    idle_cycles(5);
    report_progress();
    if (target_runs != 0) begin
      $display("SCHED summary: %0d runs, %0d within 15%% of the bound, %0d missed", target_runs,
               target_runs - target_misses, target_misses);
    end
    if (enforce_target && target_misses != 0) begin
      fail($sformatf("%0d runs missed the 15%% scheduling target", target_misses));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end
