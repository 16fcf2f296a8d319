Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

Scheduling
----------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - ``sched_chip_marchc_b8``: scheduling target missed on the chip table
       at budget 8 (1.164 of the bound against 1.15)
     - the weights cannot fill this budget; the best schedule possible takes
       5,242,880 cycles (1.164) and the measured one is within 0.04% of it
       (doc/scheduler.rst)
   * - ``sched_rand_c_target``: target missed on random table rand_c at
       budget 16 (1.190 of the bound against 1.15)
     - the weights cannot fill this budget: no schedule takes less than
       793,600 cycles (1.182, ``dv/unit/sched/best_bound.py``), and the
       scheduler is within 1% of that (doc/scheduler.rst)
   * - ``sched_rand_d_target``: target missed on random table rand_d at
       budgets 16 (1.192) and 8 (1.272)
     - the weights cannot fill these budgets: no schedule takes less than
       199,680 cycles at 16 (1.191) or 425,600 at 8 (1.270)
       (``dv/unit/sched/best_bound.py``); the scheduler is within 0.3% of
       both
   * - ``top_mix_schedule_tight``: scheduling target missed on the tb_mix
       build at budgets 6 (1.258) and 8 (1.565)
     - the weights cannot fill these budgets: no schedule takes less than
       38,400 and 35,840 cycles (``dv/unit/sched/best_bound.py tb_mix
       --budgets 6,8``), and the measured ones take 38,505 and 35,916
   * - Budget sweep of the scheduling event model: the batch rule misses
       1.15 at 70 of 3,307 budgets where the proved lower bound stays under
       1.15 (chip 9 of 985 under each ROM program, rand_a 28 of 601, rand_b
       13 of 327, rand_c 8 of 246, rand_d 3 of 147); no test uses these
       budgets
     - the other forms of the backfill step miss at nearly the same
       budgets, and at rand_b 118 and 120 and rand_c 110 and 112 no order
       of the types under any form meets 1.15 in the model, so the lower
       bound, which leaves out groups, contexts and batch forming, may be
       weak there (``dv/unit/sched/rule_model.py TABLE --sweep``,
       doc/scheduler.rst)
   * - The scheduling event model leaves out the 8-cycle settle count after
       a batch end
     - its figures can differ from the RTL's by a few percent (chip table at
       160: model 1.046, measured 1.001); every figure in the README is
       measured on the RTL
   * - The model numbers sessions from an event model of the batch rule
     - a batch runs for its ops and delays plus a fixed fill of 24 cycles
       and holds are not counted, so two launches whose order hangs on a few
       cycles can come out swapped; tests with close launches or log-full
       holds still take the session from RESULT_STATUS (doc/model.rst)
   * - Passes that no collar takes part in cost about 5 cycles each in the
       element fetch, so a run of them after a short pass of a small test
       type leaves a gap
     - only with the small test types and user programs (3 cycles after a
       32-cycle pass followed by 6 skipped elements); on chip depths no ROM
       program leaves a gap (doc/group.rst)

Proofs
------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Scheduler power budget proved to 24 cycles from reset only (repair
       passes included); ``prove_g2_c2`` and ``prove_g1_c4`` time out in
       ``make formal-full``
     - with free program-check results and a free backfill limit; the
       launch rules and bookkeeping are proved unbounded (abc pdr, ``make
       formal``) and the budget follows from the launcher's power account
       in one step (``budget_*`` tasks), but 1-step induction of the
       account had no result after 25 minutes with yices, bitwuzla or z3;
       the check with the real program check reached 33 cycles in 30
       minutes and is set to 32
   * - Redundancy analysis checks are bounded at 13 (ta), 16 (tb) and 24
       (tc) cycles
     - an unbounded proof (abc pdr) on tc ran 8 minutes without a result,
       and bounded checks on ta grow past a minute a step beyond 13 cycles,
       so a pass of ta is checked with at most about two fails
   * - The repair-pass proof (``dv/formal/ra/pass.sby``) is bounded at 60
       cycles in ``make formal`` and 80 in ``make formal-full``
     - its unbounded task (abc pdr) reaches its 30-minute limit without a
       result, and it has no helper invariants
   * - The cover of the repair-pass proof (``pass_cover_53``) runs only in
       ``make formal-full``
     - it reaches the end of the re-test in step 52, but writing its trace
       files took the task to 972 s on the shared machine, past the
       8-minute limit of a CI task
   * - The repair-pass harness runs one read-only march element per pass
       with go/no-go diagnosis and allows a repair-chain update only before
       the first START
     - the checker tests REPAIRED only as it rises, so a chain update after
       REPAIRED is not checked
   * - The 16 x 4 scrambled address-walk proof runs in ``make formal-full``
       only
     - it is the longest address-walk task; depths 4 to 9 run in ``make
       formal``

