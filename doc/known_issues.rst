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
   * - Scheduling target missed at every budget where the weights cannot
       fill it, which the event-model sweep finds at 233 of its 3,307
       budgets (chip 65 of 985 under March C- and again under MATS+, rand_a
       35 of 601, rand_b 12 of 327, rand_c 30 of 246, rand_d 22 of 147 under
       MATS+, tb_one 0 of 4 and tb_mix 4 of 12)
     - the proved lower bound is itself above 1.15 of the bound there
       (``below_best`` in ``dv/unit/sched/rule_model.py TABLE --sweep``).
       On the chip table at budget 378, for example, all 32 caches (weight 6,
       8,192 cycles under a one-op program) must run through the middle of
       any schedule shorter than 12,288 cycles. That leaves room for 23 of
       the 48 spads at a time, so no schedule takes less than 12,288 cycles
       against a bound of 9,536 (1.289), and March C- scales both by ten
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
   * - The repair run at chip size takes 1.350 of a bound that counts the
       re-tests' ops (91,136 cycles)
     - ``make chip-sim-repair`` (March C-, budget 400, a spad and a fifo
       re-tested) took 123,043 cycles; a re-test can only launch after its
       memory's first pass has failed, which the bound leaves out. The same
       run without faults meets the target (1.137, ``make chip-sim-load``)
   * - Passes that no collar takes part in cost about 5 cycles each in the
       element fetch, so a run of them after a short pass of a small test
       type leaves a gap
     - only with the small test types and user programs (3 cycles after a
       32-cycle pass followed by 6 skipped elements); on chip depths no ROM
       program leaves a gap (doc/group.rst). Transparent user programs with
       intra-word classes meet it on th (8 idle cycles after 6 skipped
       read-only passes, 40 after 12). The model leaves these cycles out, so
       ``tran_word_random`` checks gaps as minimums
   * - The program check's head register, its three-case after-loop pattern
       and the early pop at START are shown equal to the earlier check by
       the tests and the bounded plan proof only
     - an equivalence run between the two checks (10 steps) gave no answer
       in 900 s. A refused element still updates the carried order and
       pattern state in the cycle before its verdict; the pass stops in the
       next cycle, and neither the bench nor ``plan_bmc`` shows an effect

