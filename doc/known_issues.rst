Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Retention faults are left out of the full-log runs of
       ``top_*_diag_faults``
     - a log-full hold keeps a cell unwritten for longer than the model's
       retention clock counts (doc/model.rst); first-fail runs, which never
       fill the log on the test builds, keep them
   * - The fail-log prediction covers one pass per memory
     - a repair re-test that still fails after soft repair is not predicted;
       ``top_*_diag_repair_sessions`` uses faults that one spare column
       repairs, so the re-test is clean
   * - ``top_one_diag_volume_jtag_10k`` runs about 21 million cycles
     - 10,304 records at four JTAG scans each; it is the longest test of the
       suite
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
   * - Mutants M53 and M55 (analyzer) are killed only by the reset-state
       assertions of ``cmb_ra_checker`` (``a_reset_state``,
       ``a_stage_flags``), not by any result at the ports
     - both change a reset value that no pass can see, because the first
       ``start`` makes every sub-analyzer alive and the pass window masks the
       pick stages; the reset state is specified in doc/ra.rst and checked
       inside the analyzer
   * - Redundancy analysis checks are bounded at 13 (ta), 16 (tb) and 24 (tc)
       cycles
     - an unbounded proof (abc pdr) on tc ran 8 minutes without a result, and
       bounded checks on ta grow past a minute a step beyond 13 cycles, so a
       pass of ta is checked with at most about two fails
   * - Fuse test of a second test insertion with faults whose repairs merge
       with fused ones, and of a fused spare found faulty and retired by the
       analysis
     - not written yet in this tree; the directed tests ``top_*_fuse_path``,
       ``top_*_fuse_errors`` and ``top_one_fuse_resets`` cover the load, BURN
       outcomes other than NOT_FOUND, the bad length case, a verify mismatch
       and both resets in mid-burn, with soft repairs (a retired spare
       included) written into the repair registers by the testbench
   * - Fuse load and burn times at chip size
     - computed (doc/fuse.rst), not measured; the chip build is not simulated
   * - The eFuse port is undefined from power-on until the first clock edge
       with ``rst_n`` low
     - every flop has a synchronous reset, so ``efuse_pgm`` and ``efuse_rd``
       are unknown until that edge; the eFuse macro must ignore its port while
       the chip reset is asserted (the testbench model does)
   * - An array full of marker words makes a load or burn slow
     - each marker costs a header read, and during a burn an invalid image
       found in mid-payload costs a full chain rotation (about 23,000 cycles
       on the chip), so 256 of them would take about 6 million cycles
   * - Repair passes are not in the scheduler's formal proofs
     - the proof harness ties ``retest`` to 0; the re-test rules are checked
       by the scheduler checker's assertions in simulation only
   * - CI (``.ci/run``) takes over an hour (about an hour and a half expected), against the half-hour aim
     - the chip build's Verilator lint takes about 11 minutes and each
       top-level testbench about 20 minutes of Verilator conversion at about
       18 GB, so the two are built one after the other; the tests and mutants
       follow
   * - ``make formal`` is not in CI
     - the scheduler's bounded checks (50 cycles) ran past 20 minutes on the
       scheduler with repair passes and had no result when they were stopped;
       ``make test`` runs the quick proofs of the address walk and the
       analysis, and the address walk proofs of ``make formal`` pass
   * - ``make coverage`` is not in CI
     - it builds both top-level testbenches again with coverage and runs
       every ``_vl`` test, which would take CI well past its half-hour aim on
       top of lint, tests, proofs and mutants; it runs by hand
   * - Layout (``make pnr``), equivalence of routed netlists, gate-level
       simulation from X
     - not set up yet; synthesis (``make synth``) runs and meets the clock
   * - ``make coverage`` misses its target: 22 of 82 cover points missed
       (97.0% of line and 97.8% of branch points hit, measured before the
       fuse controller and the word-oriented sequences were merged)
     - the items below; ``make coverage`` is not in CI
   * - Cover points ``c_program_mats_buf``, ``c_program_mats_fifo`` and
       ``c_program_mats_rf``
     - no Verilator test runs MATS+ on tb_mix
   * - Cover points ``c_mask_sat_out_buf`` and ``c_mask_sat_out_tb``
     - not yet looked into; the Verilator runs of the user program tests
       run masked elements with tb and buf enabled
   * - Cover points ``c_background_set_4`` to ``c_background_set_9``
     - measured before the word-oriented sequences and their Verilator
       tests (``top_one_word_programs_vl``, ``top_one_word_faults_vl``) were
       merged
   * - Cover points ``c_pause_in_element_5``, ``c_abort_in_element_0``,
       ``_4`` and ``_5``, ``c_reset_in_element_2``, ``_3`` and ``_5``
     - the seeds of the Verilator runs of ``pause``, ``abort`` and
       ``reset_system`` land in the other elements
   * - Cover point ``c_error_not_ready``
     - measured before the fuse controller was merged, when START was never
       refused with NOT_READY at the top level; ``top_one_fuse_not_ready``
       has no Verilator run yet
   * - Cover point ``c_repaired``
     - measured before the repair tests were merged, when the macro model did
       not apply the repair port, so a re-test never passed
   * - Cover points ``c_fuse_read`` and ``c_fuse_program``
     - measured before the fuse controller was merged; its tests have no
       Verilator run yet
   * - No cover point for every fault kind on every type, every ROM program
       on each organization, or each intra-word fault class
     - the fault kinds are picked in the test code and reach no port; the
       other two are not written yet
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
       element fetch, so a run of them after a short pass of a small test
       type leaves a gap
     - only with the small test types and user programs (3 cycles after a
       32-cycle pass followed by 6 skipped elements); on chip depths no ROM
       program leaves a gap (doc/group.rst)
   * - The chip build's synthesis figures in syn/README.rst are from before
       the repair analysis, the diagnosis log and the fuse controller, so the
       chip's flop count (review finding R13) is not measured
     - ``make synth BUILD=chip`` with them in place was stopped twice, after
       9 and after 23 minutes at 16 GB, on a machine shared with other runs;
       every new unit meets 2,353 ps alone (``make synth-unit``, syn/README.rst)
   * - Issue efficiency on spad and cache under the word-oriented programs is
       not measured at the top level
     - these types are only in the chip build, which is too large to simulate
       for millions of cycles; the fill is made of the plan, launch and drain
       cycles, which do not depend on the type except for the read latency
       (cache has latency 3, one more than buf)
   * - ``top_mix_schedule_tight``: scheduling target missed on the tb_mix
       build at budgets 6 (1.259) and 8 (1.566)
     - the weights cannot fill these budgets; the best schedules possible
       take about 38,400 and 35,840 cycles and the measured ones take 38,537
       and 35,944
   * - Scheduler proofs are bounded at 50 cycles
     - the unbounded proofs (abc pdr) ran 14 minutes without a result; the
       bounded checks pass (dv/formal/sched/README.rst)
   * - Chip-build lint in Verilator takes about 10 minutes and 8.3 GB
     - the 192 collars are elaborated flat; measured on a loaded machine; the
       smaller builds take seconds
   * - ``ra_random_*`` build without the analyzer's bound checker
     - the checker's coverage check walks every fail of the pass in every
       cycle, about 900 cycles per second on passes of a few thousand fails;
       the directed RA tests and every top-level test keep it
   * - The macro model writes the main array under a spare as well
     - harmless for the stuck-at faults of the repair tests, but a coupling
       fault whose aggressor has been replaced would still fire
   * - ``ra_random_<type>`` drive the thinned stream
     - most fails that change no sub-analyzer are left out, so a fault of the
       analyzer that acts only on a covered fail is less likely to be caught
       there. ``ra_random_short`` (100 maps per type) and ``ra_directed_*``
       still drive whole streams. With the whole stream the seven tests took
       13 minutes, 548 s of it in ``ra_random_cache``
