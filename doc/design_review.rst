Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each row gives a failing case they
could show, its severity, what the plan does about it, and the test or run
that covers it. A second set of cases (S1 to S6) came from a later reading of
the plan.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Chip table, March C-, budget 120: one batch per group holds weight for
       the whole 81,920-cycle cache test while short memories idle at the
       barrier, so the groups run one after another (1.65 times the bound).
     - serious
     - Four contexts per group, batches of one length class, power released
       as each batch ends, packing rule chosen by a budget sweep.
     - ``sched_chip_marchc_target`` (the chip table under March C- at 17
       budgets against the bound, 1.006 at budget 120 and 1.137 at 400),
       ``sched_chip_mats_target``, ``sched_rand_a_target`` and
       ``sched_rand_b_target``; ``sched_chip_marchc_b8``,
       ``sched_rand_c_target`` and ``sched_rand_d_target`` miss only at
       budgets that the weights cannot fill (doc/known_issues.rst);
       ``top_mix_schedule`` at the top level
   * - R2
     - A loop over B iterations sized by the widest memory runs every
       iteration at the deepest memory's depth (3.5 times the longest memory
       under the cCFst conversion).
     - serious
     - Barrier per element pass at the deepest collar that takes part; the
       scheduler computes each type's cycles for the loaded program.
     - the pass-barrier assertions of ``cmb_group_checker`` in every
       top-level test; ``top_mix_loop_widths`` (a loop counted from each
       memory's own width, on every ``tb_mix`` memory at once: each memory
       runs its own levels at its own depth, the chip types with no idle
       cycle, in 1.001 of the bound); ``top_mix_word_programs_ccfst`` (B
       iterations per width, op by op)
   * - R3
     - START in the first cycle after reset runs while the fuse load is still
       writing repairs.
     - serious
     - START and BURN refused with NOT_READY until repair-ready. The host
       has no repair-register writes (RESULT_REPAIR_ROW and
       RESULT_REPAIR_COL are read-only).
     - ``top_one_start_after_reset`` (START and BURN in the first cycle
       after reset); ``top_one_fuse_not_ready`` (START by APB and JTAG and
       BURN during a six-image load, then March C- with the fused spares)
   * - R4
     - Rewriting the full fuse image at every insertion overflows the array.
     - serious
     - Delta images, merged in order at power-up, 8,192-bit array.
     - ``top_*_fuse_insert_merge`` (three insertions, the delta image
       merged with the first at power-up), ``top_*_fuse_load`` (three images
       merged at load, one retiring and one overriding a spare),
       ``top_*_fuse_burn`` and ``top_*_fuse_errors`` (a burn that does not
       fit ends NO_ROOM with no pulse); the chip's largest image is 184 of
       256 words (doc/interface.rst)
   * - R5
     - A toggle handshake in the JTAG bridge replays or invents an access
       after TRST or system reset.
     - serious
     - Four-phase level handshake with each side aware of the other's reset.
     - ``access_sys_reset_*``, ``access_trst_*`` and ``access_tlr_*`` (each
       reset with the request waiting and with the answer up),
       ``access_first_cycle``; ``top_one_reset_handshake`` (a JTAG START or
       write in flight at both phases under each reset alone, never run
       again, and the first access after each reset),
       ``top_one_reset_system``, ``top_one_reset_trst``
   * - R6
     - Descending with complement defined as 1535, 0, 1534, 1 misses a CFid
       for aggressor 1 and victim 1535.
     - serious
     - Descending is the exact reverse of ascending in every mode.
     - ``a_down_reverses_up`` proved at depths 4 to 9 (``make formal``) and
       asserted in every simulation; ``addr_gen_odd``;
       ``top_mix_descending_cfid`` (couplings between the addresses of walk
       steps 1 and 2 on every memory, the 1,536-word buf included, caught
       with either one as aggressor, and both descending elements the exact
       reverse of the ascending walk); ``top_*_descending``
   * - R7
     - A faulty spare row with no rule for covering it by a column leaves a
       repairable memory unrepaired.
     - serious
     - A fail under a live spare is a new fail, covered by each sub-analyzer's
       next kind.
     - ``ra_directed_spad`` (this finding's spad, spare row 1 failing at IO
       9, covered by a spare column); ``top_*_repair_cases`` (the same on ta
       at the top level, repaired in three passes);
       ``top_*_fuse_insert_retire_column`` (a bad cell in a fused spare
       column covered by a spare row)
   * - R8
     - Must-repair counting covered bits kills every sub-analyzer on a
       repairable map.
     - serious
     - Row must-repair counts uncovered bits only; no column rule.
     - ``ra_smoke`` and ``ra_directed_cache`` (the cache map of this finding,
       repaired by columns 10 and 20 and no row); ``ra_random_*`` (10,000
       maps per type against the model's exhaustive search)
   * - R9
     - Global repair passes make one repaired memory wait for the longest
       pass.
     - serious
     - Per-memory passes with soft repair and re-test.
     - ``sched_chip_repair_r9`` (1.001 of the bound), ``top_mix_repair_schedule``
       (1.003)
   * - R10
     - A cache beside a spad in the word test runs levels it does not have and
       fails on every word.
     - serious
     - The descriptor carries loop mode and count, intra-word class and mask
       pattern; each collar decides locally.
     - ``top_deep_word_levels`` (the word test's level loop and last-level
       read on spad and cache at once, 8 and 6 levels, op by op against the
       model with no idle cycle; the March LR word test itself on the same
       pair passed in a run by hand, doc/verification.rst);
       ``top_mix_loop_widths`` (the same loop on widths 4 to 256);
       ``top_*_word_programs`` (every ROM program on widths 4 to 256 at
       once, op by op); ``top_*_user_program`` (masked elements with two
       mask patterns, skipped on types without a mask)
   * - R11
     - A fail FIFO of about ten entries loses two records with every read
       failing at latency 3 while the log is full.
     - minor
     - Depth derived from the stage list (doc/diag.rst); an assertion checks
       for overflow.
     - assertion ``a_no_overflow`` of ``cmb_fail_fifo_checker`` in every
       top-level test;
       ``top_*_diag_lat3_full`` (every read failing at latency 3 while the log
       is full, records against the model)
   * - R12
     - A 64-bit record is too narrow for its fields.
     - minor
     - 96-bit records, read as three words.
     - ``top_one_log_path``, ``top_mix_log_path`` (record fields against the
       model)
   * - R13
     - The flop estimate of 350,000 is short of the real count.
     - minor
     - Estimate raised to about 500,000.
     - measured at 696,243 flops, over the raised estimate, in the chip
       synthesized whole (``make synth BUILD=chip``), of which the fail
       queues hold 153,776
   * - S1
     - One bad fuse in an image's length field hides every later image at
       power-up.
     - serious
     - After a failed check the marker search resumes at the next word; a
       burn appends after every programmed word and succeeds only if a
       power-up decode finds it.
     - ``top_*_fuse_errors`` (bad length bit before a good image, a retry
       after a verify mismatch); ``top_*_fuse_load`` (a LENGTH bit that did
       not blow, a damaged check word and a stray marker before good
       images); ``top_*_fuse_burn`` (a load that skips the short image)
   * - S2
     - A system reset that the TCK side never samples (TCK stopped, or a reset
       shorter than a TCK period) deadlocks JTAG access.
     - serious
     - The system side keeps its reset indication asserted until it has seen
       the request low.
     - ``access_reset_tck_stopped`` (a reset of half a ``clk`` cycle with
       TCK stopped and the request high); ``top_one_reset_handshake`` (a
       START answered with TCK stopped, then a system reset)
   * - S3
     - Fails still queued in a collar FIFO are logged with the session number
       of the re-test.
     - serious
     - The session is stored with each fail at capture.
     - ``top_*_diag_repair_sessions`` (records queued across a re-test keep
       their own session)
   * - S4
     - A retired spare looks unused to the next pass and to the fuse image.
     - serious
     - A retired bit per spare in the repair register and chain.
     - ``ra_smoke`` and ``ra_directed_all_vl`` (a retired spare is never
       allocated again); ``top_*_fuse_insert_retire`` (the retired spare row
       burnt, loaded, off at the repair port, and still spent when a later
       row fails) and ``top_*_fuse_insert_retire_column`` (the same for a
       spare column, up to the clean re-test);
       ``top_one_fuse_flow``
   * - S5
     - Back-to-back JTAG scans read a pending access as not done and lose the
       popped data.
     - serious
     - A pending status separate from done and dropped; a scan that captured
       pending starts nothing.
     - ``access_back_to_back``; ``top_one_diag_volume_jtag`` (back-to-back
       scans at 50 MHz that capture pending, every popped record against
       the model)
   * - S6
     - The reset synchronizer on TRST makes the TAP miss the first two TCK
       edges after release.
     - serious
     - TRST resets the TAP controller directly and asynchronously, recorded
       as a reset-crossing exception.
     - ``access_trst_shift_ir``

ROM signature test
------------------

The plan's ROM signature test was reviewed in the same way before its design
work, with the requirements, the plan and the released specification. Rows L2
to L5 are its findings. Row L1 belongs to the two-port inter-port test, and
the paired-read bit of row L5 is covered in that section below.

.. list-table:: Findings on the ROM signature test
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L2
     - A RAM program with March C- and one up(r) signature element on a build
       with a ROM gives a signature that differs from the golden of the
       built-in ROM program, so a good ROM fails, logs a record and is marked
       unrepairable. A program of delays only launches a ROM that reads
       nothing and fails on the seed.
     - medium
     - A golden-applies bit on the launch, set only under the built-in ROM
       program. A memory is launched only when its type takes part in a march
       element, and the budget check counts only those memories.
     - ``top_rom_ctl_mixed`` (March C- and signature elements in one user
       program: no verdict, no record, the signature as the model computes);
       ``top_rom_ctl_delays`` (nothing launched, DONE, PASS, SESSIONS 0);
       ``top_rom_ctl_budget`` (enabled ROMs under March C- at a budget below a
       ROM's weight are not launched and START is not refused, while the ROM
       program at that budget gives BUDGET_ERR); ``sched_rom_rom`` and
       ``sched_rom_all`` in the scheduler testbench
   * - L3
     - ABORT at read 5,000 of 16,384 of the ROM program: the ROM collar sees
       its pass end, compares a partial signature with the golden, sets FAIL
       and queues a record.
     - medium
     - The ROM collar latches the abort and gives no verdict and no record for
       an aborted pass. The signature stays readable.
     - ``top_rom_ctl_abort`` (ABORT swept across a ROM pass, then a full run
       that passes)
   * - L4
     - An 80-bit ROM folded to 32 bits before compression: content {16'h0, x,
       x} folds every word to 0, so decoder and previous-address faults leave
       the signature unchanged, and two flipped bits at one position of two
       slices cancel. The fault simulator ran only on ROMs narrower than 32
       bits.
     - medium
     - The signature register is as wide as the word, with a primitive
       polynomial of that degree per width, compared in full. The fault
       simulator also runs on a ROM type wider than 32 bits.
     - ``make model-test`` (every modeled ROM fault on ra, 24 bits, and rb,
       40 bits); ``top_rom_faults_*`` (decoder and previous-address faults
       on the 80-bit lrom among them)
   * - L5
     - Storing the signature difference in free record bits widens the fail
       entry of every collar by up to 25 bits, about 58,000 flops on a chip
       build with no ROM.
     - minor
     - The signature record is marked by element index 63 and carries 32 bits
       of the difference in its address and syndrome fields, so the stored
       entry keeps its width.
     - ``top_rom_faults_first`` and ``top_rom_faults_full`` (each record
       against the model's); the ROM test left the fail entry unchanged in
       ``cmb_pkg``, and the chip build in parts had 585,766 flops against
       584,338 before it (``make synth-split BUILD=chip`` on that tree)

Two-port inter-port test
------------------------

Row L1 of the same review concerns the two-port inter-port test, and row L5
also covers the one bit that its paired reads add to the stored fail entry.

.. list-table:: Findings on the two-port inter-port test
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - Chip table, the inter-port program, budget 16: a batch of four fifos
       is charged 16, but in a paired element each fifo reads and writes in
       the same cycle, about twice the activity its weight stands for, so the
       batch draws about 32 units while the budget proof still passes.
     - serious
     - A paired weight per two-port type. The scheduler's pass at START flags
       the two-port types that take part in a paired element with a write and
       charges their paired weight in the budget check, at launch, in the
       budget assertion and proof, and in the model's bound.
     - ``sched_pair_weights`` and ``sched_pair_all`` (charged weights at
       every launch, a budget filled exactly by paired weights, BUDGET_ERR
       one below a paired weight); ``top_pair_budget_exact`` and
       ``top_pair_budget_short`` (select 11 at budgets 8, 4 and 3 with the
       running charged weight checked every cycle, and BUDGET_ERR at 7 while
       March C- starts); the budget proofs of ``make formal``
       (``budget_g2_c2``, ``budget_g1_c4``) with tc, a two-port type, in
       both tables
   * - L5
     - The paired-read bit widens the fail entry of every collar.
     - minor
     - Only the one bit is added to the stored entry, and the paired read's
       record reuses the address and op index fields for the neighbour and
       the write.
     - ``top_pair_faults_full`` and ``top_pair_faults_first`` (every record
       against the model's, paired bit, neighbour address and op index of
       the write included); ``make synth BUILD=chip`` for the flop count
       (the fail queues hold 153,776 flops, 654 to 898 per collar)

Transparent in-field test
-------------------------

The plan's sections on the transparent in-field test and ECC-aware testing
were reviewed before design work by one reviewer who had no part in them, with
the requirements, the plan and the released specification. Rows T1 to T10
concern the transparent test. Where a row also names ECC classes or ECC_LOG,
the ECC tests on ``tb_ecc`` cover that part.

.. list-table:: Findings on the transparent in-field test
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - PERIOD set, a run ends with FAIL and DONE 10 cycles before the next
       expiry. If the timer started a run as START does, it would clear the
       results and the log before the interrupt handler read them, and a
       passing next run would hide the fail.
     - serious
     - The timer starts a run only while nothing runs, IRQ_STATUS.DONE and
       ERROR are clear and the log is empty. Any other expiry, and one in the
       cycle of a CTRL command, is an overrun.
     - ``top_tran_timer_errors`` (an expiry 10 cycles after a failing run's
       DONE, before and after the host clears DONE and ERROR, records left
       in the log, a START in the expiry cycle), ``top_tran_timer_runs``
       (runs back to back); ``access_regs_timer_overruns`` and
       ``access_regs_timer_collide`` (each overrun condition, and commands
       one cycle before, in and after the expiry)
   * - T2
     - Full-log mode, transparent March LR, a stuck bit: the verify read fails
       at every word and the log fills. Finishing the element after ABORT
       would mean thousands of failing reads against a full log and a
       12-entry queue, and PAUSE then ABORT would deadlock, since ABORT is
       itself a hold.
     - serious
     - ABORT finishes only the current word, then one restore pass reads
       under the passed polarity below the stop step and the unreached one
       from it on, and writes D. From the ABORT no hold applies, ABORT is
       not a hold and nothing is logged. FAIL and the column fails still
       set.
     - ``top_tran_abort_full_cm`` and ``top_tran_abort_full_lr`` (ABORT under
       a full log with every verify read failing, with and without PAUSE,
       content restored and DONE); ``top_tran_abort_cm`` and
       ``top_tran_abort_lr`` (ABORT swept over selects 12 and 13, after PAUSE
       among them)
   * - T3
     - The program check's rules would pass a final element that runs on no
       type and leaves a spad at not c with PASS, and an element whose first
       read names D after an element that left not D, so the memory would
       end inverted.
     - serious
     - Transparent programs are solid-background march tests without their
       initializing write. The check carries one polarity bit, refuses a
       first read that differs from it and requires the program to end at D.
     - ``top_tran_refused`` (21 refused forms, nothing launched, content
       unchanged), ``sched_one_transparent``, ``sched_mix_transparent`` and
       ``sched_pair_transparent``; ``top_tran_cm_clean`` and
       ``top_tran_lr_clean`` (every memory holds its start content after
       selects 12 and 13)
   * - T4
     - A transparent signature record cannot use the ROM's element-63 marker,
       because it must name its element, so it would read as an ordinary
       fail at op 0, and with ECC_LOG set its difference bits would read as
       codeword syndromes.
     - medium
     - The record sets PAIRED as its marker, which no transparent read can
       set because paired elements are refused in transparent mode.
     - ``top_tran_cm_faults_first``, ``top_tran_cm_faults_full``,
       ``top_tran_lr_faults_first`` and ``top_tran_lr_faults_full`` (every
       record against the model's, signature records included);
       ``collar_tran`` and ``collar_tran_th``; ``top_ecc_run_tran`` (select
       12 with ECC_LOG set and again clear from the same content: signature
       records whole and in the same place, read records differing only in
       the syndrome field) and ``top_ecc_run_abort``
   * - T5
     - MODE = INFIELD only with transparent March C- selected: the SRAMs
       would sit out the signature elements, read live data against 0 and
       destroy the content with their writes.
     - medium
     - A built-in transparent program without TRANSPARENT is refused with a
       mode error.
     - ``top_tran_refused`` (each mode combination, nothing launched),
       ``sched_one_transparent``
   * - T6
     - INFIELD with repair: the request would fall after pass 1 and rise for
       the re-test while the functional side still held its grant. A grant
       already high before the request would lose the first functional
       access after it.
     - medium
     - Four-phase handshake: the request rises only after the grant is seen
       low, the macro is taken on a rising grant, REPAIR_MODE with INFIELD
       is refused, and a checker asserts the protocol.
     - ``top_tran_grants`` (late, missing, dropped and stale grants) and
       ``top_tran_grant_abort``, with the protocol checker
       (``cmb_grant_checker``) on in every INFIELD test; ``collar_grant``;
       ``top_tran_refused`` (REPAIR_MODE with INFIELD)
   * - T7
     - up(r D, w not D); delay; up(r not D, w D): an ABORT in the delay finds
       no element in progress and would release the memory holding not c.
     - medium
     - After a completed element or in a delay, the restore pass reads every
       word under the current polarity and writes D.
     - ``top_tran_abort_delay`` (ABORT in the delay, after PAUSE in the
       delay, and in the last element)
   * - T8
     - A transparent March C- with first reads only makes no exact compare,
       so a stuck bit gives FAIL and signature records but no address and no
       column fails.
     - medium
     - The built-in transparent March C- adds a verify read to each writing
       element (2 + 13 ops and four gaps per word).
     - ``top_tran_stuck_addresses`` (records with addresses and column fails
       against the model); ``top_ecc_run_tran`` (stuck words giving CE, DUE,
       miscorrected and undetected codewords on ea, eb, spad and fifo: each
       read record names its word and a verify read and carries the classes
       of the word's stuck bits, and RESULT_ECC matches the model and our own
       count)
   * - T9
     - A shorter memory joining a longer memory's batch with a larger G would
       raise the batch's G and stretch its test by a fifth.
     - medium
     - A batch holds memories of one type, so it has one G, and the START
       pass counts each type at its own G.
     - ``top_tran_mixed`` (latencies 1, 2 and 3 in one group against the
       model's per-type cycles, and at budgets 1 and 2),
       ``sched_mix_transparent``
   * - T10
     - A functional side that never grants: every memory would report
       GRANT_TIMEOUT with TESTED clear while STATUS still showed DONE and
       PASS, and GRANT_LOST would show only after reading every result.
     - medium
     - Either event sets GRANT_ERR in ERROR with the interrupt, clears PASS
       and counts in GRANT_ERRS.
     - ``top_tran_grants`` (ERROR, PASS, GRANT_ERRS and the results),
       ``top_tran_timer_errors``, ``access_regs_grant_errs`` and
       ``access_regs_results_grant``

Word-oriented transparent programs and the TCAM test
----------------------------------------------------

The plan's paragraph on word-oriented transparent programs and its section on
the TCAM test were reviewed in the same way before their design work, with
the requirements and the plan. Rows W1 to W4 are the findings. The TCAM test
is not part of this tree, so rows W2 and W3 have no test yet.

.. list-table:: Findings on word-oriented transparent programs and the TCAM test
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Select 14 on a spad (eight loop levels) and a buf (seven, the same G),
       ABORT in iteration 8 at step 100. The buf sat that iteration out and
       holds c XOR b7 in every word. A restore that took its pattern from the
       context would read the buf's words 0 to 99 under b8 and write back c
       XOR b7 XOR b8, or leave them, so a good buf would keep corrupted live
       data.
     - serious
     - Each collar works out its own restore pattern from the stop step, the
       element and its own level count. A collar that sat the element or the
       iteration out restores under what its last element left, and each
       collar decides for itself whether it needs a restore pass.
     - ``top_tran_restore_levels`` (ABORT in tf's last iteration, a level
       that tg does not have, with tg standing in its own last iteration or
       in a down element, every content checked) and
       ``top_tran_restore_classes`` (memories that sat elements out restore
       under the level they left, or take no part). A batch holds memories
       of one type, so the two level counts meet across batches of one
       group, not within one batch
   * - W2
     - The 1,024 x 64 TCAM with read latency 2 and search latency 3 under
       up(search D, r D): a search and the read after it return in the same
       cycle, so one result is lost or the fail queue takes two entries at
       once. With the latencies the other way round the records come out of
       order, and first-fail logs the later op.
     - serious
     - The collar delays the shorter result path so that both return at the
       larger latency. The descriptor's delay, the queue depth and the hold
       latency follow from it, and an assertion allows one result per collar
       and cycle.
     - not built yet
   * - W3
     - up(w 0 cared); up(r 0, w 1); up(search D): the march element leaves
       every entry 1 cared while the collar still expects 0 cared, so a good
       TCAM fails at all 1,024 entries. A checkerboard element leaves entries
       that no pattern describes, and a search before any TCAM write finds
       entries of unknown content.
     - medium
     - The expected old pattern is the program's last TCAM write, defined
       only after a completed TCAM element with a write and no ordinary
       writing element since. The program check refuses a search or a TCAM
       element read while it is undefined.
     - not built yet
   * - W4
     - The plan asked every transparent program to detect every fault its
       original detects, aliasing aside. Solid-data transparent programs lose
       content-dependent couplings within a word (two bits holding 0 and 1
       never show 00 or 11), so a check by that rule fails on every run with
       intra-word faults.
     - medium
     - The rule is set per program. Solid-data programs must match their
       originals on single-cell and inter-word faults from every content,
       and their losses within a word are counted and printed. The
       word-oriented program must match its original on its own intra-word
       classes. The verify reads were placed again where the first placement
       lost inter-word disturb couplings.
     - ``make model-test`` (the transparent fault simulator holds selects 12
       to 14 to these rules on tf, tg and th from three contents and prints
       each lost case); ``top_tran_word_faults_gonogo``,
       ``top_tran_word_faults_first`` and ``top_tran_word_faults_full``
       (select 14 with uCFst, rCFst, stuck-at and transition faults against
       the model)