Proofs
------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - The scheduler's unbounded proofs take free program-check results
       and a free backfill limit
     - the check with the real program check (``plan_bmc_g2_c2``, ``make
       formal-full``) is bounded at 32 cycles; it reached 33 cycles in 30
       minutes when set to 40
   * - The repair-pass proof (``dv/formal/ra/pass.sby``) is bounded at 60
       cycles in ``make formal`` and 80 in ``make formal-full``
     - its unbounded task (abc pdr) reaches its 30-minute limit without a
       result, and the analyzer's own helper invariants
       (``dv/formal/ra/cmb_ra_formal.sv``) have not been carried over to it
   * - An analyzer start while a pass is open reloads the free spare counts
       two cycles before it clears the sub-analyzers, so for those cycles
       they can take more spares than are free
     - no start reaches an analyzer while its pass is open, because a memory
       is launched again only after its pass has ended, and the restart
       clears the sub-analyzers before any result is taken; the proof and
       the checker state the counts only while no start is on its way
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
   * - Two ``dv/bin/run_tests`` runs started at once in one tree can build
       the same Verilator model side by side, and a test of either can then
       fail with "build failed"
     - the runner locks a model only against its own threads; CI and the
       mutant runner start one runner per tree (each mutant in its own copy),
       so it was seen only with two runners started by hand, and a rerun
       passes
   * - ``top_one_diag_volume_jtag_10k`` runs about 21 million cycles
     - 10,304 records at four JTAG scans each; it is the longest test of the
       suite
   * - ``top_one_repair_path`` alone does not catch a collar that sets
       REPAIRED after a failing re-test
     - its re-tests are clean; ``top_*_repair_cases`` and
       ``top_*_diag_repair_retest`` end a run on a failing re-test at
       MAX_PASSES 2 and expect REPAIRED clear and UNREPAIRABLE set, and the
       repair-pass proof (``pass_bmc_60``) catches such a fault (a copy of
       the tree with it failed there)
   * - A TAP reset (TRST or Test-Logic-Reset) after Update-DR and before
       the next rising edge of TCK drops the access
     - the bridge takes the access on that edge (doc/access.rst,
       doc/interface.rst); after a TAP reset every answer is hidden, so the
       host reads back in either case. ``top_one_reset_handshake`` resets
       1 ns after that edge, where the write lands once
   * - The March LR word test on spad and cache at once runs by hand only
     - ``top_deep_word_levels +SELECTS=4`` passed (475,192 cycles) but takes
       33 to 44 CPU seconds; CI runs its level loop thinned to two ops per
       level
   * - The scheduler testbench's progress check holds a top launch to the
       15 cycles of a backfill after a ``ctx_done`` (11 seen), owes a
       backfill only while it would end 16 cycles inside the limit, and
       restarts its count at every launch, ``ctx_done`` and command
     - the specification gives no launch latency, so the bound is the
       slowest documented path (doc/scheduler.rst); a launcher up to four
       cycles slower on the top, or one that waits for the next event, is
       not caught
   * - No test would catch the loss of ``ctx_busy`` from the launcher's
       free-context check
     - the launcher's own record of launched contexts (``mine``) already
       covers every busy context, so the term changes nothing while that
       bookkeeping holds (mutant M130 inverts it instead, and is caught)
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
   * - Arms for a scheduler of more than four groups are left out of the
       coverage figures
     - they are reached only in the chip build, which has no Verilator test
       (``dv/coverage/exclusions``)
   * - The chip build's Verilator lint takes about 10 CPU minutes on one
       core and 8.3 GB
     - this Verilator runs every conversion pass for ``--lint-only``
       (data-flow about 130 s, name linking about 85 s, emit 46 s in a
       ``--stats`` run), and ``-fno-dfg`` adds an UNOPTFLAT warning in
       ``cmb_bg_gen.sv`` that the normal lint does not give; ``make lint``
       runs it beside the other lints, and ``.ci/run`` runs lint beside the
       other targets, with one job on two cores
   * - The address-generator and collar checkers share their neighbour and
       scramble reference with their unit benches (``cmb_dv_pkg``), so a
       mistake in it would not show as a disagreement between them
     - the independent references of the paired-read neighbour are the C
       model (top-level two-port tests) and the address generator's proof
       harness, which keeps its own copy; the ROM control tests keep their
       own polynomial table
   * - The power-up tests of the JTAG path (``access_powerup_tck_stopped_*``,
       ``top_rom_powerup_jtag_*``) find a bridge whose stored status can
       read pending only on seeds that draw that start state, and the
       four-state simulator randomizes one module per run
     - the seeds were chosen where the earlier bridge failed, and a change
       of the flop set can move what a seed draws; the checker's
       ``a_pending_open`` (pending only while the handshake is open) holds
       the rule on every seed, and the TAP and bridge start random together
       only in the Verilator rows
   * - ``top_rom_ctl_unused_bits_random`` runs on seed 7
     - on seeds 1 to 3 the simulator's random start left the unused
       write-data bits of memory 3 at 0, so those seeds did not show the
       fault that the row is for
   * - The repair outcome of a launch that never took its macro (no soft
       repair, REPAIRED, UNREPAIRABLE or re-test) is tested in the collar
       bench only (``collar_grant``)
     - at the top level INFIELD with repair mode is refused (MODE_ERR), so
       no repair pass can time out on its grant
   * - The collar unit benches (``tb_collar_take_part``, ``_pair``,
       ``_tran``, ``_grant`` and ``_pins``) each repeat the collar instances
       and the op-driving tasks
     - one shared bench harness would serve them all; it is test code only
       and has not been written