Tests and coverage
------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - ``top_one_diag_volume_jtag_10k`` runs about 21 million cycles
     - 10,304 records at four JTAG scans each; it is the longest test of the
       suite
   * - ``top_one_repair_path`` does not catch a collar that sets REPAIRED
       after a failing re-test
     - its re-tests are clean; the repair-pass proof (``pass_bmc_60``)
       catches such a fault, and a copy of the tree with it failed there
   * - ``top_one_context_hold``'s own count of ta's ops beside a threshold
       hold does not tell a hold of every context apart
     - the bound assertion ``a_others_issue`` in ``cmb_group_hold_checker``
       does (a copy of the tree with ``ctx_hold`` formed from the OR of
       every threshold failed on it); the count only shows that the case
       occurs
   * - Mutants M53 and M55 (analyzer) are killed only by the reset-state
       assertions of ``cmb_ra_checker`` (``a_reset_state``,
       ``a_stage_flags``), not by any result at the ports
     - both change a reset value that no pass can see, because the first
       ``start`` makes every sub-analyzer alive and the pass window masks the
       pick stages; the reset state is specified in doc/ra.rst and checked
       inside the analyzer
   * - Full-log rounds of ``top_*_diag_faults`` use retention thresholds
       of 1 to 3 cycles
     - a log-full hold lasts as long as the host takes to drain the log,
       so the model cannot count it (doc/model.rst); long retention
       thresholds run in the first-fail rounds only
   * - ``ra_random_*`` build without the analyzer's bound checker
     - the checker's coverage check walks every fail of the pass in every
       cycle, about 900 cycles per second on passes of a few thousand fails;
       the directed RA tests and every top-level test keep it
   * - ``ra_random_<type>`` drive the thinned stream
     - most fails that change no sub-analyzer are left out, so a fault of the
       analyzer that acts only on a covered fail is less likely to be caught
       there. ``ra_random_short`` (100 maps per type) and ``ra_directed_*``
       still drive whole streams
   * - Default items of state cases are left out of the coverage figures,
       though Verilator's random start state can reach some of them before
       the first reset
     - reset gives every state register a named state and no transition
       leaves the named states, so no input reaches them after reset
       (``dv/coverage/exclusions``)
   * - CI does not fit 100 minutes on a 2-core machine, and takes 44.6
       minutes on 8 cores against the 30-minute aim
     - ``.ci/run`` on a clean clone of this tree, on an idle 8-core
       machine, took 44.6 minutes and about 220 CPU minutes (``make test``
       10,250 s user and 669 s system in 1,684 s wall, ``make mutants``
       1,305 s in 181 s, ``make formal`` 393 s in 199 s), so two cores need
       about 110 minutes even if both stay busy. The Verilator model builds at
       ``-O1`` and the batched four-state runs take about 113 of the 181
       CPU minutes of ``make test``; the longest single runs are
       ``top_one_jtag_slow_vl`` (734 s), ``sched_chip_control`` (398 s) and
       ``top_one_user_program_jtag_vl`` (273 s)
   * - The chip build's Verilator lint runs alone for about 8.5 minutes at
       8.3 GB at the start of CI
     - measured in ``.ci/run`` (512 s wall, one thread); the 192 collars
       are elaborated flat, and nothing else runs beside it

Fuse, chip build and sign-off
-----------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Burn time and the load of two images at chip size
     - not measured; the chip test measured the power-up load of one image
       (24,395 cycles) but its run had not reached the burn; the burn is
       computed in doc/fuse.rst
   * - ``make chip-sim``: the chip test has not run to its end, and not
       under March C-
     - one MATS+ run at budget 400 passed the load and the budgeted run
       (1.138 of the bound) and had reached the repair run; the simulator
       restarted the run after internal faults (tools/README.rst) and runs
       the chip build at about 50 to 80 cycles per second
   * - An array full of marker words makes a load or burn slow
     - each marker costs a header read, and during a burn an invalid image
       found in mid-payload costs a full chain rotation (about 23,000 cycles
       on the chip), so 256 of them would take about 6 million cycles
   * - The whole chip build's synthesis (``make synth BUILD=chip``) has
       not finished a run
     - runs were stopped at 9 and 23 minutes (16 GB) and at 6 minutes
       (7.4 GB, machine memory full); the chip figures come from ``make
       synth-split BUILD=chip``, which synthesizes each group alone and the
       top with the groups as black boxes
   * - ``make synth-boxed BUILD=chip`` misses by 991.2 ps (TNS
       -306,256 ps)
     - ``chain.so`` to ``chain.si`` between neighbouring groups has no top
       logic and both 30% budgets leave -40% of the period (a limit of the
       method); ``launch.ctx_busy`` to the launcher's ``run_end`` takes
       about 890 ps where 626 ps remain (-264.8 ps), and meets only if the
       group drives ``ctx_busy`` before 59% of the period; no RTL change
       made yet (syn/README.rst)
   * - ``make synth-join BUILD=chip`` gives no usable slack
     - its worst paths (-3,591.7 ps) are the system reset net, which
       synthesis leaves unbuffered for layout; the flat link gives no
       per-group border report; not yet run with the reset net excluded
   * - Fail queues take 137,408 flops on the chip table (676 to 770 per
       collar)
     - the depth follows from the hold loop and each entry keeps the
       session captured at the fail (doc/diag.rst); measured by ``make
       synth-split BUILD=chip``
   * - The chip build has 584,172 flops against the review's raised
       estimate of about 500,000 (R13)
     - the collars hold 89% of them: their own pipeline registers, the
       fail queues and the analyzers (syn/README.rst, ``make synth-split
       BUILD=chip``)
   * - Synthesis figures of ``cmb_diag_log`` and ``cmb_fail_collect`` in
       doc/diag.rst
     - taken before the round robin moved into ``cmb_rr_arbiter``; not
       taken again
   * - ``make pnr`` fails at ``make pnr-check``: the router leaves three
       spacing violations on M4 at pin ``rdata_out[42]`` of the
       register-file macro (``fakeregfile_128x64``)
     - three layouts were tried (the flow's macro placement: 437; macros
       placed by hand: 6; with 6 um on the register file's pin side: 3);
       every net is routed and setup and the 20 ps hold margin are met at
       both corners (BC hold 24.1 ps)
   * - ``make pnr`` has not run end to end in one call
     - its steps ran one by one on the same tree (syn/README.rst)
   * - ``make pnr``: the gate-level test runs the synthesized netlist of
       the layout top, not the routed one
     - the top-level testbench does not run on a netlist because the
       synthesized ``cmb_top`` has bit-blasted ports; ``make
       pnr-gate-sim`` runs March C- with a repair pass on ``cmb_pnr_top``
       from unknown state
