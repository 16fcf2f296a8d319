// Scheduler unit testbench: behavioral groups and program store around cmb_scheduler
module tb_sched;
  import cmb_pkg::*;
  import cmb_cfg_pkg::*;

  localparam int unsigned NC = NUM_COLLARS;
  localparam int unsigned RAM_LEN = PROG_RAM_ELEMS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  cmb_ctrl_if   ctrl ();
  cmb_prog_if   prog ();
  cmb_launch_if lif [NUM_GROUPS] ();

  cmb_scheduler u_dut (
    .clk   (clk),
    .rst_n (rst_n),
    .ctrl  (ctrl.sched),
    .prog  (prog.requester),
    .launch(lif)
  );

  // Settings
  int unsigned seed;
  int unsigned store_latency;
  int unsigned max_extra;
  int unsigned fail_percent;
  int unsigned retest_percent;
  int          retest_mem;
  string       test_name;
  string       budget_list;
  int unsigned prog_select;
  bit          enforce_target;
  int unsigned errors;
  int unsigned target_misses;
  int unsigned target_runs;
  int unsigned control_prog;
  longint unsigned max_cycles;
  longint unsigned run_limit;

  // Programs: 0 is the RAM, 1 MATS+, 2 March C-, 3 a single write element
  // that only this testbench's store holds, 10 the ROM signature program,
  // 11 the two-port program, 12 to 14 transparent March C-, March LR and
  // March C- with uCFst. Selects 4 to 9 hold END alone here.
  localparam int unsigned PROGS = 15;
  localparam int unsigned ROM_ELEMS = 20;
  elem_t ram_prog [RAM_LEN];
  elem_t rom_prog [PROGS][ROM_ELEMS];
  int unsigned rom_len [PROGS];

  // Per-test scoreboard
  logic [NUM_MEMS-1:0]                     sb_enable;
  logic [NUM_MEMS-1:0]                     sb_enable_all;
  logic                                    sb_golden;
  logic [NUM_MEMS-1:0]                     sb_launched;
  int unsigned                             sb_passes    [NUM_MEMS];
  bit                                      sb_owed      [NUM_MEMS];
  int unsigned                             sb_budget;
  int unsigned                             sb_launches;
  int unsigned                             sb_busy_cycles;
  bit                                      sb_in_test;
  longint unsigned                         expect_cycles [NUM_TYPES];
  bit                                      sb_paired    [NUM_TYPES];
  int unsigned                             sb_peak_weight;

  // Loop bounds kept in variables so that the simulator does not unroll the walks
  int index_limit = 64;
  int type_limit = NUM_TYPES;
  int mem_limit = NUM_MEMS;
  bit type_present [NUM_TYPES];

  // Group model state
  logic [NUM_GROUPS-1:0][NUM_CONTEXTS-1:0] mon_busy;
  logic [NUM_GROUPS-1:0]                   mon_outputs;
  logic [NUM_GROUPS-1:0]                   mon_launch;
  logic [NUM_GROUPS-1:0]                   mon_event;
  logic [NUM_GROUPS-1:0][NC-1:0]           mon_retest;
  logic [NUM_GROUPS-1:0]                   mon_golden;
  logic [NUM_GROUPS-1:0][COLLAR_W:0]       mon_grant_events;
  logic [MEM_W:0]                          grant_sum_q;
  logic [NUM_GROUPS-1:0]                   mon_mode_ok;
  bit          ctx_run      [NUM_GROUPS][NUM_CONTEXTS];
  longint      ctx_left     [NUM_GROUPS][NUM_CONTEXTS];
  longint unsigned ctx_end  [NUM_GROUPS][NUM_CONTEXTS];
  longint unsigned ctx_free_at [NUM_GROUPS][NUM_CONTEXTS];
  longint unsigned owed_at  [NUM_MEMS];
  longint unsigned tb_cycle;
  int unsigned ctx_weight   [NUM_GROUPS][NUM_CONTEXTS];
  int unsigned abort_left   [NUM_GROUPS][NUM_CONTEXTS];
  logic [NC-1:0] ctx_collars [NUM_GROUPS][NUM_CONTEXTS];
  int unsigned hold_lag     [NUM_GROUPS];
  int unsigned hold_seen    [NUM_GROUPS];

  // ---------------------------------------------------------------------------
  // Program encoding

  function automatic op_t mk_op(bit write, src_e src, bit hammer = 0, bit mask = 0);
    op_t op;
    op.write = write;
    op.src = src;
    op.hammer = hammer;
    op.mask = mask;
    return op;
  endfunction

  function automatic elem_t mk_march(order_e order, int unsigned count, op_t op0, op_t op1 = '0,
                                     op_t op2 = '0, op_t op3 = '0, op_t op4 = '0);
    elem_t elem;
    elem = '0;
    elem.kind = KIND_MARCH;
    elem.order = order;
    elem.op_count = 4'(count);
    elem.ops[0] = op0;
    elem.ops[1] = op1;
    elem.ops[2] = op2;
    elem.ops[3] = op3;
    elem.ops[4] = op4;
    return elem;
  endfunction

  function automatic elem_t mk_sig(order_e order, int unsigned count, op_t op0, op_t op1 = '0);
    elem_t elem;
    elem = mk_march(order, count, op0, op1);
    elem.signature = 1'b1;
    return elem;
  endfunction

  function automatic elem_t mk_pair(elem_t elem, pair_e pair, src_e source);
    elem.pair = pair;
    elem.pair_src = source;
    return elem;
  endfunction

  function automatic elem_t mk_delay(int unsigned count, int unsigned shift);
    elem_t elem;
    elem = '0;
    elem.kind = KIND_DELAY;
    elem.delay_count = 24'(count);
    elem.delay_shift = 4'(shift);
    return elem;
  endfunction

  function automatic elem_t mk_end();
    elem_t elem;
    elem = '0;
    elem.kind = KIND_END;
    return elem;
  endfunction

  task automatic build_roms();
    op_t         w0, w1, r0, r1;
    int unsigned march_cm_selects[2];
    march_cm_selects = '{PROG_TRANS_CM, PROG_TRANS_UCF};
    w0 = mk_op(1, SRC_D);
    w1 = mk_op(1, SRC_ND);
    r0 = mk_op(0, SRC_D);
    r1 = mk_op(0, SRC_ND);
    rom_len[0] = RAM_LEN;
    rom_prog[1][0] = mk_march(ORDER_EITHER, 1, w0);
    rom_prog[1][1] = mk_march(ORDER_UP, 2, r0, w1);
    rom_prog[1][2] = mk_march(ORDER_DOWN, 2, r1, w0);
    rom_prog[1][3] = mk_end();
    rom_len[1] = 4;
    rom_prog[2][0] = mk_march(ORDER_EITHER, 1, w0);
    rom_prog[2][1] = mk_march(ORDER_UP, 2, r0, w1);
    rom_prog[2][2] = mk_march(ORDER_UP, 2, r1, w0);
    rom_prog[2][3] = mk_march(ORDER_DOWN, 2, r0, w1);
    rom_prog[2][4] = mk_march(ORDER_DOWN, 2, r1, w0);
    rom_prog[2][5] = mk_march(ORDER_EITHER, 1, r0);
    rom_prog[2][6] = mk_end();
    rom_len[2] = 7;
    rom_prog[3][0] = mk_march(ORDER_EITHER, 1, w0);
    rom_prog[3][1] = mk_end();
    rom_len[3] = 2;
    rom_prog[PROG_ROM_SIG][0] = mk_sig(ORDER_UP, 1, r0);
    rom_prog[PROG_ROM_SIG][1] = mk_sig(ORDER_DOWN, 1, r0);
    rom_prog[PROG_ROM_SIG][2] = mk_end();
    rom_len[PROG_ROM_SIG] = 3;

    // Each relation in both orders, with the sources that the walk rule gives
    rom_prog[PROG_TWO_PORT][0] = mk_march(ORDER_EITHER, 1, w0);
    for (int relation = 0; relation < 4; relation++) begin
      pair_e pair;
      bit    next;
      pair = pair_e'(relation + 1);
      next = (pair == PAIR_COL_NEXT) || (pair == PAIR_ROW_NEXT);
      rom_prog[PROG_TWO_PORT][4*relation+1] =
          mk_pair(mk_march(ORDER_UP, 2, r0, w1), pair, next ? SRC_D : SRC_ND);
      rom_prog[PROG_TWO_PORT][4*relation+2] =
          mk_pair(mk_march(ORDER_UP, 2, r1, w0), pair, next ? SRC_ND : SRC_D);
      rom_prog[PROG_TWO_PORT][4*relation+3] =
          mk_pair(mk_march(ORDER_DOWN, 2, r0, w1), pair, next ? SRC_ND : SRC_D);
      rom_prog[PROG_TWO_PORT][4*relation+4] =
          mk_pair(mk_march(ORDER_DOWN, 2, r1, w0), pair, next ? SRC_D : SRC_ND);
    end
    rom_prog[PROG_TWO_PORT][17] = mk_march(ORDER_EITHER, 1, r0);
    rom_prog[PROG_TWO_PORT][18] = mk_end();
    rom_len[PROG_TWO_PORT] = 19;

    // Transparent programs: the predictions, then the march without its first write
    for (int p = PROG_TRANS_CM; p <= PROG_TRANS_UCF; p++) begin
      rom_prog[p][0] = mk_sig(ORDER_UP, 1, r0);
      rom_prog[p][1] = mk_sig(ORDER_DOWN, 1, r0);
      rom_prog[p][6] = mk_march(ORDER_EITHER, 1, r0);
      rom_prog[p][7] = mk_end();
      rom_len[p] = 8;
    end
    foreach (march_cm_selects[k]) begin
      int unsigned p;
      p = march_cm_selects[k];
      rom_prog[p][2] = mk_march(ORDER_UP, 3, r0, w1, r1);
      rom_prog[p][3] = mk_march(ORDER_UP, 3, r1, w0, r0);
      rom_prog[p][4] = mk_march(ORDER_DOWN, 2, r0, w1);
      rom_prog[p][5] = mk_march(ORDER_DOWN, 2, r1, w0);
    end
    rom_prog[PROG_TRANS_LR][2] = mk_march(ORDER_DOWN, 2, r0, w1);
    rom_prog[PROG_TRANS_LR][3] = mk_march(ORDER_UP, 4, r1, w0, r0, w1);
    rom_prog[PROG_TRANS_LR][4] = mk_march(ORDER_UP, 2, r1, w0);
    rom_prog[PROG_TRANS_LR][5] = mk_march(ORDER_UP, 4, r0, w1, r1, w0);

    // The uCFst levels in one loop, sub-array types left out
    rom_prog[PROG_TRANS_UCF][7] = mk_march(ORDER_EITHER, 5, mk_op(0, SRC_P), w1, r1, w0, r0);
    rom_prog[PROG_TRANS_UCF][7].bg_set = BG_UCFST;
    rom_prog[PROG_TRANS_UCF][7].bg_mode = BGM_LOOP;
    rom_prog[PROG_TRANS_UCF][7].bg_index = BG_INDEX_W'(1);
    rom_prog[PROG_TRANS_UCF][7].intra = INTRA_UNRESTRICTED;
    rom_prog[PROG_TRANS_UCF][7].loop_begin = 1'b1;
    rom_prog[PROG_TRANS_UCF][7].loop_end = 1'b1;
    rom_prog[PROG_TRANS_UCF][7].loop_mode = LOOP_LOG2B;
    rom_prog[PROG_TRANS_UCF][7].loop_count = 8'd1;
    rom_prog[PROG_TRANS_UCF][8] = mk_end();
    rom_len[PROG_TRANS_UCF] = 9;
  endtask

  // Program of a control scenario: its usual one, or the one given by +control_prog
  function automatic int unsigned control_select(int unsigned usual);
    return (control_prog != 0) ? control_prog : usual;
  endfunction

  function automatic elem_t prog_elem(int unsigned select, int unsigned index);
    if (select == 0) begin
      return (index < RAM_LEN) ? ram_prog[index] : mk_end();
    end
    if (select < PROGS) begin
      return (index < rom_len[select]) ? rom_prog[select][index] : mk_end();
    end
    return mk_end();
  endfunction

  // ---------------------------------------------------------------------------
  // Test length as the specification defines it

  function automatic int unsigned iterations_of(int unsigned t, loop_mode_e mode, logic [7:0] count);
    int unsigned width;
    int unsigned levels;
    width = MEM_TYPES[t].width;
    levels = 0;
    while ((1 << levels) < width) levels++;
    case (mode)
      LOOP_LOG2B: return levels + count;
      LOOP_B:     return width + count;
      default:    return count;
    endcase
  endfunction

  // A ROM takes part in signature elements only, and an SRAM type only in
  // transparent mode, where the transparent-capable types read their predictions
  function automatic bit takes_part(int unsigned t, elem_t elem);
    bit masked;
    bit excluded;
    if (MEM_TYPES[t].kind == MEM_ROM) return elem.signature;
    if (elem.signature) return ctrl.transparent && (MEM_TYPES[t].transparent != 0);
    masked = 0;
    for (int k = 0; k < elem.op_count && k < MAX_OPS; k++) begin
      if (elem.ops[k].mask) masked = 1;
    end
    if (masked && MEM_TYPES[t].mask_bytes == 0) return 0;
    excluded = (elem.intra == INTRA_UNRESTRICTED && MEM_TYPES[t].org == ORG_SUBARRAY) ||
               (elem.intra == INTRA_RESTRICTED && MEM_TYPES[t].org != ORG_ADJACENT);
    return excluded == elem.intra_invert;
  endfunction

  // In transparent mode an element with a write waits G = latency + 1 cycles at every word
  function automatic longint unsigned ops_per_word(elem_t elem, int unsigned t);
    longint unsigned ops;
    bit              writes;
    ops = 0;
    writes = 0;
    for (int k = 0; k < elem.op_count && k < MAX_OPS; k++) begin
      ops += elem.ops[k].hammer ? ((elem.hammer_count == 0) ? 1 : elem.hammer_count) : 1;
      if (elem.ops[k].write) writes = 1;
    end
    if (ctrl.transparent && writes) ops += MEM_TYPES[t].latency + 1;
    return ops;
  endfunction

  // Test cycles of one type: its passes, and its delays once per iteration it runs
  function automatic longint unsigned type_length(int unsigned select, int unsigned t);
    longint unsigned total;
    longint unsigned body;
    int unsigned     iterations;
    bit              in_loop;
    elem_t           elem;
    total = 0;
    body = 0;
    iterations = 0;
    in_loop = 0;
    for (int index = 0; index < index_limit; index++) begin
      longint unsigned cost;
      elem = prog_elem(select, index);
      if (elem.kind == KIND_END) break;
      cost = 0;
      if (elem.kind == KIND_DELAY) begin
        cost = longint'(elem.delay_count) << elem.delay_shift;
      end else if (elem.kind == KIND_MARCH) begin
        if (elem.loop_begin) begin
          in_loop = 1;
          body = 0;
          iterations = iterations_of(t, elem.loop_mode, elem.loop_count);
        end
        if (takes_part(t, elem)) cost = longint'(MEM_TYPES[t].depth) * ops_per_word(elem, t);
      end
      if (in_loop) begin
        body += cost;
      end else begin
        total += cost;
      end
      if (elem.kind == KIND_MARCH && elem.loop_end) begin
        total += body * iterations;
        in_loop = 0;
      end
    end
    return total;
  endfunction

  // Whether a type takes part in any march element of a program, loop counts aside
  function automatic bit type_takes_part(int unsigned select, int unsigned t);
    elem_t elem;
    for (int index = 0; index < index_limit; index++) begin
      elem = prog_elem(select, index);
      if (elem.kind == KIND_END) break;
      if (elem.kind == KIND_MARCH && takes_part(t, elem)) return 1;
    end
    return 0;
  endfunction

  // A two-port type that takes part in a paired element with a write is charged its paired weight
  function automatic bit type_paired_of(int unsigned select, int unsigned t);
    elem_t elem;
    if (MEM_TYPES[t].kind != MEM_1R1W) return 0;
    for (int index = 0; index < index_limit; index++) begin
      elem = prog_elem(select, index);
      if (elem.kind == KIND_END) break;
      if (elem.kind == KIND_MARCH && elem.pair != PAIR_OFF && takes_part(t, elem)) begin
        for (int k = 0; k < elem.op_count && k < MAX_OPS; k++) begin
          if (elem.ops[k].write) return 1;
        end
      end
    end
    return 0;
  endfunction

  // Weight of a memory of the type under the selected program, and under this test's flags
  function automatic int unsigned program_weight(int unsigned t);
    return type_paired_of(prog_select, t) ? MEM_TYPES[t].pair_weight : MEM_TYPES[t].weight;
  endfunction

  function automatic int unsigned charged_weight(int unsigned t);
    return sb_paired[t] ? MEM_TYPES[t].pair_weight : MEM_TYPES[t].weight;
  endfunction

  // Enabled memories that the selected program launches
  function automatic logic [NUM_MEMS-1:0] launch_set(logic [NUM_MEMS-1:0] enable);
    logic [NUM_MEMS-1:0] set;
    bit                  part [NUM_TYPES];
    for (int t = 0; t < type_limit; t++) part[t] = type_used(t) && type_takes_part(prog_select, t);
    for (int m = 0; m < mem_limit; m++) set[m] = enable[m] && part[mem_type(m / NC, m % NC)];
    return set;
  endfunction

  // Expected cycles of every type for the selected program
  task automatic compute_expect();
    for (int t = 0; t < type_limit; t++) begin
      expect_cycles[t] = type_used(t) ? type_length(prog_select, t) : 0;
      sb_paired[t] = type_used(t) && type_paired_of(prog_select, t);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Program store model: grant after a random wait, answer a fixed time later

  logic              store_gnt;
  int unsigned       gnt_wait;
  logic [63:0]       rsp_pipe_valid;
  logic [ELEM_IDX_W-1:0] rsp_pipe_index [64];
  logic [CTX_W-1:0]  rsp_pipe_tag [64];

  assign prog.gnt = store_gnt;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_gnt <= 1'b0;
      gnt_wait <= 0;
      rsp_pipe_valid <= '0;
      prog.rsp_valid <= 1'b0;
    end else begin
      store_gnt <= 1'b0;
      if (prog.req && !store_gnt) begin
        if (gnt_wait == 0) begin
          store_gnt <= 1'b1;
          gnt_wait <= $urandom_range(0, 2);
        end else begin
          gnt_wait <= gnt_wait - 1;
        end
      end
      rsp_pipe_valid <= {rsp_pipe_valid[62:0], prog.req && store_gnt};
      for (int k = 63; k > 0; k--) begin
        rsp_pipe_index[k] <= rsp_pipe_index[k-1];
        rsp_pipe_tag[k] <= rsp_pipe_tag[k-1];
      end
      rsp_pipe_index[0] <= prog.index;
      rsp_pipe_tag[0] <= prog.tag;
      prog.rsp_valid <= rsp_pipe_valid[store_latency-1];
      prog.rsp_tag <= rsp_pipe_tag[store_latency-1];
      prog.rsp_elem <= prog_elem(prog_select, rsp_pipe_index[store_latency-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Group models

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [NUM_CONTEXTS-1:0] busy;
    logic [NUM_CONTEXTS-1:0] done;
    logic                    held;
    logic                    any_fail;
    logic [NC-1:0]           retest;
    logic [COLLAR_W:0]       grant_events;

    assign lif[g].ctx_busy = busy;
    assign lif[g].grant_events = grant_events;
    assign mon_grant_events[g] = grant_events;
    assign mon_mode_ok[g] = (lif[g].transparent === ctrl.transparent) && (lif[g].infield === ctrl.infield) &&
                            (lif[g].grant_timeout === ctrl.grant_timeout);
    assign lif[g].retest = retest;
    assign mon_retest[g] = retest;
    assign mon_golden[g] = lif[g].golden;
    assign lif[g].ctx_done = done;
    assign lif[g].held = held;
    assign lif[g].any_fail = any_fail;
    assign mon_busy[g] = busy;
    assign mon_outputs[g] = lif[g].launch || lif[g].hold || lif[g].abort;
    assign mon_launch[g] = lif[g].launch;
    assign mon_event[g] = lif[g].launch || (done != '0);

    always @(posedge clk) begin
      if (!rst_n) begin
        busy <= '0;
        done <= '0;
        retest <= '0;
        held <= 1'b1;
        any_fail <= 1'b0;
        grant_events <= '0;
        hold_seen[g] <= 0;
        hold_lag[g] <= 0;
        for (int c = 0; c < NUM_CONTEXTS; c++) begin
          ctx_run[g][c] <= 0;
        end
      end else begin
        done <= '0;
        retest <= '0;
        grant_events <= (COLLAR_W + 1)'($urandom_range(0, NC));
        if (lif[g].test_start) begin
          any_fail <= 1'b0;
        end

        // Hold takes effect a random number of cycles after it rises
        if (lif[g].hold) begin
          hold_seen[g] <= hold_seen[g] + 1;
        end else begin
          hold_seen[g] <= 0;
          hold_lag[g] <= $urandom_range(0, 3);
        end
        held <= !lif[g].hold ? (busy == '0) : (hold_seen[g] >= hold_lag[g]);

        for (int c = 0; c < NUM_CONTEXTS; c++) begin
          if (ctx_run[g][c]) begin
            if (lif[g].abort) begin
              if (abort_left[g][c] == 0) begin
                ctx_run[g][c] <= 0;
                ctx_free_at[g][c] <= tb_cycle;
                busy[c] <= 1'b0;
                done[c] <= 1'b1;
              end else begin
                abort_left[g][c] <= abort_left[g][c] - 1;
              end
            end else if (!(lif[g].hold && hold_seen[g] >= hold_lag[g])) begin
              if (ctx_left[g][c] <= 1) begin
                ctx_run[g][c] <= 0;
                ctx_free_at[g][c] <= tb_cycle;
                busy[c] <= 1'b0;
                done[c] <= 1'b1;
                retest <= retest | retest_pick(g, ctx_collars[g][c]);
                if ($urandom_range(0, 99) < fail_percent) begin
                  any_fail <= 1'b1;
                end
              end else begin
                ctx_left[g][c] <= ctx_left[g][c] - 1;
              end
            end
          end
        end

        if (lif[g].launch) begin
          int unsigned c;
          c = lif[g].launch_ctx;
          check_launch(g, c, lif[g].launch_collars, lif[g].launch_session, lif[g].hold, lif[g].abort, busy[c]);
          ctx_run[g][c] <= 1;
          ctx_end[g][c] <= tb_cycle + expect_cycles[batch_type(g, lif[g].launch_collars)];
          busy[c] <= 1'b1;
          ctx_collars[g][c] <= lif[g].launch_collars;
          // A batch is of one type (checked above), so it runs that type's cycles
          ctx_left[g][c] <= expect_cycles[batch_type(g, lif[g].launch_collars)] + $urandom_range(0, max_extra) + 1;
          abort_left[g][c] <= $urandom_range(0, 5);
        end
      end
    end
  end

  // Re-tests: in repair mode, collars of a batch that ends normally come back at
  // random, or memory retest_mem after its first pass, within MAX_PASSES
  function automatic logic [NC-1:0] retest_pick(int unsigned group, logic [NC-1:0] collars);
    logic [NC-1:0] pick;
    int unsigned   limit;
    pick = '0;
    limit = (ctrl.max_passes == 0) ? 1 : ctrl.max_passes;
    if (!ctrl.repair_mode) return pick;
    for (int k = 0; k < NC; k++) begin
      int unsigned m;
      m = group * NC + k;
      if (collars[k] && sb_passes[m] < limit) begin
        if ($urandom_range(0, 99) < retest_percent) pick[k] = 1'b1;
        if (retest_mem == m && sb_passes[m] == 1) pick[k] = 1'b1;
      end
    end
    return pick;
  endfunction

  // A re-test is owed from the ctx_done that asks for it until the memory's next launch
  always @(posedge clk) begin
    if (rst_n && sb_in_test) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int k = 0; k < NC; k++) begin
          if (mon_retest[g][k]) begin
            if (!ctrl.repair_mode) fail($sformatf("re-test of memory %0d outside repair mode", g * NC + k));
            sb_owed[g*NC+k] = 1;
            owed_at[g*NC+k] = tb_cycle;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard

  function automatic int unsigned weight_of(int unsigned group, logic [NC-1:0] collars);
    int unsigned sum;
    sum = 0;
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) sum += charged_weight(mem_type(group, c));
    end
    return sum;
  endfunction

  function automatic int unsigned running_weight();
    int unsigned sum;
    sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_run[g][c]) sum += ctx_weight[g][c];
      end
    end
    return sum;
  endfunction

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // Backfill limit, checked one way: a launch below the top must end within a
  // quarter of the top's cycles after the earliest expected end. The launcher
  // chose a few cycles before the launch, so a context freed or a re-test owed
  // since then may or may not have counted. The launch is taken as a backfill
  // only if it is below the top both with and without them, and the limit uses
  // the top with them, which is never shorter. SLACK covers the launcher's
  // older now.
  localparam longint unsigned SLACK = 16;

  function automatic bit top_candidate(int unsigned order[NUM_TYPES], bit settled_only,
                                       output int unsigned top_type, output int unsigned top_group);
    for (int r = 0; r < type_limit; r++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bit has_context;
        has_context = 0;
        for (int c = 0; c < NUM_CONTEXTS; c++) begin
          if (!ctx_run[g][c] && (!settled_only || ctx_free_at[g][c] + SLACK <= tb_cycle)) has_context = 1;
        end
        for (int k = 0; k < NC && has_context; k++) begin
          int unsigned m;
          m = g * NC + k;
          if (mem_type(g, k) == order[r] && sb_enable[m] &&
              (!sb_launched[m] || (sb_owed[m] && (!settled_only || owed_at[m] + SLACK <= tb_cycle)))) begin
            top_type = order[r];
            top_group = g;
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  task automatic check_backfill(int unsigned group, logic [NC-1:0] collars);
    int unsigned     order [NUM_TYPES];
    int unsigned     top_type;
    int unsigned     top_group;
    int unsigned     settled_type;
    int unsigned     settled_group;
    bit              running;
    longint unsigned earliest;
    int unsigned     batch;

    // Types by test cycles, most first, then by type number
    rank_order(order);

    // Top candidate: a pending memory and a context not running in its group
    batch = batch_type(group, collars);
    if (!top_candidate(order, 1, settled_type, settled_group)) return;
    if ((settled_type == batch && settled_group == group) || expect_cycles[batch] == 0) return;
    void'(top_candidate(order, 0, top_type, top_group));
    if (top_type == batch && top_group == group) return;
    running = 0;
    earliest = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_run[g][c] && (!running || ctx_end[g][c] < earliest)) begin
          earliest = ctx_end[g][c];
          running = 1;
        end
      end
    end
    if (running && tb_cycle + expect_cycles[batch] > earliest + (expect_cycles[top_type] >> 2) + SLACK) begin
      fail($sformatf("backfill of type %0d on group %0d ends at %0d, past the limit %0d + %0d of top type %0d",
                     batch, group, tb_cycle + expect_cycles[batch], earliest, expect_cycles[top_type] >> 2,
                     top_type));
    end
  endtask

  task automatic check_launch(int unsigned g, int unsigned c, logic [NC-1:0] collars,
                              logic [SESSION_W-1:0] session, logic hold, logic abort, logic busy);
    int unsigned first_type;
    int unsigned weight;
    if (sb_in_test) check_backfill(g, collars);
    if (!sb_in_test) fail($sformatf("launch on group %0d outside a test", g));
    if (hold || abort) fail($sformatf("launch on group %0d while hold=%0b abort=%0b", g, hold, abort));
    if (busy || ctx_run[g][c]) fail($sformatf("launch on busy context %0d of group %0d", c, g));
    if (collars == '0) fail("empty batch");
    if (session != SESSION_W'(sb_launches)) begin
      fail($sformatf("session %0d, expected %0d", session, sb_launches));
    end
    first_type = NUM_TYPES;
    for (int k = 0; k < NC; k++) begin
      if (collars[k]) begin
        int unsigned m;
        m = g * NC + k;
        if (first_type == NUM_TYPES) first_type = mem_type(g, k);
        if (mem_type(g, k) != first_type) fail($sformatf("batch of group %0d mixes types", g));
        if (!sb_enable_all[m]) fail($sformatf("memory %0d launched but not enabled", m));
        if (!sb_enable[m]) fail($sformatf("memory %0d launched, but its type takes part in nothing", m));
        if (sb_launched[m] && !sb_owed[m]) fail($sformatf("memory %0d launched twice", m));
        sb_launched[m] = 1'b1;
        sb_owed[m] = 0;
        sb_passes[m]++;
      end
    end
    weight = weight_of(g, collars);
    ctx_weight[g][c] = weight;
    if (int'(u_dut.u_launch.ctx_weight[g][c]) != weight) begin
      fail($sformatf("launcher charged %0d for a batch of weight %0d on group %0d", u_dut.u_launch.ctx_weight[g][c],
                     weight, g));
    end
    if (running_weight() + weight > sb_budget) begin
      fail($sformatf("launch of weight %0d over budget %0d with %0d running", weight, sb_budget,
                     running_weight()));
    end
    sb_launches++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) tb_cycle <= 0;
    else tb_cycle <= tb_cycle + 1;
  end

  // Grant events summed over the groups a cycle later, and the mode bits on every group port
  always @(posedge clk) begin
    int unsigned sum;
    sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) sum += mon_grant_events[g];
    if (rst_n && tb_cycle > 1 && ctrl.grant_events != grant_sum_q) begin
      fail($sformatf("grant events %0d, expected %0d", ctrl.grant_events, grant_sum_q));
    end
    grant_sum_q <= (MEM_W + 1)'(sum);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (rst_n && !mon_mode_ok[g]) fail($sformatf("group %0d mode bits differ from the control side", g));
    end
  end

  // Budget and hold checks every cycle
  always @(posedge clk) begin
    if (rst_n && sb_in_test) begin
      if (running_weight() > sb_budget) fail("running weight over budget");
      if (running_weight() > sb_peak_weight) sb_peak_weight = running_weight();
      if (ctrl.busy) sb_busy_cycles++;
      if (ctrl.busy && mon_golden != {NUM_GROUPS{sb_golden}}) begin
        fail($sformatf("golden %b while busy, expected %0b on every group", mon_golden, sb_golden));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host side

  typedef enum int {CMD_START, CMD_ABORT, CMD_PAUSE, CMD_RESUME} command_e;

  // Commands change at the falling edge and last one cycle
  task automatic command(command_e which);
    note_command(which);
    case (which)
      CMD_START: ctrl.start = 1'b1;
      CMD_ABORT: ctrl.abort = 1'b1;
      CMD_PAUSE: ctrl.pause = 1'b1;
      default:   ctrl.resume = 1'b1;
    endcase
    @(negedge clk);
    ctrl.start = 1'b0;
    ctrl.abort = 1'b0;
    ctrl.pause = 1'b0;
    ctrl.resume = 1'b0;
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  function automatic int unsigned batch_type(int unsigned group, logic [NC-1:0] collars);
    for (int c = 0; c < NC; c++) begin
      if (collars[c]) return mem_type(group, c);
    end
    return 0;
  endfunction

  // Scoreboard and inputs for a new START
  task automatic begin_test(int unsigned budget, logic [NUM_MEMS-1:0] enable);
    compute_expect();
    ctrl.budget = BUDGET_W'(budget);
    ctrl.mem_enable = enable;
    ctrl.prog_sel = PROG_SEL_W'(prog_select);
    sb_budget = budget;
    sb_enable_all = enable;
    sb_enable = launch_set(enable);
    sb_golden = (prog_select == PROG_ROM_SIG);
    clear_scoreboard();
  endtask

  task automatic clear_scoreboard();
    sb_launched = '0;
    sb_launches = 0;
    sb_busy_cycles = 0;
    sb_peak_weight = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      sb_passes[m] = 0;
      sb_owed[m] = 0;
    end
    sb_in_test = 1;
  endtask

  // Start a test and wait for it to end; the outcome has bit 0 for a program error, bit 1
  // for a budget error and bit 2 for a mode error, and is 0 for a test that ran
  task automatic run_test(int unsigned budget, logic [NUM_MEMS-1:0] enable, output int unsigned outcome,
                          input longint unsigned watchdog = 0);
    longint unsigned cycles_waited;
    longint unsigned limit;
    bit              got_prog_err;
    bit              got_budget_err;
    bit              got_mode_err;
    begin_test(budget, enable);
    command(CMD_START);
    if (!ctrl.busy) fail("BUSY not set after START");
    if (ctrl.done) fail("DONE not cleared by START");
    got_prog_err = 0;
    got_budget_err = 0;
    got_mode_err = 0;
    cycles_waited = 0;
    limit = (watchdog != 0) ? watchdog : run_limit;
    while (ctrl.busy) begin
      @(negedge clk);
      got_prog_err |= ctrl.prog_err;
      got_budget_err |= ctrl.budget_err;
      got_mode_err |= ctrl.mode_err;
      if (ctrl.mode_err && !ctrl.prog_err && !ctrl.budget_err && ctrl.busy) fail("mode error while BUSY");
      cycles_waited++;
      if (limit != 0 && cycles_waited > limit) begin
        fail($sformatf("watchdog: test still busy after %0d cycles", cycles_waited));
        $display("TEST FAILED");
        $finish;
      end
    end
    outcome = {got_mode_err, got_budget_err, got_prog_err};
    sb_in_test = 0;
  endtask

  // Checks after a test that should have completed
  task automatic check_done(string label);
    longint unsigned longest;
    real             area;
    real             bound;
    real             ratio;
    longint unsigned measured;
    if (!ctrl.done) fail($sformatf("%s: DONE not set", label));
    if (ctrl.aborted) fail($sformatf("%s: ABORTED set", label));
    if (sb_launched != sb_enable) begin
      fail($sformatf("%s: launched %h, enabled %h", label, sb_launched, sb_enable));
    end
    for (int m = 0; m < mem_limit; m++) begin
      if (sb_owed[m]) fail($sformatf("%s: re-test of memory %0d never launched", label, m));
    end
    if (ctrl.sessions != SESSION_W'(sb_launches)) begin
      fail($sformatf("%s: SESSIONS %0d, launches %0d", label, ctrl.sessions, sb_launches));
    end
    if (ctrl.cycles != CYCLE_W'(sb_busy_cycles)) begin
      fail($sformatf("%s: cycles %0d, busy for %0d", label, ctrl.cycles, sb_busy_cycles));
    end
    for (int t = 0; t < NUM_TYPES; t++) begin
      if (u_dut.type_cycles[t] != CYCLE_W'(expect_cycles[t]) && type_used(t)) begin
        fail($sformatf("%s: type %0d test cycles %0d, expected %0d", label, t, u_dut.type_cycles[t],
                       expect_cycles[t]));
      end
      if (u_dut.paired_q[t] != sb_paired[t]) begin
        fail($sformatf("%s: type %0d paired flag %0b, expected %0b", label, t, u_dut.paired_q[t], sb_paired[t]));
      end
    end

    // Scheduling bound
    longest = 0;
    area = 0.0;
    for (int m = 0; m < mem_limit; m++) begin
      if (sb_enable[m]) begin
        int unsigned t;
        t = mem_type(m / NC, m % NC);
        if (sb_passes[m] * expect_cycles[t] > longest) longest = sb_passes[m] * expect_cycles[t];
        area += real'(charged_weight(t)) * real'(expect_cycles[t]) * real'(sb_passes[m]);
      end
    end
    bound = area / real'(sb_budget);
    if (real'(longest) > bound) bound = real'(longest);
    measured = ctrl.cycles;
    if (bound > 0.0) begin
      ratio = real'(measured) / bound;
      target_runs++;
      if (ratio > 1.15) target_misses++;
      $display("SCHED %s budget=%0d launches=%0d measured=%0d bound=%0.0f ratio=%0.4f target=1.15 %s", label,
               sb_budget, sb_launches, measured, bound, ratio, (ratio <= 1.15) ? "MET" : "MISSED");
    end
  endtask

  function automatic bit type_used(int unsigned t);
    return type_present[t];
  endfunction

  function automatic logic [NUM_MEMS-1:0] all_present();
    return '1;
  endfunction

  // Scheduling bound of the selected program before START, with every memory
  // re-tested up to MAX_PASSES in repair mode
  function automatic longint unsigned schedule_bound(int unsigned budget, logic [NUM_MEMS-1:0] enable);
    longint unsigned longest;
    longint unsigned area;
    longint unsigned cycles;
    longint unsigned passes;
    longest = 0;
    area = 0;
    passes = (ctrl.repair_mode && ctrl.max_passes > 1) ? ctrl.max_passes : 1;
    enable = launch_set(enable);
    for (int m = 0; m < mem_limit; m++) begin
      if (enable[m]) begin
        int unsigned t;
        t = mem_type(m / NC, m % NC);
        cycles = type_length(prog_select, t) * passes;
        if (cycles > longest) longest = cycles;
        area += program_weight(t) * cycles;
      end
    end
    return (area / budget > longest) ? area / budget : longest;
  endfunction

  // Heaviest enabled memory that the selected program launches
  function automatic int unsigned max_weight(logic [NUM_MEMS-1:0] enable);
    int unsigned w;
    logic [NUM_MEMS-1:0] set;
    w = 0;
    set = launch_set(enable);
    for (int m = 0; m < mem_limit; m++) begin
      if (set[m] && program_weight(mem_type(m / NC, m % NC)) > w) begin
        w = program_weight(mem_type(m / NC, m % NC));
      end
    end
    return w;
  endfunction

  task automatic expect_outcome(int unsigned outcome, int unsigned expected, string label);
    if (outcome != expected) fail($sformatf("%s: outcome %0d, expected %0d", label, outcome, expected));
    if (expected != 0) begin
      if (ctrl.done) fail($sformatf("%s: DONE set after an error", label));
      if (sb_launches != 0) fail($sformatf("%s: %0d launches after an error", label, sb_launches));
    end
  endtask

  `include "tb_sched_progress.svh"

  `include "tb_sched_scenarios.svh"

  `include "tb_sched_transparent.svh"

endmodule