ROM signature test
------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - The chip table holds no ROM, so ROMs are tested only on the tb_rom
       build, and its synthesis (``make synth BUILD=tb_rom``) is the only
       one with ROM collars
     - the chip table is the requirements' memory list, which has no ROM
   * - Latency-1 and latency-3 ROMs never share one batch
     - a batch holds memories of one type, so ``top_rom_latency`` runs ra
       (latency 1) and rb (latency 3) side by side in one group, in two
       batches with overlapping reads
   * - A signature record never meets a full log on tb_rom
     - a ROM gives a verdict only under select 10, where no SRAM is launched,
       and tb_rom has five ROMs against a 32-entry log; the log-full tests
       check that holds leave the signatures unchanged, and the
       ``top_rom_faults_*`` tests check the records
   * - An ABORT within a few cycles of a ROM's last read may leave its
       verdict or drop it
     - the specification allows either outcome there, so ``top_rom_ctl_abort``
       accepts either, and checks that a verdict given is the whole
       signature's
   * - The reference model does not model ABORT
     - the testbench drops the verdict and record of an aborted ROM pass
       itself, from the specification's rule
   * - The walker sizes a loop by the widest type of its batch even when that
       type sits the loop out
     - batches hold one type, so no shipped case pays for it; a batch of
       mixed types would spend one empty iteration of walker fetches

Two-port inter-port test
------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - A two-port type flagged for paired writes is charged its paired weight
       for the whole run, in its plain elements too
     - the specification charges per type and run, which keeps the budget
       check at START and the launcher's constant tables as they were; a run
       with few paired elements is scheduled more cautiously than it needs
   * - The reference model takes an inter-port fault at a cell that has no
       neighbour at the fault's relation, where it can never fire
     - ``cmb_model_add_fault`` accepts any cell of a two-port type; the fault
       simulator (``make model-test``) enumerates only cells whose neighbour
       exists, so its counts are those of faults that a test can sensitize
   * - No build holds a two-port type whose depth is not its rows times its
       column mux, so the edge "past the depth" of the plan never occurs
     - every type of the table has depth = rows x mux; the paired-read edges
       are the first and last column select and row, and te (12 rows) gives
       a last row that is not a power of two
   * - Inter-port faults at the array's edges are tried with kind 17 only
     - ``top_pair_edges_col`` and ``top_pair_edges_row`` place a kind 17
       fault at an edge cell; kinds 18 and 19 run in the fault tests away
       from the edges, and the fault simulator covers every kind at every cell
       that has the neighbour
   * - No two-port memory of tb_pair has read latency 3, and type ld runs only
       in the layout build
     - the two-port types of the table have latency 1 (fifo, ld) or 2 (tc,
       te); ld runs select 11 in ``pnr_march`` and at gate level
       (``make pnr``)
   * - Pair sources P and not P run in one program, outside a loop
     - ``top_pair_edges_col`` uses them on striped backgrounds; select 11 uses
       D and not D only
   * - The testbench's rule for the types charged a paired weight is written a
       second time in ``tb_top``
     - it is cross-checked against the model's charged weights in the program
       and edge tests only; the scheduler checker has a third copy, checked
       against the RTL on every launch
   * - The faults tests check detection per memory; detection per fault is
       shown only in full-log mode
     - ``top_pair_faults_full`` expects a record at each faulty cell; in
       first-fail and repair mode the check is that of the model per memory
   * - The TCAM test is not built
     - the later features come one at a time, and the TCAM test is the last

