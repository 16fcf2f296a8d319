Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - ``top_one_diag_volume_jtag_10k`` runs about 21 million cycles
     - 10,304 records at four JTAG scans each; it is the longest test of the
       suite
   * - ``top_*_log_path`` checks the fields of the first 16 records of each
       memory only, and the count of the rest
     - the model's fail prediction keeps the first 16 failing reads per
       memory; element and op index are checked for March C- only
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
   * - ``sched_chip_marchc_b8``: scheduling target missed on the chip table
       at budget 8 (1.164 of the bound against 1.15)
     - the weights cannot fill this budget; the best schedule possible takes
       5,242,880 cycles (1.164) and the measured one is within 0.04% of it
       (doc/scheduler.rst)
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
   * - Chip-build lint in Verilator takes about 10 minutes and 8.3 GB
     - the 192 collars are elaborated flat; measured on a loaded machine; the
       smaller builds take seconds
   * - ``ra_random_*`` build without the analyzer's bound checker
     - the checker's coverage check walks every fail of the pass in every
       cycle, about 900 cycles per second on passes of a few thousand fails;
       the directed RA tests and every top-level test keep it
   * - ``ra_random_<type>`` drive the thinned stream
     - most fails that change no sub-analyzer are left out, so a fault of the
       analyzer that acts only on a covered fail is less likely to be caught
       there. ``ra_random_short`` (100 maps per type) and ``ra_directed_*``
       still drive whole streams. With the whole stream the seven tests took
       13 minutes, 548 s of it in ``ra_random_cache``
   * - Full-log rounds of ``top_*_diag_faults`` use retention thresholds
       of 1 to 3 cycles
     - a log-full hold lasts as long as the host takes to drain the log,
       so the model cannot count it (doc/model.rst); long retention
       thresholds run in the first-fail rounds only
   * - The model's session for repair pass p is p-1
     - right only for a memory launched alone;
       ``top_*_diag_repair_retest`` launches one memory, and sessions
       with several memories in repair passes are not predicted
   * - The model's repair-pass prediction writes the main array under a
       live spare as well
     - the macro model no longer does
       (``top_one_fuse_insert_coupling``); the prediction still uses the
       old whole-word storage calls, so a coupling or decoder fault
       under a live spare in a re-test would be predicted wrongly. No
       test has one
   * - Fail queues take 137,408 flops on the chip table (676 to 770 per
       collar)
     - the depth follows from the hold loop and each entry keeps the
       session captured at the fail (doc/diag.rst); measured by ``make
       synth-split BUILD=chip``
   * - The chip build has 583,024 flops against the review's raised
       estimate of about 500,000 (R13)
     - the collars hold 89% of them: their own pipeline registers, the
       fail queues and the analyzers (syn/README.rst, ``make synth-split
       BUILD=chip``)
   * - The whole chip build's synthesis (``make synth BUILD=chip``) has
       not finished a run
     - it was stopped at 9 and 23 minutes at 16 GB on a shared machine
       with less than 8 GB free. The chip figures come from ``make
       synth-split BUILD=chip``, which synthesizes each group alone and
       the top with the groups as black boxes; group-to-top paths are
       timed with 30% port budgets in the group runs and a group's
       ``rst_n`` at 10%, and the repair chain's fan-out to the 192
       collars is not timed as one net
   * - Synthesis figures of ``cmb_diag_log`` and ``cmb_fail_collect`` in
       doc/diag.rst
     - taken before the round robin moved into ``cmb_rr_arbiter``; not
       taken again
   * - No test or assertion shows that the other contexts of a group
       keep issuing while one context holds on its own queue threshold
     - the hold checker checks that the context whose collar raised the
       threshold holds
   * - Scheduler proofs (repair passes included) are bounded at 24
       cycles from reset
     - with free program-check results and a free backfill limit; the
       unbounded k-induction and the 40-cycle check with the real
       program check (``make formal-full``) have no result
   * - The 16 x 4 scrambled address-walk proof runs in ``make formal-
       full`` only
     - it is the longest address-walk task; depths 4 to 9 run in ``make
       formal``
   * - ``sched_rand_c_target``: target missed on random table rand_c at
       budgets 128 (1.160) and 16 (1.190)
     - at 16 the weights cannot fill the budget: no schedule takes less
       than 793,600 cycles (1.182 of the bound,
       ``dv/unit/sched/best_bound.py``), and the scheduler is within 1%
       of that. At 128 the batch rule misses, not the weights: an event
       model of the rule (``dv/unit/sched/rule_model.py``) with step 4
       changed to launch the first candidate in rank order that fits
       gives 92,266 cycles (1.100), but raises rand_a at 128 from 1.047
       to 1.101, the chip table at 160 from 1.046 to 1.091 and rand_b at
       64 from 1.078 to 1.106, so the rule is unchanged
       (doc/scheduler.rst)
   * - ``make pnr``: the equivalence check of the routed netlist has no
       verdict
     - it ran past 880 s of its 1,800 s budget without a result (``make
       pnr-eqcheck``)
   * - ``make pnr``: the gate-level test runs the synthesized netlist of
       the layout top, not the routed one
     - the top-level testbench does not run on a netlist because the
       synthesized ``cmb_top`` has bit-blasted ports; ``make pnr-gate-
       sim`` runs March C- on ``cmb_pnr_top`` from unknown state
   * - ``make pnr`` has not run end to end in one call
     - the layout figures in syn/README.rst come from a flow resumed at
       placement with the same settings after an interrupted run; the
       layout build's BC hold slack (17.7 ps) is under the flow's 20 ps
       margin, though not negative
   * - ``make coverage`` has not been measured since the fuse
       controller, the word-oriented programs and the new cover points
       were merged
     - the last figures (97.0% of line and 97.8% of branch points, 60 of
       the then 82 cover points) are from an earlier tree; the plan now
       has 211 cover points, the new and re-seeded ``_vl`` runs have not
       all run, and the earlier causes of missed points (the TAP's
       Pause-DR, Pause-IR and Exit2 paths, default items of state cases,
       ``intra_runs`` in the package) have not been checked again
   * - ``make coverage`` is not in CI
     - it has not run to the end on the current tree (above); after
       ``make test`` it only merges the data that the Verilator tests
       wrote
   * - Mutant M60 had no verdict in one run under load
     - its test floods the log with ``a_grant_valid`` assertion errors
       and ran into the 900 s wall-clock limit on a loaded machine
   * - ``top_one_user_program_jtag_vl`` and ``top_one_jtag_slow_vl`` run
       past the test runner's 20-minute wall-clock limit
     - the Verilator models are compiled without optimization (to keep
       the C++ compile short) and carry coverage, and these two tests
       make every register access through JTAG scans, so a run takes
       hundreds of thousands of cycles at a few hundred cycles per
       second; ``top_one_log_path_vl`` took 854 s. Both tests pass in
       the four-state simulator (``top_one_user_program_jtag``,
       ``top_one_jtag_slow``)
   * - CI (``.ci/run``) takes about an hour and a quarter on an idle
       8-core machine, against the half-hour aim
     - measured in parts on a clean clone: lint about 9 minutes (the
       chip build's Verilator lint 460 s at 8.3 GB), the four-state
       tests about 15 minutes, the Verilator tests about 25 minutes with
       the two time-outs above, the proofs about 4 minutes; the mutant
       table runs last
