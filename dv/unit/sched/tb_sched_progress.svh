  // ---------------------------------------------------------------------------
  // Progress

  // Whenever the rule says a launch, an error or DONE is owed, it must come within
  // a bound of the last event that could change the launcher's view (a launch, a
  // ctx_done, a re-test, a command, or the latest end of the program check). The
  // slowest launch is a backfill after a ctx_done: eight cycles of wait, the
  // registered flags, LS_WAIT, and four states from LS_CHOOSE to LS_LAUNCH. DONE
  // waits three cycles for the power, then one register stage for the end and
  // one for the status.
  localparam longint unsigned LAUNCH_BOUND = 15;
  localparam longint unsigned DONE_BOUND = 5;
  localparam longint unsigned ABORT_BOUND = 5;

  // Read period of this store model: a registered grant, then up to two idle cycles
  localparam longint unsigned READ_PERIOD = 4;

  typedef enum int {
    OWE_NONE,
    OWE_LAUNCH,
    OWE_BACKFILL,
    OWE_RESULT,
    OWE_DONE,
    OWE_ABORT
  } owe_e;

  localparam int unsigned OWE_KINDS = 6;

  bit              host_paused;
  bit              host_aborted;
  bit              host_event;
  longint unsigned run_start;
  longint unsigned check_end;
  longint unsigned run_bound;
  longint unsigned run_cycles;
  owe_e            owed;
  longint unsigned owed_since;
  longint unsigned backfill_until;
  bit              reevaluate;
  longint unsigned longest_wait [OWE_KINDS];
  longint unsigned longest_first;
  longint          first_margin;
  bit              first_seen;
  bit              host_quiet;

  function automatic longint unsigned bound_of(owe_e kind);
    case (kind)
      OWE_DONE:  return DONE_BOUND;
      OWE_ABORT: return ABORT_BOUND;
      default:   return LAUNCH_BOUND;
    endcase
  endfunction

  // Latest end of the program check after START: every read up to END and the
  // three behind it at the store's slowest grant, the last answer, a loop multiply
  // with its closing cycle per loop end, and the settle, wait and ranking cycles
  function automatic longint unsigned check_bound();
    int unsigned length;
    int unsigned loops;
    int unsigned reads;
    elem_t       elem;
    length = RAM_LEN;
    loops = 0;
    for (int index = 0; index < RAM_LEN; index++) begin
      elem = prog_elem(prog_select, index);
      if (elem.kind == KIND_MARCH && elem.loop_end) loops++;
      if (elem.kind == KIND_END) begin
        length = index + 1;
        break;
      end
    end
    reads = (length + 3 < RAM_LEN) ? length + 3 : RAM_LEN;
    return 2 + reads * READ_PERIOD + store_latency + 1 + loops * 6 + 4;
  endfunction

  // Whole run: the check, then every pass alone, each launched within the bound of
  // the end before it, and DONE or the abort's drain at the end
  function automatic longint unsigned whole_run_bound();
    longint unsigned bound;
    longint unsigned passes;
    passes = (ctrl.repair_mode && ctrl.max_passes > 1) ? ctrl.max_passes : 1;
    bound = check_bound() + LAUNCH_BOUND + DONE_BOUND + ABORT_BOUND + 8;
    for (int m = 0; m < mem_limit; m++) begin
      if (sb_enable[m]) begin
        bound += passes * (expect_cycles[mem_type(m / NC, m % NC)] + max_extra + 1 + LAUNCH_BOUND);
      end
    end
    return bound;
  endfunction

  // Called as a command is raised, before the edge that takes it
  task automatic note_command(command_e which);
    case (which)
      CMD_START: begin
        if (!ctrl.busy) begin
          run_start = tb_cycle;
          check_end = tb_cycle + check_bound();
          run_bound = whole_run_bound();
          run_cycles = 0;
          host_paused = 0;
          host_aborted = 0;
          first_seen = 0;
          host_quiet = 1;
        end
      end
      CMD_ABORT: if (ctrl.busy) host_aborted = 1;
      CMD_PAUSE: if (ctrl.busy) host_paused = 1;
      default: host_paused = 0;
    endcase
    if (which != CMD_START) host_quiet = 0;
    host_event = 1;
  endtask

  function automatic void rank_order(output int unsigned order[NUM_TYPES]);
    for (int t = 0; t < type_limit; t++) order[t] = t;
    for (int i = 1; i < type_limit; i++) begin
      for (int j = i; j > 0; j--) begin
        if (expect_cycles[order[j]] > expect_cycles[order[j-1]] ||
            (expect_cycles[order[j]] == expect_cycles[order[j-1]] && order[j] < order[j-1])) begin
          int unsigned swap;
          swap = order[j];
          order[j] = order[j-1];
          order[j-1] = swap;
        end
      end
    end
  endfunction

  function automatic bit group_has_context(int unsigned g);
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (!ctx_run[g][c]) return 1;
    end
    return 0;
  endfunction

  function automatic bit is_candidate(int unsigned g, int unsigned t);
    if (!group_has_context(g)) return 0;
    for (int k = 0; k < NC; k++) begin
      int unsigned m;
      m = g * NC + k;
      if (mem_type(g, k) == t && sb_enable[m] && (!sb_launched[m] || sb_owed[m])) return 1;
    end
    return 0;
  endfunction

  function automatic bit anything_left();
    for (int m = 0; m < mem_limit; m++) begin
      if (sb_enable[m] && (!sb_launched[m] || sb_owed[m])) return 1;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (ctx_run[g][c]) return 1;
      end
    end
    return 0;
  endfunction

  // What the specification says is owed now, from the testbench's own state
  function automatic owe_e owed_now();
    int unsigned     order [NUM_TYPES];
    int unsigned     top_type;
    int unsigned     top_group;
    int unsigned     free;
    bit              running;
    bit              backfill;
    longint unsigned earliest;
    longint unsigned limit;

    // An ABORT during the check waits for the check
    if (sb_launches == 0 && tb_cycle < check_end) return OWE_NONE;
    if (host_aborted) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (mon_busy[g] != '0) return OWE_NONE;
      end
      return OWE_ABORT;
    end
    if (host_paused) return OWE_NONE;
    if (sb_launches == 0) return OWE_RESULT;
    if (!anything_left()) return OWE_DONE;

    rank_order(order);
    if (!top_candidate(order, 0, top_type, top_group)) return OWE_NONE;
    free = (running_weight() < sb_budget) ? sb_budget - running_weight() : 0;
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
    limit = earliest + (expect_cycles[top_type] >> 2);

    // The top if it fits, or else any candidate that fits and still ends by the
    // limit, with SLACK to spare for the launcher's older now
    backfill = 0;
    for (int r = 0; r < type_limit; r++) begin
      int unsigned t;
      t = order[r];
      if (charged_weight(t) > free) continue;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!is_candidate(g, t)) continue;
        if ((t == top_type && g == top_group) || !running) return OWE_LAUNCH;
        if (limit >= expect_cycles[t] + SLACK + tb_cycle) begin
          if (!backfill || limit - expect_cycles[t] - SLACK > backfill_until) begin
            backfill_until = limit - expect_cycles[t] - SLACK;
          end
          backfill = 1;
        end
      end
    end
    return backfill ? OWE_BACKFILL : OWE_NONE;
  endfunction

  task automatic progress_fail(string text);
    fail($sformatf("progress: %s, cycle %0d of the run", text, tb_cycle - run_start));
    $display("TEST FAILED");
    $finish;
  endtask

  function automatic string owe_name(owe_e kind);
    case (kind)
      OWE_LAUNCH:   return "launch of the top or with nothing running";
      OWE_BACKFILL: return "backfill launch";
      OWE_RESULT:   return "first launch or result after the check";
      OWE_DONE:     return "DONE after the last batch";
      OWE_ABORT:    return "DONE after ABORT";
      default:      return "nothing";
    endcase
  endfunction

  // The state is read one cycle after each event, once the scoreboard has taken it
  always @(posedge clk) begin
    if (!rst_n || !sb_in_test || !ctrl.busy) begin
      // The host may have closed the test at the falling edge before
      if (rst_n && !ctrl.busy && owed != OWE_NONE && tb_cycle - owed_since > longest_wait[owed]) begin
        longest_wait[owed] = tb_cycle - owed_since;
      end
      owed = OWE_NONE;
      owed_since = tb_cycle;
      reevaluate = 1;
      host_event = 0;
    end else begin
      if (!host_paused) run_cycles++;
      if (run_cycles > run_bound) begin
        progress_fail($sformatf("still busy after %0d cycles, over the bound %0d of the table", run_cycles,
                                run_bound));
      end
      // First launch of a run without other commands, against the check's bound
      if (mon_launch != '0 && !first_seen) begin
        first_seen = 1;
        if (host_quiet && tb_cycle - run_start > longest_first) longest_first = tb_cycle - run_start;
        if (host_quiet && longint'(check_end - tb_cycle) < first_margin) first_margin = longint'(check_end - tb_cycle);
      end
      if (mon_event != '0 || host_event || (tb_cycle == check_end && sb_launches == 0)) begin
        if (mon_launch != '0 && owed != OWE_NONE && tb_cycle - owed_since > longest_wait[owed]) begin
          longest_wait[owed] = tb_cycle - owed_since;
        end
        owed = OWE_NONE;
        owed_since = tb_cycle;
        reevaluate = 1;
        host_event = 0;
      end else begin
        if (reevaluate) begin
          owed = owed_now();
          reevaluate = 0;
        end
        if (owed == OWE_BACKFILL && tb_cycle > backfill_until) owed = OWE_NONE;
        if (owed != OWE_NONE && tb_cycle - owed_since >= bound_of(owed)) begin
          progress_fail($sformatf("%s owed since cycle %0d, none after %0d cycles", owe_name(owed),
                                  owed_since - run_start, bound_of(owed)));
        end
      end
    end
  end

  task automatic report_progress();
    $display("SCHED progress: longest wait launch=%0d backfill=%0d first=%0d done=%0d abort=%0d (bounds %0d, %0d, %0d)",
             longest_wait[OWE_LAUNCH], longest_wait[OWE_BACKFILL], longest_wait[OWE_RESULT],
             longest_wait[OWE_DONE], longest_wait[OWE_ABORT], LAUNCH_BOUND, DONE_BOUND, ABORT_BOUND);
    $display("SCHED progress: first launch at most %0d cycles after START, at least %0d before the check's bound",
             longest_first, first_margin);
  endtask