Transparent in-field test
-------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - The solid-data transparent programs do not detect every intra-word
       coupling that their originals detect. Over three random start
       contents (``make model-test``), select 12 and select 13 each lose
       4,880 of the 56,400 cases that their originals detect on tf, 1,186 of
       26,616 on tg and 2,662 of 24,984 on th, all of them state, idempotent
       or disturb couplings within one word. Select 14 loses 196 idempotent
       couplings within a word on tf and 63 on tg against select 5. No
       stuck-at, transition, decoder, read-disturb or inter-word coupling
       case is lost, and none to signature aliasing
     - a transparent march flips the two cells of a coupling together from
       their content, so a pair whose content bits differ never shows the
       equal-value states that a solid-background test writes; the runs
       print every lost case. The fault list is reduced (partner words 1 to
       3 addresses and half the depth away, intra-word couplings in the
       first and last word only)
   * - Select 14 is not held to select 5's uCFst coverage on sub-array
       types. On th it loses 9,532 of the 12,672 uCFst cases that select 5
       detects over three contents (``make model-test``). The chip's
       sub-array type fifo runs select 14 the same way and was not simulated
     - sub-array types sit out the loop of both programs, so select 14 runs
       as select 12 there and its uCFst coverage depends on the content; the
       rule of the fault simulation covers adjacent and interleaved types
       only, and th's figure is printed without failing the run
   * - A transparent program cannot use the checkerboard or stripe sets (1
       to 3), although the program check has no rule against them
     - their patterns do not depend on the level, so P names the pattern
       itself and the first element on such a set can never read the solid
       pattern that the elements before it left; the check refuses every
       such program at that element
   * - The reference model does not model a transparent ABORT and its
       restore pass, the request and grant handshake or the period timer
     - the tests check these against the specification's rules directly:
       the content of every memory after the restore, DONE within the
       restore's bound, the records up to the ABORT, the grant results,
       GRANT_ERRS and the timer counts
   * - A GRANT_TIMEOUT below 4 cycles times a memory out before any grant
       can be taken
     - the collar must sample the grant low, raise the request and sample
       the grant high, and the deadline counts from the launch; the
       register accepts such values as the specification allows
   * - The datapath's flops on the chip build are counted from the RTL only
       (about 67,400: 687 per spad, 373 per cache, 621 per buf and 393 per
       fifo, and one more fail-queue entry of 63 bits in each of those 128
       collars), against the plan's estimate of 53,000
     - ``make synth BUILD=chip`` was not run on this tree
   * - The restore flag's rule for sets 1 to 3 (never solid, the row stripe
       solid on a one-row type) is not exercised by any test
     - no transparent program can use those sets: every source of theirs
       names a pattern that is never the zero pattern, so no element of
       them can follow solid D and the program check refuses it
   * - The context checker does not check the order of a restore pass
     - the restore's reads and writes, its gap and the content after it are
       checked by the context's own unit test and the top-level ABORT tests
   * - The top-level restore tests cannot see a collar that takes part in a
       restore pass its own memory does not need while another memory of
       its batch needs one. Mutant M410, which makes every collar take the
       restore pass, passes ``tran_restore_loop_tg``,
       ``tran_restore_classes`` and ``tran_restore_delay`` (the other
       restore tests were not run against it), and the cover point
       ``c_tran_restore_sit_out`` is not reached by them
     - each group of ``tb_tran``, ``tb_deep`` and ``tb_mix`` holds a type at
       most once, so every batch there holds one memory; only the chip build
       has batches of several transparent-capable memories, and no
       transparent ABORT was run on it. The mutant row's own test is the
       collar bench
   * - Mutant rows M27 and M151 name the same fault on one line of
       ``cmb_collar_front.sv``
     - both rows moved there when the collars' shared front end was split
       out; rows are not removed from the table

