Known issues
============

Each line is a missing feature, a missed target or a failing test, with its
reason.

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Diagnosis log, fail FIFOs and CONTINUE
     - not built in this release; DIAG_MODE is stored but only go/no-go runs
   * - Redundancy analysis, repair registers, repair chain, fuse controller
     - not built; the repair-port outputs are driven 0, the eFuse port is
       idle and ``repair_ready`` rises two cycles after reset; BURN is refused
   * - Word-oriented sequences (uCFdst levels, crCFdst) and the ROM programs
       that use them (March LR and the conversions)
     - not built; background sets 8 and 9 read as all zero
   * - Coverage, mutation and formal targets beyond the address generator
     - not run yet; they join CI once every unit runs at the top level
   * - Layout (``make pnr``), equivalence of routed netlists, gate-level
       simulation from X
     - not set up yet; synthesis (``make synth``) runs and meets the clock
   * - Coverage figures (line, branch, cover points)
     - not measured yet; the cover points are listed in doc/verification.rst
       but not written as covergroups
   * - ``sched_chip_marchc_b8``: scheduling target missed on the chip table
       at budget 8 (1.164 of the bound against 1.15)
     - the weights cannot fill this budget; the best schedule possible takes
       5,242,880 cycles (1.164) and the measured one is within 0.04% of it
       (doc/scheduler.rst)
   * - ``sched_rand_c_target``: target missed on random table rand_c at
       budgets 128 (1.160) and 16 (1.190)
     - not yet known whether a better schedule exists at these budgets; the
       best possible figure has not been computed
   * - ``sched_rand_d_target``: target missed on random table rand_d at
       budgets 16 (1.192) and 8 (1.273)
     - as for rand_c
   * - ``top_mix_word_efficiency``: fill of 64 cycles or more on buf and
       fifo under every ROM program but MATS+ (70 under March C-, up to 83
       under select 8)
     - the op span of a memory alone has no idle cycle, so the fill lies
       before the first op and after the last one and grows with the number
       of elements; within the 0.5% allowance of the requirement every run
       passes, but CYCLES minus the op count does not stay under 64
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

