Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Diagnosis tests of the specification's cases (10,000 fails per session,
       JTAG export at full TCK rate, a fail on an element's last read as the
       log fills, latency-1 and latency-3 fails in one cycle, log full with
       PAUSE, ABORT, retention delays, repair passes and each reset, R11, R12)
     - not written yet; only ``top_*_log_path`` runs the log (full log, first
       fail and go/no-go on March C-, and a dense full-log run of 304 records
       on tb_one and 4,256 on tb_mix)
   * - ``top_*_log_path`` checks the fields of the first 16 records of each
       memory only, and the count of the rest
     - the model's fail prediction keeps the first 16 failing reads per
       memory; element and op index are checked for March C- only
   * - Fail queues take about 130,000 flops on the chip table (11 to 13
       entries of 62 bits per collar)
     - the depth follows from the hold loop (doc/diag.rst); the plan's
       estimate was about 500 flops per collar
   * - A queue threshold holds all four contexts of its group, not only the
       context of the collar that raised it
     - simpler hold path; it costs test time only in full-log runs with many
       fails
   * - ``top_mix_log_fairness``: no cycle with three fail queues of group 0
       holding entries
     - the group's memories held fail entries one after another (in a probe
       run of the all-collars phase alone, tb's queue in cycles 339 to 1,754,
       rf's in 2,915 to 18,224 and buf's in 18,475 to 116,098), so the
       collector's round robin is tested under contention on tb_one only; why
       the three memories did not overlap has not been looked into
   * - Two hosts draining the log at once can tear a record
     - a pop by one master between another master's reads of LOG_DATA0 to
       LOG_DATA2; the specification asks for one draining host at a time
   * - Mutants M53 and M55 (analyzer) survive ``ra_random_short``, so the
       analyzer is not in the CI mutant run
     - both change a reset value that no pass can see: a sub-analyzer's alive
       flag and a pick stage's valid flag are overwritten or masked by the
       pass window before the first ``start`` reaches the sub-analyzers; no
       test or waiver is in place for them yet
   * - Redundancy analysis checks are bounded at 12 (ta), 16 (tb) and 24 (tc)
       cycles
     - an unbounded proof (abc pdr) on tc ran 8 minutes without a result, and
       bounded checks on ta grow past a minute a step beyond 13 cycles, so a
       pass of ta is checked with at most about two fails
   * - Repair chain and fuse controller
     - not built; the repair registers' chain inputs are tied off, the eFuse
       port is idle and ``repair_ready`` rises two cycles after reset; BURN
       is refused
   * - The testbench's macro model does not apply the repair port yet
     - a re-test sees the same fails as the pass before, so
       ``top_one_repair_path`` reaches UNREPAIRABLE after MAX_PASSES on a
       memory that soft repair would fix; the test accepts both outcomes the
       repair rules allow
   * - Repair passes are not in the scheduler's formal proofs
     - the proof harness ties ``retest`` to 0; the re-test rules are checked
       by the scheduler checker's assertions in simulation only
   * - Word-oriented sequences (uCFdst levels, crCFdst) and the ROM programs
       that use them (March LR and the conversions)
     - not built; background sets 8 and 9 read as all zero
   * - Mutation and formal targets beyond the address generator
     - not run yet; they join CI once every unit runs at the top level
   * - Layout (``make pnr``), equivalence of routed netlists, gate-level
       simulation from X
     - not set up yet; synthesis (``make synth``) runs and meets the clock
   * - ``make coverage`` misses its target: 22 of 82 cover points missed
       (97.0% of line and 97.8% of branch points hit)
     - the items below; ``make coverage`` is not in CI
   * - Cover points ``c_program_mats_buf``, ``c_program_mats_fifo`` and
       ``c_program_mats_rf``
     - no Verilator test runs MATS+ on tb_mix
   * - Cover points ``c_mask_sat_out_buf`` and ``c_mask_sat_out_tb``
     - not yet looked into; the Verilator runs of the user program tests
       run masked elements with tb and buf enabled
   * - Cover points ``c_background_set_4`` to ``c_background_set_9``
     - no Verilator test programs the uCFst, rCFst, crCFst or cCFst sets, and
       sets 8 and 9 come with the word-oriented sequences
   * - Cover points ``c_pause_in_element_5``, ``c_abort_in_element_0``,
       ``_4`` and ``_5``, ``c_reset_in_element_2``, ``_3`` and ``_5``
     - the seeds of the Verilator runs of ``pause``, ``abort`` and
       ``reset_system`` land in the other elements
   * - Cover point ``c_error_not_ready``
     - START with NOT_READY is not reached at the top level (above)
   * - Cover point ``c_repaired``
     - the macro model does not apply the repair port (above), so a re-test
       never passes
   * - Cover points ``c_fuse_read`` and ``c_fuse_program``
     - the fuse controller is not built (above)
   * - Every fault kind on every type has no cover point
     - the fault kinds are picked in the test code and reach no port
   * - pkg folder at 72.7% of line points: the three case items of
       ``intra_runs``
     - the function is called in the collar's take-part logic with the
       type as a constant; why no item is counted, even the default that
       every pass takes, has not been looked into
   * - Missed line and branch points in access, group and sched (31 in all,
       listed by ``make coverage`` in build/coverage/misses.txt)
     - the TAP's Pause-DR, Pause-IR and Exit2 paths, which the JTAG driver
       never takes; the loop set-up of the sequencer contexts, which no
       Verilator test reaches; the default items of state cases, which look
       unreachable but are not yet checked for an exclusion; and a few
       single points
   * - ``top_mix_log_path`` and the random analyzer runs are not in
       ``make coverage``
     - in Verilator with coverage, ``top_mix_log_path`` had not finished
       after 17 minutes and a 100-map random analyzer run hit the 20-minute
       time-out; the 10,000-map ``ra_random_*`` runs are not ``_vl`` tests
   * - ``sched_chip_marchc_b8``: scheduling target missed on the chip table
       at budget 8 (1.164 of the bound against 1.15)
     - the weights cannot fill this budget; the best schedule possible takes
       5,242,880 cycles (1.164) and the measured one is within 0.04% of it
       (doc/scheduler.rst)
   * - ``sched_rand_c_target``: target missed on random table rand_c at
       budgets 128 (1.160) and 16 (1.190)
     - at 16 the weights cannot fill the budget: no schedule takes less than
       793,600 cycles (1.182 of the bound, ``dv/unit/sched/best_bound.py``),
       and the scheduler is within 1% of that. At 128 the proved lower bound
       is the requirement's bound itself, so it is open whether a better
       batch rule exists there
   * - ``sched_rand_d_target``: target missed on random table rand_d at
       budgets 16 (1.192) and 8 (1.273)
     - the weights cannot fill these budgets: no schedule takes less than
       199,680 cycles at 16 (1.191) or 425,600 at 8 (1.270)
       (``dv/unit/sched/best_bound.py``); the scheduler is within 0.3% of
       both
   * - Passes that no collar takes part in cost about 5 cycles each in the
       element fetch, so a run of them after a short pass leaves a gap
     - only seen with the small test types (3 cycles after a 32-cycle pass
       followed by 6 skipped elements); chip depths are 256 words or more
   * - ``top_mix_schedule_tight``: scheduling target missed on the tb_mix
       build at budgets 6 (1.259) and 8 (1.566)
     - the weights cannot fill these budgets; the best schedules possible
       take about 38,400 and 35,840 cycles and the measured ones take 38,537
       and 35,944
   * - Scheduler proofs are bounded at 50 cycles
     - the unbounded proofs (abc pdr) ran 14 minutes without a result; the
       bounded checks pass (dv/formal/sched/README.rst)
   * - Refusal of START with NOT_READY is not reached at the top level
     - with no fuse load, repair_ready rises before the first APB access
       after reset can complete; the register block's rule is in place
   * - Chip-build lint in Verilator takes about 4.5 minutes and 6.7 GB
     - the 192 collars are elaborated flat; the smaller builds take seconds