ECC-aware testing
-----------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - Only the CE and UNDETECTED counters are driven to saturation at the
       top level (``top_ecc_saturation``, on ea)
     - each further counter takes about 33,000 to 65,000 failing reads more;
       every counter's saturation, with steps of one and two, is checked in
       the collar's ECC bench (``collar_ecc``)
   * - The testbench's own syndrome checks by H cover a memory only where it
       fails 16 reads or fewer
     - the model lists the first 16 failing reads of a memory; the full-log
       and saturation runs are checked against the model's records and
       counters only
   * - Mutant rows M502 and M508 (the collar's busy over the ECC stage) are
       not killed by the top-level ECC tests
     - their own test is the collar's ECC bench, which checks busy in every
       cycle; at the top a one-cycle shorter busy hides behind the pass end
   * - The ECC cover points read ECC_LOG at the group
     - a MODE write after DONE while records are still queued would count
       those records under the new value; no test does this
   * - A type with a code pushes its fail queue one cycle later, so after a
       transparent ABORT one more failing read can go without a record
     - the specification lets a failing read issued up to 16 cycles before
       the ABORT make a record or none

Fuse, chip build and sign-off
-----------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - The chip build takes up to about 8 GB in the simulator and runs at
       50 to 235 cycles per second
     - peaks of 7.0 to 8.1 GB per part (``make chip-sim-*``), so the parts
       run under ``HEAVY_LOCK`` on a shared machine and ``make chip-sim``
       takes 15 to 50 minutes a part
   * - An array full of marker words makes a load or burn slow
     - each marker costs a header read, and during a burn an invalid image
       found in mid-payload costs a full chain rotation (about 23,000 cycles
       on the chip), so 256 of them would take about 6 million cycles
   * - Joined timing is taken as written: on tb_mix it shows -77.9 ps inside
       a sequencer context of group 1, where the group's own run finds
       256.6 ps
     - synthesis counts wide nets as buffered in the part's own run but not
       in the joined netlist, so ``make synth-join`` judges border paths
       only and paths inside a part are judged by that part's own run
   * - ``make synth-join BUILD=chip`` failed on the tree before the last
       changes to the JTAG bridge, the collars and the constraints
       (``da39be0``), and was not run on this tree: -197.5 ps (TNS
       -23,276.1 ps) inside the top part, from the plan's type-accumulation
       flops through the pop decision and the program check's queue-read
       select (fan-outs of 99 and 113) into its head register
     - the top part's own run met by 55.7 ps there (``make synth-split``),
       and the whole chip in one run meets on this tree by 43.0 ps with
       every scheduler endpoint at 149.1 ps or more (``make synth``), so
       this is the joined netlist's
       unbuffered wide nets as above, but the top part's margin is under
       50 ps; taking the pop out of the head's select (two head entries
       read ahead, the pop choosing between them) is the planned fix, not
       made yet
   * - A group without repairable collars passes ``chain.si`` to
       ``chain.so`` with no flop; no shipped table has one
     - a flop there would delay ``so`` by a cycle, which the fuse walk's
       fixed three-cycle wait after a shift (``SHIFT_WAIT``) does not allow
       for
   * - Fail queues take 153,776 flops on the chip table (654 to 898 per
       collar)
     - the depth follows from the hold loop and each entry keeps the
       session captured at the fail and the paired bit (doc/diag.rst);
       measured by ``make synth BUILD=chip``
   * - The chip build has 696,243 flops against the review's raised
       estimate of about 500,000 (R13); release 1.0 had 584,338 and
       release 1.1 595,315
     - the collars hold most of them: their own pipeline registers, the
       fail queues, the analyzers, and the transparent datapaths and ECC
       stages (``make synth BUILD=chip``)
   * - The fail collector alone misses by 16.1 ps under the unit
       constraints (``make synth-unit SYN_LIST=rtl/chip.f
       UNIT=cmb_fail_collect PARAMS=GROUP=4``)
     - the unit constraints put its queue flags 30% of the period late; in
       the chip they come from registers in the same group and every
       collector meets with 261.6 ps or more (``make synth BUILD=chip``)
   * - The chip synthesis meets with 43.0 ps, and its layout estimate
       leaves 2 ps, on a transparent datapath's ``last_src``
       (``make synth BUILD=chip``)
     - the chip build is not laid out; the layout build, whose lb collar
       holds the same datapath, meets with 511.4 ps at WC after layout
       (``make pnr-check``)
   * - Layout hold slack at the BC corner is 24.7 ps, 4.7 ps over the
       20 ps sign-off margin
     - the flow repairs hold to 30 ps on global routes, so a netlist change
       can take it under the margin (``make pnr-check``)
   * - The register file's pin violations were cleared by moving the macro
       12 nm onto the M5 track grid, and the move was shown to matter on
       the earlier tree's netlist only
     - 27 of its pins still lie 24 nm below a supply strap; the netlist of
       this tree routes clean at both positions (syn/README.rst)
   * - ``make pnr``: the gate-level test runs the synthesized netlist of
       the layout top, not the routed one
     - the top-level testbench does not run on a netlist because the
       synthesized ``cmb_top`` has bit-blasted ports; ``make
       pnr-gate-sim`` runs March C- with a repair pass on ``cmb_pnr_top``
       from unknown state
