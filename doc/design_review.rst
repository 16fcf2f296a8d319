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
     - scheduler testbench budget sweep (``sched_*`` tests); top-level
       scheduling figure (``top_mix_schedule``)
   * - R2
     - A loop over B iterations sized by the widest memory runs every
       iteration at the deepest memory's depth (3.5 times the longest memory
       under the cCFst conversion).
     - serious
     - Barrier per element pass at the deepest collar that takes part; the
       scheduler computes each type's cycles for the loaded program.
     - group checker barrier assertion; ``top_mix_efficiency``
   * - R3
     - START in the first cycle after reset runs while the fuse load is still
       writing repairs.
     - serious
     - START, BURN and repair-register writes refused with NOT_READY until
       repair-ready.
     - ``top_one_start_after_reset``
   * - R4
     - Rewriting the full fuse image at every insertion overflows the array.
     - serious
     - Delta images, merged in order at power-up, 8,192-bit array.
     - ``top_one_fuse_path`` (two images merged), ``top_one_fuse_errors``
       (three burns, a burn that does not fit); the chip's largest image is
       184 of 256 words (doc/interface.rst)
   * - R5
     - A toggle handshake in the JTAG bridge replays or invents an access
       after TRST or system reset.
     - serious
     - Four-phase level handshake with each side aware of the other's reset.
     - ``access_sys_reset_*``, ``access_trst_*``, ``access_tlr_*``; ``top_one_reset_system``, ``top_one_reset_trst``
   * - R6
     - Descending with complement defined as 1535, 0, 1534, 1 misses a CFid
       for aggressor 1 and victim 1535.
     - serious
     - Descending is the exact reverse of ascending in every mode.
     - address-generator proof (``make formal``) and testbench; ``top_mix_descending``
   * - R7
     - A faulty spare row with no rule for covering it by a column leaves a
       repairable memory unrepaired.
     - serious
     - A fail under a live spare is a new fail, covered by each sub-analyzer's
       next kind.
     - ``ra_smoke``, ``ra_directed_*`` (a live spare row failing at one IO is
       covered by a spare column); ``top_*_repair_cases`` (a faulty spare row
       repaired by a column at the top level)
   * - R8
     - Must-repair counting covered bits kills every sub-analyzer on a
       repairable map.
     - serious
     - Row must-repair counts uncovered bits only; no column rule.
     - ``ra_smoke`` and ``ra_directed_cache`` (the cache map of this finding,
       repaired by columns 10 and 20); ``ra_random_*`` against
       the model's repairability search
   * - R9
     - Global repair passes make one repaired memory wait for the longest
       pass.
     - serious
     - Per-memory passes with soft repair and re-test.
     - ``sched_chip_repair_r9`` (1.001 of the bound), ``top_mix_repair_schedule``
       (1.004)
   * - R10
     - A cache beside a spad in the word test runs levels it does not have and
       fails on every word.
     - serious
     - The descriptor carries loop mode and count, intra-word class and mask
       pattern; each collar decides locally.
     - ``top_one_user_program``; ``top_*_word_programs`` (every ROM program,
       the March LR word test included, op by op on widths 4 to 256)
   * - R11
     - A fail FIFO of about ten entries loses two records with every read
       failing at latency 3 while the log is full.
     - minor
     - Depth derived from the stage list (doc/diag.rst); an assertion checks
       for overflow.
     - assertion ``a_no_overflow`` in every top-level test;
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
     - measured at 583,024 flops, over the raised estimate, in the chip
       synthesized in parts (``make synth-split BUILD=chip``, syn/README.rst);
       the fail queues hold 137,408 of them. The whole build
       (``make synth BUILD=chip``) has not finished a run.
   * - S1
     - One bad fuse in an image's length field hides every later image at
       power-up.
     - serious
     - After a failed check the marker search resumes at the next word; a
       burn appends after every programmed word and succeeds only if a
       power-up decode finds it.
     - ``top_one_fuse_errors`` (bad length bit before a good image, a retry
       after a verify mismatch)
   * - S2
     - A system reset that the TCK side never samples (TCK stopped, or a reset
       shorter than a TCK period) deadlocks JTAG access.
     - serious
     - The system side keeps its reset indication asserted until it has seen
       the request low.
     - ``access_reset_tck_stopped``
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
     - ``ra_smoke`` (a retired spare is never allocated again);
       ``top_one_fuse_burn`` and ``top_one_fuse_flow`` (a retired spare burnt and
       loaded again)
   * - S5
     - Back-to-back JTAG scans read a pending access as not done and lose the
       popped data.
     - serious
     - A pending status separate from done and dropped; a scan that captured
       pending starts nothing.
     - ``access_back_to_back``
   * - S6
     - The reset synchronizer on TRST makes the TAP miss the first two TCK
       edges after release.
     - serious
     - TRST resets the TAP controller directly and asynchronously, recorded
       as a reset-crossing exception.
     - ``access_trst_shift_ir``
