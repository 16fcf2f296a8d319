Top-level verification
======================

The top-level testbench drives ``cmb_top`` only through its ports, the way a
chip would: APB and JTAG on the host side, a behavioral SRAM macro on every
memory bus, and idle or random traffic on the functional side. Expected values
come from the C reference model (``doc/model.rst``) over DPI-C, or straight
from the interface specification. Nothing is taken from the RTL.

The same testbench runs on every build. ``dv/tb/tb_one.f`` builds it
around the ``tb_one`` table (one group of four test types: latency 1 and 3,
a 1R1W type, a depth of 40) and ``dv/tb/tb_mix.f`` around ``tb_mix`` (two
groups with the 1,536-word buf, the 256x256 rf and the 2,048x72 fifo beside
small types). ``dv/tb/tb_deep.f`` holds one group with one spad (4,096 x 144)
and one cache (8,192 x 64) collar, the two deepest chip types.
``dv/tb/tb_quad.f`` builds it around ``tb_quad``, four groups of two collars
with one test type in each group (ta, tb, tc, td). We need it for the
walker's launch into a context that still fetches its first element. After
the START check the program store serves the groups in turn, and it takes
four groups or more for the last prefetches to land at or after the first
launch. ``dv/tb/tb_rom.f`` builds it around ``tb_rom``, two groups with
both full-size ROM types (brom and lrom), the small ROM types ra (twice) and
rb, and the test SRAM types ta to td. ``dv/tb/tb_tran.f`` builds it around
``tb_tran`` for the transparent tests: two groups with the transparent-capable
test types tf (twice), tg (twice) and th, the ROM ra and the plain types ta and
td. Its ROM content and golden come from ``dv/bin/gen_rom`` as for tb_rom.
``dv/tb/tb_chip.f`` holds the whole chip table (8 groups of 24
collars). Each list pulls in the build's RTL list, the bound checkers of
``dv/checkers``, the testbench and the model sources. The chip build takes up to about 8 GB in the
four-state simulator and runs only in ``make chip-sim``, outside CI.

The checkers and testbenches take the address scramble, the paired-read
neighbour and the ROM signature step from one package, ``cmb_dv_pkg`` in
``dv/checkers``. The signature step takes its polynomial as an argument. The
op monitor passes the one in ``cmb_pkg``, and the ROM control tests pass their
own copy of the specification's table, so a wrong tap in ``cmb_pkg`` still
shows up there.

Structure
---------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/tb_top.sv``
     - clocks (425 MHz ``clk``, TCK from the JTAG driver), the DUT, one macro
       model and one op monitor per memory, functional traffic, the eFuse
       model, per-cycle checks and the watchdog
   * - ``dv/tb/tests/cmb_tb_tests.svh``
     - the dispatch by ``+TEST=name``, including one file per feature area
   * - ``dv/tb/tests/cmb_tb_host.svh``
     - host access, program builders, model set-up and result checks
   * - ``dv/tb/tests/cmb_tb_tests_*.svh``
     - the test bodies of one feature area each (march runs, control and
       resets, performance figures, the diagnosis log with its drain and
       record checks in ``_diag`` and its meeting with delays, commands,
       resets and re-tests in ``_diag_events``, fuses)
   * - ``dv/tb/cmb_tb_sram.sv``
     - macro model of one memory type, storage and faults in the model, and
       the start content, snapshot and content check of a transparent run
   * - ``dv/tb/cmb_tb_grant.sv``
     - functional side of one memory's request and grant handshake
   * - ``dv/tb/cmb_tb_efuse.sv``
     - eFuse array of 256 words: reads with two cycles of latency, program
       pulses checked for set-up, hold and width, bits that never blow, and
       hooks to preload and read words
   * - ``dv/tb/cmb_tb_op_monitor.sv``
     - compares each macro op with the model's op stream, in order
   * - ``dv/tb/cmb_tb_jtag.sv``
     - bit-level JTAG host with the REGACC protocol
   * - ``dv/tb/cmb_tb_apb.sv``
     - APB4 master with random idle cycles
   * - ``dv/tb/cmb_model_dpi_pkg.sv``
     - the model's DPI-C imports and fault kinds
   * - ``dv/tb/tests.list``
     - the registered tests

How a test runs
---------------

A test first loads the model: every memory of the build with its type, the
program (a ROM select, or the same 32 elements that the host will write into
the program RAM) and, for fault tests, a fault list per memory. The model then
predicts each memory's op stream, its fail flag and its column-fail vector.
The testbench clears the macro storage and arms the op monitors with the
predicted op count of every enabled memory (0 for the others).

The host then writes the program, PROG_SEL, MEM_EN, BUDGET and IRQ_EN, clears
IRQ_STATUS and ERROR, writes START and polls STATUS until DONE. All of this
goes through one host process, over APB or over JTAG as the test chooses.
At the end the test checks:

- STATUS: DONE set, BUSY and PAUSED clear, ABORTED as expected, PASS and FAIL
  from the model's fail flags;
- every monitor saw exactly its predicted op count (a prefix after ABORT);
- per memory through RESULT_SEL: TESTED, FAIL and the 256-bit column-fail
  vector against the model, SESSION below SESSIONS;
- the monitors' own view of the read data against the model, which checks
  the macro models and the prediction;
- GROUP_FAIL, CYCLES not shorter than the longest op span, IRQ_STATUS.DONE
  and the ``irq`` pin, and every memory back in functional mode.

Some monitors record the cycle of an event at the pins, such as a PERIOD or
CTRL write or the rise of ``irq``, at the same rising edge at which the
host's access returns to the test. The language leaves the order of the two
open. Verilator resumes the test first and the four-state simulator runs the
monitor first, so a test reads such a record at the following falling edge.

Macro model
~~~~~~~~~~~

Each macro model takes the memory's type from ``cmb_cfg_pkg``. A read whose
``rd_en`` is sampled at rising edge k returns data that is sampled at edge
k+L, L being the type's latency. The data is driven only for that one cycle.
In every other cycle the output is random, or unknown with ``+sram_x``, so a
collar that captures a cycle early or late sees wrong data. A read and a write
in the same cycle on a 1R1W macro read the old contents. The model reports a
single-port macro that sees both enables in one cycle, an unknown enable and
an address beyond the depth. It ignores ``wr_mask`` on types without a mask.
The macro model applies its repair port. Each spare row has its own storage
for every column select of the row it replaces, and each spare column has one
cell per main row and per spare row at every column select, so a cell under
both a spare row and a spare column is read from the spare column. Where two
enabled spares of one kind name one address, the higher-numbered one wins.
A test can make any spare cell stuck at 0 or 1 (``bad_spare_row``,
``bad_spare_col``). The faults of the model's list stay in the main array. An
access reaches only the spares for the bits that live spares serve, and the
main array cells under them are neither written nor read, so a coupling whose
aggressor has been replaced no longer fires. A test can also make one IO of
a whole spare row, or a whole spare column, read a fixed value, and spare
contents clear whenever a test clears the macro storage.

Per-cycle checks
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - op stream
     - in test mode every write matches the next predicted op in address,
       data (unused bits 0) and mask; every read matches in address, and its
       data at the latency is compared with the expected data
   * - unused bits
     - in every cycle with ``mem_test`` high the bits a memory does not use
       are 0, neither 1 nor unknown: ``mem_wr_data`` above the type's width,
       ``mem_wr_mask`` above its mask bytes (all of it without a write
       mask), both addresses above the bits its depth needs, and the repair
       port beyond its spares
   * - functional mode
     - with ``mem_test`` low every ``mem_*`` request equals its ``func_*``
       input, and ``func_rd_data`` equals ``mem_rd_data``
   * - one op per cycle
     - never a read and a write in one cycle in test mode, except a paired
       read beside a write on a two-port memory where the model's next op is
       that paired read, at another address; no op while a test holds the
       memories paused
   * - system reset
     - ``mem_test`` low from the second edge of reset, ``pready`` and
       ``repair_ready`` low
   * - power budget
     - the charged weights of the memories with ``mem_test`` high never
       exceed the BUDGET that the test wrote (a two-port type that the
       program pairs is charged its paired weight)
   * - known outputs
     - ``pready``, ``irq``, ``repair_ready``, ``tdo_en`` and every
       ``mem_test`` known after the first reset
   * - JTAG
     - ``tdo_en`` high in every shift bit, low in Run-Test/Idle and in TRST;
       bits 47:44 of REGACC captured as 0; an answer names the address of its
       own access
   * - request and grant
     - ``cmb_grant_checker``, bound into ``tb_top``: the request rises only
       after the grant was sampled low, ``mem_test`` rises only after request
       and grant were both high, the request stays high while the macro is
       taken and falls only with ``mem_test`` low, and stays low with INFIELD
       clear and from the second edge of a reset; on the functional side the
       grant rises only while the request is high and falls only after it
       has fallen, unless the test breaks these rules on purpose
   * - write gap
     - in a transparent run each op at the pins follows the previous op of
       its memory after exactly the idle cycles the model gives (the
       difference of ``cmb_model_op_cycle``, write gaps and retention delays),
       or at least as many where a full log or a queue threshold can hold the
       context
   * - watchdog
     - a test that has not ended after 3,000,000 cycles (or ``+WATCHDOG=N``)
       fails

The JTAG driver repeats a request scan that captured pending, then polls
with command none until its own answer is no longer pending, as the
specification describes. It can run TCK from 50 MHz down and leave random
gaps with TCK stopped between scans.

Tests
-----

Every test prints ``TEST PASSED`` or ``TEST FAILED`` and fails through
``$error`` as well. Names in the table drop the ``top_`` prefix and the build,
which ``tests.list`` adds (``top_one_march``, ``top_mix_march``). A suffix
``_vl`` runs the test in Verilator and ``_random`` in the four-state simulator
with ``cmb_top`` started from a random two-state state.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 12

   * - test
     - builds
     - what it checks
     - review
   * - ``registers``
     - one
     - reset values of every register, ID by APB and JTAG, IDCODE, BYPASS and
       an unused instruction, the first REGACC capture after TAP reset
       (not done), refused reads and writes (read-only, unknown address,
       strobe low), field widths, MEM_EN bits of absent memories, RESULT_SEL
       beyond the table, CMD_ERR for zero or two command bits, idle commands,
       BURN with nothing to burn, W1C registers, the load time of an empty
       eFuse array
     -
   * - ``mats``, ``march``
     - one, mix
     - MATS+ and March C- on every memory and then on a random subset,
       fault-free, with random functional traffic; every op matches the model
     - R2
   * - ``mats_faults``, ``march_faults``
     - one, mix
     - seven rounds of random faults, two kinds per memory per round, so that
       every fault model of the model reaches every memory; fail flags,
       column-fail vectors, STATUS and GROUP_FAIL against the model
     -
   * - ``user_program``
     - one, mix
     - a RAM program written by APB (``_jtag``: by JTAG, and started and read
       back by JTAG) with descending order, fast-row walking, complement,
       checkerboard and both stripes, masked writes and reads with two mask
       patterns, hammer counts 0 and 3, a retention delay and either order;
       then the same program with random faults, by APB in both variants,
       started again from the program and settings that stay in the
       registers, so that only START and the read-back go over the bus
     - R10
   * - ``delay_gap``
     - one, mix
     - a write pass, a retention delay and a read pass on each memory alone;
       the idle cycles between the passes at the pins equal
       ``delay_count << delay_shift``
     -
   * - ``descending``
     - one, mix
     - descending with complement in both walks, op by op; then March C- with
       complement on every element and idempotent coupling faults between
       addresses 1 and N-1 in both directions
     - R6
   * - ``abort``
     - one, mix
     - ABORT in the March C- element that the seed picks (element seed mod 6
       of the deepest memory, a quarter in), and ABORT after a PAUSE three
       elements on: each op stream a prefix of the model's, ABORTED and DONE,
       results as seen at the pins, memories in functional mode; then a full
       March C-
     -
   * - ``pause``
     - one, mix
     - three PAUSE and RESUME rounds, in March C- elements 0, 2 and 4 of the
       deepest memory (1, 3 and 5 for odd seeds): PAUSED within 5,000
       cycles, no op and no launch while paused, PAUSED clear after RESUME,
       and a RESUME right behind a PAUSE; the whole op stream in order
     -
   * - ``elements``
     - one
     - in each of the six elements of March C-: PAUSE, ABORT while paused,
       and then a system reset in a new run of the same element; March C- to
       the end afterwards
     -
   * - ``reset_system``
     - one, mix
     - system reset just after Update-DR of a JTAG write in mid-test, timed
       from a JTAG write measured before START to fall in March C- element
       seed mod 6 of the deepest memory where that memory is deep enough, and a
       JTAG write during reset: both not done and never run; memories in
       functional mode at once; APB and JTAG reads in the first cycle after
       reset; register reset values; a full test afterwards
     - R5
   * - ``reset_trst``
     - one
     - TRST with TCK stopped after a handed-over JTAG write, TRST right after
       Update-DR, and Test-Logic-Reset by TMS, all during a retention delay
       of 16,000 cycles (the sequence takes about 7,500, and the test fails
       if it ends before the sequence does); the write lands once, the first
       access after TRST works, the test stays in the delay and finishes with
       every op and result correct
     - R5
   * - ``start_after_reset``
     - one
     - START and BURN in the first cycle after system reset: refused with
       NOT_READY while the power-up load runs, with STATUS.FUSE_BUSY set;
       then a full test
     - R3
   * - ``errors``
     - one
     - each case of the program check (no END, reserved kind, order, index
       mode, intra-word class and count mode, sets 10 and 15, op counts 0 and
       9, loop end without begin, loop begin in a loop, END in a loop, fixed
       count 0): PROG_ERR, IRQ_STATUS.ERROR, no DONE, no session and no op,
       and the model agrees; BUDGET below the heaviest weight and 0 give
       BUDGET_ERR, a budget equal to it runs; START and every configuration
       write refused while busy, IRQ_EN and RESULT_SEL still served
     -
   * - ``jtag_slow``
     - one
     - MATS+ set up by JTAG at 50 MHz, then started, polled to DONE and
       memory 0's RESULT_STATUS selected and read by JTAG at 5 MHz with gaps
       up to 1 us while APB reads run back to back, then the other result
       windows read by JTAG at 50 MHz with gaps up to 300 ns. This replaced a
       set-up and read-back at 5 MHz and a second run, of March C- at 50 MHz,
       which took nine tenths of the simulated time and added no JTAG case of
       their own
     - R5
   * - ``fuse_path``
     - one, mix
     - power-up load of a preloaded image, soft repairs (a new row, a fused
       column retired, a new column) burned as a delta image compared word
       for word with the test's own encoder, reload of both images, then a
       BURN with nothing to burn
     - R4
   * - ``fuse_errors``
     - one, mix
     - a bad LENGTH bit before a good image (skipped, counted, IMAGE_ERR), a
       verify mismatch on a bit that does not blow (nothing written after
       it, BURN_ERR), the partial image skipped at the next load, a retry
       appended after it, and a burn that does not fit (NO_ROOM, no pulse)
     - S1, R4
   * - ``fuse_resets``
     - one
     - TRST in mid-burn (the burn ends GOOD with the expected words), a
       system reset in mid-burn (no pulse in reset, nothing written past the
       word in progress, the partial image counted bad at the next load only
       if its marker was complete, the soft repair lost), then a retry
       appended after the partial image and loaded
     -
   * - ``efficiency``
     - mix
     - the issue-efficiency figure (below)
     - R2
   * - ``word_programs``
     - one, mix
     - every ROM program (``+SELECTS=``, all nine by default) on every memory
       with random functional traffic, op by op against the model; the ops
       per word of each memory, counted at its pins, against the
       specification's table. On ``tb_mix`` select 8 runs apart as
       ``word_programs_ccfst``
     -
   * - ``word_organization``
     - one, mix
     - a RAM program with one element of each intra-word class, plain and
       inverted, whose ops per word differ by organization (6 adjacent, 8
       interleaved, 10 sub-array); then selects 4, 6 and 9, which use classes
       1 and 2 and the invert bit, with their ops per word
     -
   * - ``word_faults``
     - one, mix
     - per ROM program and round, one fault per memory drawn from the model's
       intra-word fault list (``cmb_model_word_fault``) of a class that the
       program targets on that type, and a second one of any class in another
       word; fail flags and column-fail vectors against the model, and every
       memory must fail in the model
     -
   * - ``word_classes``
     - one
     - one round of select 4 for each intra-word class it targets, so that
       every class of the March LR word test is placed at least once. A
       memory whose organization the round's class does not target takes
       the first class of its own
     -
   * - ``word_efficiency``
     - one, mix, deep
     - the word-oriented issue-efficiency figures (below). On ``tb_deep``
       selects 1 to 4 run as ``word_efficiency``, selects 5, 6, 7 and 9 as
       ``word_efficiency_cfst``, and select 8 (4.6 million cycles) in ``make
       chip-sim-deep``
     -
   * - ``schedule``
     - mix
     - the scheduling figure at budgets 10, 17 and 65,535 (``_tight``: 6 and
       8), with the power-budget check on every cycle
     - R1
   * - ``repair_random``
     - one, mix
     - three rounds of random stuck-at faults and forced rows on every
       memory, with a stuck cell in a spare row and in a spare column, in
       repair mode with MAX_PASSES 3; then a second START from the soft
       repairs
     -
   * - ``repair_cases``
     - one, mix
     - on ta: two word lines take both spare rows and the spare row holding
       one of them is stuck at IO 9, so the re-test fails there and a spare
       column on IO 9 repairs it in three passes; the same map with
       MAX_PASSES 2 and 0; a must-repair row with a column over three rows;
       three forced rows that exhaust the spares; ABORT, TRST and system
       reset in the middle of the re-test, each failing if the re-test never
       opens
     - R7
   * - ``repair_schedule``
     - mix
     - the buf needs one soft repair while the other memories run once, with
       budget for everything; CYCLES must stay within 15% of the longest
       memory counted with its passes (two buf passes, 30,720 ops, against
       the fifo's 20,480). Re-testing only after every first pass would take
       about 35,840 cycles, 1.17 times that bound
     - R9
   * - ``diag_volume_apb``
     - one, mix
     - a user program whose loop reads mostly the inverse of what was
       written, with stuck-at faults, in full-log mode on every memory:
       records drained over APB while the test runs, CONTINUE after each
       fill, and at the first fill a CONTINUE with records pending, which
       must leave the engine held; the diagnosis figure (below)
     - R12
   * - ``diag_volume_jtag``
     - one
     - the same on memory 0, drained over JTAG with back-to-back scans at
       50 MHz, so that every access captures pending once and is sent again
       (``_10k``: 23 iterations with 4 idle TCK between scans, the figure
       through JTAG)
     - R12
   * - ``diag_same_cycle``
     - one, mix
     - every memory failing nearly every read: latency-1 and latency-3
       collars fail in the same cycles (counted, must be above 0)
     - R12
   * - ``diag_lat3_full``
     - one, mix
     - every read failing on the latency-3 memories, alone and beside memory
       0, with the host leaving the log full until the first fill
     - R11, R12
   * - ``diag_last_read``
     - one, mix
     - stuck-at cells on the last k addresses of an element, k = 31, 32 and
       33, on each memory of 40 words or more alone: the element's last read
       fills the log, comes just before the fill, or waits in its collar
       queue
     - R12
   * - ``diag_faults``
     - one, mix
     - ten rounds of sampled faults of every model under March C-, each run
       in first-fail and in full-log mode, then go/no-go and the reserved
       mode (no records)
     - R12
   * - ``diag_delay``
     - one
     - PAUSE in a retention delay (PAUSED only once the delay has run out),
       TRST in a delay right after a LOG_POP went out by JTAG (the pop
       happens once), and a log that fills on the last read before a delay
       and stays full past the delay's end
     - R12
   * - ``diag_full_events``
     - one
     - LOG_FULL meeting PAUSE (CONTINUE drops only the log hold), ABORT
       (DONE at once, records a prefix of the model's, one per failing read
       at the pins), START (log cleared, IRQ_STATUS kept), the end of the
       test, TRST (hold kept, drained and continued by JTAG) and system
       reset (log, LOG_FULL and IRQ_STATUS cleared)
     - R12
   * - ``diag_repair_sessions``
     - one, mix
     - repair mode with stuck-at cells on one IO of the last 36 addresses
       read, so that a pass ends just after the log fills: the re-test
       launches while the pass's last fails are still queued, and each
       pass's records are the model's under that pass's own session, with
       sessions rising from pass to pass; one spare column covers the cells,
       so the re-test is clean and the memory ends REPAIRED; then the same in
       first-fail mode
     - R12
   * - ``diag_repair_retest``
     - one, mix
     - repair mode on tb alone under March C-: IO 3 stuck in three rows
       takes the spare column, whose cell at row 9 is stuck, so the first
       re-test fails and a spare row repairs it in the third pass; passes,
       flags, sessions, the repair register and every pass's records against
       the model's repair-pass prediction, in full-log and first-fail mode,
       and with MAX_PASSES = 2 (UNREPAIRABLE after the failing re-test)
     - R12
   * - ``repair_spare_faults``
     - one
     - repair mode on tb alone, each START beginning from the spares the one
       before left: an idempotent coupling and then a wrong-cell decoder
       fault whose aggressor or faulty address lies under a live spare row,
       and after a new power-up a write disturb coupling inside one word
       whose aggressor bit lies under the live spare column; a stuck word
       elsewhere brings a re-test each time. The model must predict the
       coupling and decoder faults silent, and every result, the repair
       register, SESSIONS and every record of both passes must match it
     - R7
   * - ``repair_three``
     - mix
     - buf, tb and ta (two groups) in repair passes at once under
       "⇑(w0) ⇓(r0)": tb through three passes with a faulty spare column
       cell, ta and buf through two, so that the re-tests of tb and ta run
       during buf's first pass; the sessions of every pass come from the
       model's launch order, and results, repair registers, SESSIONS and
       every record must match
     - R9
   * - ``context_hold``
     - one
     - tb and tc fail every read of a four-op element in full-log mode, so
       the collector falls behind and their queue thresholds hold their own
       contexts, while ta and td do not fail. The group's hold checker
       (``a_others_issue``) asserts that a context whose own sources are low
       issues an op in every cycle of a pass while another context holds on
       its threshold, and the test counts the cycles in which ta's macro took
       an op beside a threshold of tb or tc (at least 8); records against the
       model
     -
   * - ``log_path``
     - one, mix
     - March C- with random stuck cells in full-log mode through APB (the
       log fills and is continued), in first-fail mode with the records
       taken through JTAG (set-up and result windows by APB) and in go/no-go
       mode, MATS+ with every read of the last group failing, and
       the March LR word test in full-log mode: every record of every memory
       against the model field by field, the session against the model's
       launch order, and SESSIONS
     - R12
   * - ``log_hosts``
     - one, mix
     - every memory below 512 words reads the inverse of what it wrote,
       looped to about 2,000 records in full-log mode, while APB and JTAG
       drain the log at once, APB pausing now and then before a record or
       inside one; every record the model predicts must be taken whole by
       exactly one accepted pop, the words a host read before a refused pop
       must be a record the other host took, both hosts must take records
       and both must see a pop refused, and ERROR stays 0
     - R12
   * - ``reset_handshake``
     - one
     - a JTAG START whose request is still crossing when system reset
       falls (1 ns after the TCK edge that hands it over), and a START
       answered with TCK stopped, then system reset in the running test:
       not done, no op, no session and no error after the load, so it never
       runs again. Then a JTAG write crossing, and one answered with TCK
       stopped, each before TRST and before Test-Logic-Reset by TMS: the
       write lands once, an APB write after it is never overwritten by a
       second run, and the first access after the reset works. A full March
       C- at the end
     - R5, S2
   * - ``descending_cfid``
     - mix
     - a complement March C- on every memory with four idempotent couplings
       (rising and falling aggressor, victim forced to 0 and to 1) on bits 0
       to 3 between the addresses of walk steps 1 and 2, then with the roles
       swapped: the model's column-fail vector must show exactly bits 0 to
       3 and the RTL must match it. Beforehand the model's ascending walk is
       checked against the walk index of the specification and both
       descending elements against its exact reverse
     - R6
   * - ``loop_widths``
     - mix
     - a RAM program of ⇕(wD), a loop counted by ceil(log2 B) of ⇑(rP, wD)
       over the uCFdst levels, and ⇓(rD) on each memory's last level, on
       every memory at once with budget for all: op by op against the model,
       N(2 ceil(log2 B) + 2) ops per memory, no idle cycle between the first
       and last op of a memory of 256 words or more, and CYCLES within 15%
       of the model's bound (``FIGURE levels``)
     - R2, R10
   * - ``word_levels``
     - deep
     - the program of ``loop_widths`` on spad (8 levels) and cache (6
       levels) at once, with the same checks. With ``+SELECTS=`` it runs
       those ROM programs instead and checks the ops per word against the
       specification's table. Select 4, the March LR word test itself, took
       475,192 cycles for the cache's 475,136 ops and passed, but at 33 to
       44 CPU seconds in the runs here it is run by hand (``tools/sim -F dv/tb/tb_deep.f
       --top tb_top --seed 1 +TEST=word_levels +SELECTS=4``) and not in CI
     - R10
   * - ``closure_fuse``
     - one
     - a power-up load past four invalid images (LENGTH 0, LENGTH ending
       before an action bit, a reserved action, a wrong check word) and one
       valid image: repair ports, FUSE_STATUS and ERROR.IMAGE_ERR. Then a
       BURN with FUSE_PULSE 0 whose payload is exactly 32 bits, during
       which a FUSE_PULSE write is refused: every word of the array, pulses
       of one cycle long enough, GOOD, and both images after the next load.
       Then a BURN whose marker lands on the check word of an invalid image
       just before it (a payload searched for in the test), which makes
       that image valid: NOT_FOUND, ERROR.BURN_ERR, and one image at the
       next load. Last, an array with the marker in every word: BAD_IMAGES
       saturates at 255 and NEXT_WORD is 256
     -
   * - ``closure_program``
     - one
     - RAM programs against the model: a loop of two on element 0 with END
       carrying loop begin, 31 march elements with END in element 31, then
       three retention delays of the largest
       length (longer than the cycle counter) aborted in the first delay,
       then 24 one-cycle delays aborted at twelve successive cycles
     -
   * - ``closure_delay_mark``
     - one
     - a delay element with loop begin and count 3 ahead of a march loop of
       two: the delay's mark must be ignored, so the march element runs
       twice, op by op against the model
     -
   * - ``closure_first_fetch``
     - quad
     - a three-element march on every memory, then each group alone in the
       program store's turn, starting with the group after the last one
       served, all against the model. The first launch of each lone
       session meets a context whose first element is still being fetched
       (``cmb_seq_walker.sv`` lines 276 and 279)
     -
   * - ``collide_hosts``
     - one
     - an APB and a JTAG write to IRQ_EN, the APB call swept over nine edges
       around the cycle in which both reach the register block (found from
       each master's lone write latency, seen at ``irq``): the later write
       stays and in one cycle the APB write goes first. Then two APB writes
       back to back with the JTAG write arriving from the cycle of the second
       to the cycle of the first: the JTAG write lands between them
     -
   * - ``collide_w1c``
     - one
     - clearing writes to IRQ_STATUS.DONE, IRQ_STATUS.ERROR, ERROR.PROG_ERR
       and IRQ_STATUS.LOG_FULL landing from three cycles before to three
       after the event that sets the bit: the event wins in its own cycle.
       Reads of IRQ_STATUS, STATUS and ERROR over the same cycles: each
       shows the event from its own cycle on, and STATUS shows BUSY or DONE,
       never both
     -
   * - ``collide_end``
     - one
     - ABORT and PAUSE landing from 40 cycles before DONE of a 128-op run to
       3 after it: ABORT while busy aborts, after DONE does nothing, PASS is
       never set with ABORTED, a PAUSE landing more than six cycles before
       the last op reaches the pins pauses, DONE rises once; then ABORT
       landing 7 to 19 edges behind PAUSE aborts. An ABORT whose access
       lands in the last cycle of the run, while BUSY still reads 1, must
       abort too
     -
   * - ``collide_commands``
     - one
     - in one long run: RESULT_SEL of a running memory (TESTED, one pass, no
       fail); PAUSE by JTAG against RESUME by APB and the reverse, over seven
       edges around the tie, where the later command decides and APB goes
       first in one cycle; RESUME 0 to 20 edges behind the earliest APB
       access after PAUSE always resumes; the whole op stream against the
       model
     -
   * - ``collide_restart``
     - one
     - START landing from five cycles before to three after DONE of an ABORT
       drain: refused with no ERROR bit while busy, afterwards accepted and
       run to the end against the model
     -
   * - ``collide_program``
     - one
     - a JTAG write that turns program RAM element 1 into END against an APB
       START over seven edges around the tie: the write is refused when START
       goes first, one cycle included, and the run has one element or two
       to match; a write and START back to back by APB; PROG_RAM writes
       landing around DONE, refused while busy
     -
   * - ``collide_repair``
     - one
     - repair mode on ta with one stuck word: ABORT landing from 40 cycles
       before the last op of pass 1 to past the re-test's first op. The pass
       is dropped or its soft repair kept, never REPAIRED or UNREPAIRABLE, a
       re-test is launched only with the soft repair, an ABORT 20 cycles
       before the last op drops the pass, and one after the re-test began
       counts two passes. In the whole run, ta's results fetched in pass 1
       still read the same in the re-test, and RESULT_REPAIR_ROW[0] read on
       without a new fetch keeps the fetch's value or shows the register
     -
   * - ``collide_log``
     - one
     - a LOG_DATA0 read landing in each cycle around the first record's
       arrival: a valid word comes with a live snapshot of the model's
       record, an empty one with none. Pops of both masters holding live
       snapshots, over seven edges around the tie: exactly one accepted, APB
       in one cycle. A JTAG pop against an APB START: refused when START goes
       first. The last record popped by JTAG against CONTINUE by APB at seven
       fills: CONTINUE takes effect only behind the pop. Every record against
       the model
     -
   * - ``collide_fill``
     - one
     - memory 0 fails 64 reads in full-log mode, and an APB pop of the first
       record lands at each of eleven cycles around the arrival of the 32nd
       record: every record against the model, none lost or taken twice,
       and LOG_FULL never earlier than without the pop. The log may remove
       the head a few cycles after the pop's access, so the outcome of the
       meeting cycle is not checked
     -
   * - ``collide_ready``
     - one
     - START, BURN and a STATUS read landing from three cycles before to three
       after the rise of ``repair_ready``: refused with NOT_READY before,
       accepted after, and STATUS.REPAIR_READY and FUSE_BUSY to match.
       ``repair_ready`` has no output register, so the first cycle that
       reads it high is the one decided for an access landing two edges
       after its rise
     -
   * - ``collide_fuse``
     - one
     - during a burn, START and BURN by APB and JTAG refused with no ERROR
       bit, ABORT, PAUSE, RESUME and CONTINUE without effect, IRQ_EN written
       and read, the burn ends GOOD. START and BURN landing around the end of
       a burn found by STATUS reads. A system reset 1, 100 and 700 cycles
       into the power-up load and in the five cycles around its end: a whole
       new load follows, with FUSE_STATUS, ERROR and every spare against the
       model
     -
   * - ``collide_trst``
     - one
     - TRST 2 to 19.5 ns after Update-DR of a JTAG write (before the TCK edge
       that hands it over) drops the write, and 20.5 to 36 ns after it lands
       once; the first capture after TRST is not done, and APB writes and
       reads of BUDGET run on unharmed throughout
     -
   * - ``collide_reset``
     - one
     - system reset released from 200 ns before to 29 ns after Update-DR of a
       JTAG write: released after Update-DR, not done and never run; 100 ns
       or more before it, done and run once; between, not done exactly when
       not run. APB and JTAG accesses right after each release. APB writes
       called from three edges before to three after the release and one
       whose setup phase meets the fall of reset: each completes after the
       release and takes effect
     -
   * - ``program_random``
     - one, mix
     - random legal RAM programs (orders, walk modes, complement, 1 to 8 ops,
       background sets and index modes, hammer counts, retention delays, loop
       marks also on delays, byte masks, END), each with random faults, a
       diagnosis mode, a budget and a memory subset, one random PAUSE and
       RESUME and one random ABORT; program 0 loaded by JTAG and read back by
       APB. Every op stream, result and log record against the model, then a
       copy of the program that breaks one check rule, which START must
       refuse with PROG_ERR and no op
     -
   * - ``program_delay_fields``, ``program_edges``
     - one, mix
     - delay elements with every march field at a value that a march
       element may not hold, and user programs at the limits of the element
       format, against the model
     -
   * - ``program_index_wrap``
     - one
     - loop index mode with index 1,023 over three iterations: from the
       second on the sum is past every set's range and gives zeros
     -
   * - ``program_pause_end``
     - one
     - PAUSE in a retention delay that is the program's last element:
       PAUSED stays clear while the delay counts, and DONE follows with no
       RESUME
     -

ROM tests
~~~~~~~~~

The ROM tests run on ``tb_rom``. The macro model serves a ROM from the
model's storage, which ``model_setup`` loads from the build's content files
in ``dv/tests/cases/rom/tb_rom`` (``+ROM_DIR``, added by the test runner),
and applies the model's ROM faults to each read. Any write enable on a ROM
is an error in both modes. The op monitor checks each ROM's read stream
against the model and compresses the read data it sees at the pins into a
signature of its own. Every ROM result check then compares RESULT_COLFAIL
with the model's signature and with the pin-side one, FAIL with the model's
verdict, and TESTED with the specification's launch rule. The model's own
golden under select 10 is checked against the build's ``rom_golden``, which
``dv/bin/gen_rom`` wrote independently.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``rom_program``
     - select 10 at budget 4 (brom and lrom in separate sessions) and at a
       random budget: good ROMs pass with the golden signature, SESSIONS as
       the model predicts, SRAMs not launched
     -
   * - ``rom_faults_gonogo``, ``rom_faults_first``, ``rom_faults_full``
     - each ROM fault kind (stuck bit, stuck column, decoder, previous
       address) on every ROM with one good ROM beside: FAIL, the signature
       and exactly one signature record per failing ROM as the model gives,
       its difference field against RESULT_COLFAIL XOR golden
     - L4, L5
   * - ``rom_log_full``
     - SRAM elements failing nearly every read between the two signature
       elements of a user program, in full-log mode: 672 records over 13
       log fills with CONTINUE, no ROM verdict or record, and every
       signature unchanged by the holds
     -
   * - ``rom_latency``
     - ra (latency 1) and rb (latency 3) failing in one run with overlapping
       op windows in one group
     -
   * - ``rom_descending``
     - the descending element on the 1,536-word lrom, fault-free, with a
       decoder fault, a previous-address fault and both, op by op
     - L4
   * - ``rom_efficiency``
     - select 10 alone on brom and on lrom, CYCLES against 2 x depth
     -
   * - ``rom_repair``
     - repair mode: a failing ROM is UNREPAIRABLE after one pass and is not
       re-tested, a good one is neither REPAIRED nor UNREPAIRABLE
     -
   * - ``rom_ctl_mixed``
     - user programs mixing March C- and signature elements (also in a loop,
       fast row with complement), good and faulty ROMs, go/no-go and
       first-fail: each memory takes part in its own elements only, no ROM
       verdict or record, signatures as the model computes
     - L2
   * - ``rom_ctl_budget``
     - March C- with every ROM enabled at a budget below the ROM weights: no
       ROM launched, TESTED 0, START accepted; the same budget under select
       10 gives BUDGET_ERR
     - L2
   * - ``rom_ctl_delays``
     - a program of retention delays only: nothing launched, DONE, PASS and
       SESSIONS 0
     - L2
   * - ``rom_ctl_abort``
     - ABORT swept across ROM passes (both elements, every ROM, faulty
       ROMs near their last reads) and PAUSE then ABORT, then a full run:
       no verdict or record for an aborted pass, a verdict near the end
       only as the whole signature's
     - L3
   * - ``rom_ctl_pause``
     - PAUSE and RESUME in mid-pass give the signatures of a run without
       them
     -
   * - ``rom_ctl_log_hold``
     - the log fills while brom reads its ascending element, holds and
       CONTINUE leave the signatures unchanged
     -
   * - ``rom_ctl_reset``, ``rom_ctl_trst``
     - system reset in mid-pass (functional mode from the first edge in
       reset, an APB read in the first cycle after it), then a full run;
       TRST alone does not stop a ROM pass
     -
   * - ``rom_ctl_refused``
     - user programs with a signature element holding a write, a hammer op
       or a byte-mask op: PROG_ERR, nothing launched
     -
   * - ``rom_ctl_timeout``
     - INFIELD with ra's grant held low under select 10 (alone in first-fail
       and full-log mode, and beside a faulty ra) and with ra and ta held
       under a user program: the memory that timed out has GRANT_TIMEOUT,
       PASSES 1, TESTED and FAIL clear, the seed or an empty vector in
       RESULT_COLFAIL and no record, GROUP_FAIL and STATUS.FAIL come from
       the other memories only, ERROR.GRANT_ERR is set and PASS clear
     -
   * - ``rom_ctl_grant_abort``
     - ABORT while ra waits for its grant under select 10, alone and beside
       a faulty ra whose pass has ended: no verdict, record or grant error
       for the waiting ROM, PASSES 1 and the seed in RESULT_COLFAIL
     -
   * - ``rom_ctl_unused_bits``
     - ⇑(rD) alone on ta, so that no write sets the write data: bits 255:16
       of ``mem_wr_data`` are 0 in every test-mode cycle, also from a random
       start state
     -

A batch holds memories of one type, so ra and rb cannot share one batch.
``rom_latency`` runs them side by side in one group instead. With five ROMs
and a 32-entry log, a signature record cannot meet a full log in
``tb_rom``, so ``rom_log_full`` and ``rom_ctl_log_hold`` check the
signatures across log-full holds and ``rom_faults_*`` check the records.

The four-state run of ``rom_ctl_unused_bits`` sees the unused write-data bits
unknown until the first write. The simulator's random start left them at 0 on
ta with seeds 1 to 3 and set them with seed 7, so the ``_random`` row runs
seed 7. The Verilator row starts every register at a random value.

Two-port tests
~~~~~~~~~~~~~~

The inter-port tests run on ``tb_pair``, whose one group holds fifo, te,
tc, ta and tb (memories 0 to 4). The first three are two-port, and te (48 x
10, 12 rows of four column selects) has a row twist and a reversed column
order, so its neighbours are not neighbouring addresses. In a cycle with
both enables on a two-port memory the op monitor takes the write as the
model's next op and the read as the op after it, which the model must mark
as paired (``cmb_model_op_paired``). The paired read's data is then checked
at the latency like any read. A read beside a write on a single-port
memory, a paired read at the written address, a paired read that the model
does not predict and a predicted paired read missing at the pins are all
errors.

The stream checks do not take the model's pairing on trust. For every write
of a paired element, ``pair_stream_check`` finds the neighbour from the
model's physical coordinates and the spec's relation, and requires a paired
read of exactly that address where the neighbour exists and none where it
does not. Under select 11 the expected count of paired reads is four per
word and existing neighbour, 28,640 on fifo and 368 on tc, and every SRAM
takes 34 plain ops per word.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``pair_program``
     - select 11 on the whole group without faults: PASS, each op stream
       equal to the model's with its paired reads, the paired-read count
       from the spec's rules, none on ta and tb
     -
   * - ``pair_faults_full``, ``pair_faults_first``
     - select 11 with faults of one inter-port kind per round (17, 18, 19),
       one of each relation in fifo, te and tc, in full-log and first-fail
       mode: every record equal to the model's (paired bit, neighbour
       address, op index of the write), every faulty memory failing, every
       kind 17 record paired, and in full-log mode a record at each faulty
       cell
     - L5
   * - ``pair_faults_repair``
     - repair mode with one fault per two-port memory and round (kinds 17,
       18, 19), then four kind 18 faults, each on a power-up of its own:
       RESULT_STATUS with REPAIRED and UNREPAIRABLE, the repair words,
       SESSIONS and the records against the model
     -
   * - ``pair_edges_col``, ``pair_edges_row``
     - user programs over APB (select 0) for each relation, with checkerboard
       and stripe backgrounds: up and down order in fast-column and fast-row
       walks, all four pairs of written and neighbour values, a hammered
       write and a paired element without a write; paired reads exactly
       where the neighbour exists, op by op; then a kind 17 fault on the
       edge column or row that only paired reads see. The column test also
       runs sources P and not P (index 1 of the uCFst set), fault-free and
       with a kind 17 fault of each relation
     -
   * - ``pair_efficiency``
     - select 11 on fifo alone: the ops span exactly the 69,632 plain ops,
       and CYCLES stays within 0.5% of them plus a fill under 64
     -
   * - ``pair_march_cm``
     - March C- with every inter-port kind and relation in the two-port
       memories: the model and the pins see no failing read
     -

The budget check of the per-cycle table counts paired weights, so every
select 11 run also checks that the scheduler charges them. Runs at a tight
budget, PAUSE, ABORT, reset and refused paired programs are the two-port
control tests of the same build (``cmb_tb_tests_pair_control.svh``).

Two-port control tests
~~~~~~~~~~~~~~~~~~~~~~

These tests run select 11 and paired user programs on ``tb_pair`` under
tight budgets, commands, a full log, system reset and the program check.
Beside the op monitor, each test counts at the pins the writes of every
memory in test mode and the cycles in which a read goes beside a write. It
uses the write count to place a command inside a chosen paired element
(under select 11 a memory of depth N is in element k from write k x N on, for
k from 1 to 16), and the count of paired reads is compared with the number
the element table gives: the writes of each paired element times the cells
that have a neighbour at its relation, R x (M - 1) for a column relation and
(R - 1) x M for a row relation. The charged weight is checked on every cycle
by the per-cycle budget check.

.. list-table::
   :header-rows: 1
   :widths: 22 50 8

   * - test
     - what it checks
     - review
   * - ``pair_budget_exact``
     - select 11 at budget 8 with every memory (fifo's paired weight fills
       it alone), with te and tc at budget 4 (their two paired weights fill
       it) and at budget 3 (they must run apart): the charged peak equal to
       8, 4 and 2, SESSIONS as the model says, the model's op count of 34
       per word plus the paired reads, the model's schedule bound equal to
       one computed from the paired weights, and CYCLES not below it
     - L1
   * - ``pair_budget_short``
     - select 11 at budget 7 with fifo enabled, and with te and tc at budget
       1: BUDGET_ERR, nothing enters test mode; March C- at the same budgets
       runs; a paired element without a write is charged the plain weight
       and runs at 7, the same element with a write is refused at 7 and runs
       at 8
     - L1
   * - ``pair_pause``
     - PAUSE and RESUME at four points of fifo's paired elements with
       inter-port faults in first-fail mode: no macro access while paused,
       results, paired-read counts and records as the model says
     -
   * - ``pair_log_full_continue``
     - a looped user program whose paired reads expect the wrong value, in
       full-log mode without fifo: the log fills several times, an early
       CONTINUE holds, every record is paired, carries op index 1 of element
       1 or 2, and the record count is the one the element table gives
     - L5
   * - ``pair_abort``
     - ABORT at four neighbouring cycles of one paired element of fifo, near
       the first or last write of one element of each relation, in te, and
       while paused, with inter-port faults in full-log mode: op streams and
       records a prefix of the model's; then a whole run
     -
   * - ``pair_reset``
     - system reset while fifo issues paired reads (functional mode from the
       first edge in reset, an APB read and write in the first cycle after
       it, every result cleared), then a whole run with faults in full-log
       mode
     -
   * - ``pair_refused``
     - a paired element with complement, with a masked write (also as a
       hammered last op), a paired signature element, and pair values 5 to
       7: PROG_ERR, nothing enters test mode; a paired element with a masked
       read, one without a write (a masked write past its op count), and a
       delay element with a pair field: accepted, fail-free as the model
       predicts, with the paired reads the table gives
     -

Transparent tests
~~~~~~~~~~~~~~~~~

The transparent tests run on ``tb_tran`` with MODE.TRANSPARENT and
MODE.INFIELD set and every grant prompt. Types ta and td are not
transparent-capable, so they stay disabled, and ra runs the two signature
elements as a ROM does in any mode.

Before each run every SRAM gets random start content from a seed
(``content_seed``, the test's seed or ``+CONTENT_SEED=N``). The macro model
hands it to the model word by word (``cmb_model_set_word``), which also loads
it into the storage, and keeps it as its snapshot. The model then predicts
the op stream of the run from that content, with each op's lead bit and the
idle cycles before it. The op monitor checks every op against it as in any
test, and in addition the idle cycles before each op. A first read (the lead
bit) is a capture, not a compare, so it counts neither in the column-fail
vector nor in the failing reads, and only a fault-free memory must return
exactly the predicted word there. After DONE every fault-free SRAM must hold
its snapshot word for word, and a faulty one the model's final content
(``cmb_model_get_word``).

A signature compare can fail a memory whose compared reads all pass, so in a
transparent run the monitors' read fails need only imply the model's FAIL.
Records are compared with the model record for record. A signature record
must carry PAIRED, a march element's index (2 or more), iteration and op
index 0 and the session of the launch, and in full-log mode the read records
of a memory must be as many as its failing compared reads at the pins.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``tran_cm_clean``, ``tran_lr_clean``
     - select 12 or 13 without faults, in first-fail and then full-log mode:
       PASS, no record, each op stream with its gaps exactly, no grant error,
       every SRAM back at its start content
     -
   * - ``tran_cm_faults_*``, ``tran_lr_faults_*``
     - select 12 or 13 in go/no-go, first-fail and full-log mode, one round
       per fault class (stuck-at, transition, coupling, address decoder and
       read disturb) with one transparent SRAM fault-free in turn: results,
       column fails and records against the model, the fault-free memory's
       content unchanged
     -
   * - ``tran_cm_log_full``, ``tran_lr_log_full``
     - a bit stuck at 0 in every word of every transparent SRAM in full-log
       mode, so that every verify read of a word whose content bit is 1 (or
       of not D where it is 0) fails: the log fills at least twice, each fill
       takes CONTINUE, and every record matches the model's
     -
   * - ``tran_stuck_addresses``
     - select 12 with one stuck bit in one memory, in first-fail and full-log
       mode: FAIL with exactly that column-fail bit, and read records naming
       the stuck word and a verify read (op 2 of element 2 or 3)
     - T8

The host tasks that the tests share are ``grant_set``, ``grant_set_all`` and
``grant_arm`` for the grant models (prompt, late, never, dropped and stale,
described in ``cmb_tb_grant_pkg``), ``content_seed``, ``content_snapshot`` and
``content_check`` for the content, and ``grant_result_expected``, which
``check_results`` compares with RESULT_STATUS.GRANT_TIMEOUT and GRANT_LOST
and takes into the expected STATUS.PASS. The dropped and stale behaviours
break the functional side's rules, so ``grant_set`` turns that half of the
grant checker off for their memories.

Transparent control tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The model has no ABORT, no handshake and no timer, so these tests take those
rules from the specification and check the rest against the model. An ABORT
is placed by timing it from the first op of memory 0 (tf) with the model's
issue cycles, and each run prints where it landed in that memory's stream.
From the edge after the ABORT the op monitors are released: they count the
restore ops instead of comparing them, and still check the reads in flight.
The run must reach DONE and ABORTED within one restore pass of the deepest
memory (depth x (G + 2) cycles, plus the current step and 100 cycles), every
fault-free SRAM must hold its snapshot, and each memory's records must be
the model's first ones. In full-log mode a memory's read records must cover
every failing read issued up to 16 cycles before the ABORT and none issued
after it.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``tran_abort_cm``, ``tran_abort_lr``
     - ABORT swept over select 12 or 13: both signature elements, nine cycles
       in a row over a word of element 2 (the write gap, between a write and
       its verify read, the step boundary), elements under both polarities,
       the read-only last element, and twice after PAUSE
     - T2
   * - ``tran_abort_delay``
     - up(r D, w not D), a delay, up(r not D, w D) with its signature
       element: ABORT in the delay, after PAUSE in the delay and in the last
       element, with a read and a write of every word in the restore pass
     - T7
   * - ``tran_abort_full_cm``, ``tran_abort_full_lr``
     - a bit stuck at 0 in every word of every transparent SRAM but one in
       full-log mode: ABORT once the log is full, and after PAUSE, with the
       log left full until DONE
     - T2
   * - ``tran_refused``
     - each refused program form and mode combination: PROG_ERR, MODE_ERR or
       both as the model and the specification give them, IRQ_STATUS.ERROR
       and ``irq``, no request, macro take-over or op, content unchanged;
       then the base program and INFIELD alone with March C- run. Three
       forms of the solid-only check (a two-element loop, a verify read of
       not P, solid data at index 1) pass the pattern rules and must be
       accepted by the model
     - T3, T5
   * - ``tran_reset``
     - system reset in mid-run of select 12 and 13, a STATUS read in the first
       cycle after it, every register at its reset value, every request and
       ``mem_test`` low, and a new run from fresh content
     -
   * - ``tran_trst``
     - TRST in the retention delay of a transparent program: PASS with every
       SRAM at its start content
     -
   * - ``tran_grants``
     - late, missing, dropped and stale grants, a grant 10 cycles before and
       after GRANT_TIMEOUT 60, and GRANT_TIMEOUT 0: results, ERROR.GRANT_ERR,
       IRQ_STATUS.ERROR, STATUS.PASS, GRANT_ERRS (0 right after START), the
       request's high time, no op at a memory that timed out, and the macro
       taken in the cycle after the grant is sampled
     - T6, T10
   * - ``tran_grant_abort``
     - ABORT while a memory waits for its grant: its request drops, and it
       reports neither GRANT_TIMEOUT nor GRANT_LOST
     - T10
   * - ``tran_grant_timeout``
     - after a whole run of select 12, tf, th and ra never granted in
       first-fail and in full-log mode (a stuck bit in the other tf), then
       ABORT while tf waits and the others restore: no FAIL, record or
       column fail for the memories that never took their macro, TESTED
       clear, PASSES 1, and their content unchanged
     -
   * - ``tran_timer_runs``
     - PERIOD 1: two runs back to back, an overrun with DONE set, a START in
       the cycle of an expiry (an overrun, and the START runs) and a START one
       cycle after one (refused)
     - T1
   * - ``tran_timer_errors``
     - an expiry ten cycles after the DONE of a failing run, one with records
       left in the log and one with ERROR set are overruns, and the results
       stay readable; a run once the host has cleared all three
     - T1
   * - ``tran_mixed``
     - group 0 (tf, tg, th) under selects 12 to 14 at budgets 65,535, 2 and
       1: each memory's issue span against the model and the ops and gaps per
       word of the specification's table at its own G (13 + 4G, 15 + 4G, and
       under select 14 its own loop count), the cycles against the model's
       bound; then latency-1 and latency-3 fails in the same cycle
     - T9
   * - ``tran_efficiency``
     - the selects of ``+SELECTS`` (12, 13, 14) on each transparent-capable
       SRAM of 1,024 words or more, or on those of the type ``+TYPE``, one at
       a time: ops per word and cycles of ops and gaps from the
       specification's table, cycles within 0.5% of ops and gaps plus 63
     -

Word-oriented transparent tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``tran_word_*`` tests run select 14 and word-oriented user programs on
``tb_tran`` with the same model, monitors and content checks as the
transparent tests above. Every fault-free run also checks each memory's op
count against the specification's ops per word (13 plus 5 per loop
iteration, ceil(log2 B) + 1 iterations, none on th, and 2 on the ROM) and the
model's cycles of ops and gaps against the same table. The fault tests
expect the model to fail every memory that holds a fault, since its fault
simulation loses none of these classes to the content.

User programs are built from select 12's elements in the program RAM
followed by the form under test, so that a refused form breaks its own rule
first. A refused form must give PROG_ERR in the model and at the top, with
no request, macro take-over or op at any memory and the content unchanged
(``tran_refusal``).

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``tran_word_clean``
     - select 14 without faults from four contents, twice with INFIELD and
       twice with TRANSPARENT alone, in each diagnosis mode: every op and gap
       against the model, ops per word, PASS, no record, requests only with
       INFIELD, every SRAM back at its start content
     -
   * - ``tran_word_faults_*``
     - select 14 in go/no-go, first-fail and full-log mode, with one fault
       from the model's intra-word list in one word of every transparent SRAM
       but one: uCFst, rCFst, stuck-at and transition rounds on tf and tg,
       stuck-at and transition on th. FAIL, column fails, read and signature
       records against the model, the fault-free memory's content unchanged
     - W4
   * - ``tran_word_log_full``
     - select 14 with a bit stuck at 0 in every word of every transparent
       SRAM in full-log mode: the log fills at least twice, each fill takes
       CONTINUE, and every record matches the model's
     -
   * - ``tran_word_stuck``
     - select 14 with one stuck bit in one memory: FAIL with exactly that
       column-fail bit, read records naming the stuck word and a verify read
       of elements 2, 3 or of the loop
     - T8
   * - ``tran_word_refused``
     - eighteen refused forms, each at the element that the model names: a
       first read that misses the pattern kept by adjacent, interleaved or
       sub-array types only, a checkerboard pair, a loop body that reads the
       wrong level in its first iteration or across the wrap (for every
       organization, and for interleaved types only), a set-4 loop ending on
       a level that depends on the width, a set-7 loop under count mode 1 or
       under count mode 2 with index plus count 1, a set-5 loop under count
       mode 1, END with every type or with adjacent types off solid data, END
       after a set-6 loop that leaves level 3, index mode 2, a signature
       element in a loop or on set 4, complement on the loop element;
       selects 12 and 14 written to the RAM must be accepted
     -
   * - ``tran_word_random``
     - 24 random programs (``+TRIALS``) of one to three blocks after the
       signature elements, each block a fixed-index pair, a loop with one or
       two body elements (followed, for a count-mode-0 loop that stops inside
       its set's range, by the elements that take the level past it) or a
       solid pair, on a random set, class and order. One program in three has
       one field changed (an op's source, the index, the class or the set).
       An unchanged program must be accepted by the model. The top must give
       the model's verdict, and every accepted program runs against the
       model with the content kept. Gaps are checked as minimums here, since
       a run of passes that a small type sits out costs fetch cycles that the
       model leaves out (doc/known_issues.rst)
     -
   * - ``tran_word_accepted``
     - eight accepted user programs run against the model with the content
       kept: select 14 from the RAM and with its loop over set 8, fixed-index
       pairs on sets 5 (adjacent types) and 4, loops over set 6 under count
       mode 0 (count 4, and count 3 followed by an element that returns level
       3 to solid data), a set-7 loop under count mode 2, and solid data at
       index 1 with a two-element loop
     -

Transparent ABORT and restore by pattern
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cut select 14 and transparent user programs with non-solid
patterns and check the restore from the specification's rules, since the
model has no restore pass. Before each run the testbench plans every SRAM's
passes from the program's elements (take part by class, each memory's own
loop count, the pattern each pass leaves), and the plan's op count must equal
the model's. An ABORT is aimed with the model's issue cycles so that the
trigger memory has issued exactly the chosen number of ops at the ABORT's
edge, and a run that lands elsewhere fails.

Besides the checks of the transparent control tests, each SRAM's ops after
the ABORT are recorded at the pins and must fit one stop: the model's next ops
up to the end of a step (any op boundary in a pass without a write), then
either nothing, where every word of the memory holds solid D by the plan, or
one restore pass. The restore pass reads and writes each word once, in the
pass's own order (either order where the memory stands between passes), with
exactly G idle cycles between the read and the write, and the write drives
the word's start content.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``tran_restore_loop_tf``, ``tran_restore_loop_tg``
     - select 14 on tf (interleaved, B = 16, five iterations) or tg (adjacent,
       B = 8, four): ABORT before the first op of an iteration, in the gap of
       its first step, between the writes of a middle step, in the gap of its
       last step and right after it, in the first, a middle and the last
       iteration
     - T2
   * - ``tran_restore_levels``
     - ABORT in tf's last iteration (level 5, which tg does not have), with
       the tg batches held back by their grants so that they stand in their
       own last iteration, in a down element or in the loop, and th in its
       elements or done (it sits the loop out); once after PAUSE
     - W1
   * - ``tran_restore_classes``
     - a user program in which tf and tg leave level 1 of set 4, tg alone runs
       two class-2 elements while tf waits in a delay, and th runs only the
       signature element and a last read: ABORT inside tg's passes (tf
       restores under the level it left, th takes no part), right after tf's
       element, inside an element that writes P, and after PAUSE; then tf
       under set 4 and tg under set 6 in one delay, and a set-7 element after
       select 14's loop cut on tf and on tg
     - W1
   * - ``tran_restore_delay``
     - level 1 of set 4 left by an up element, inverted and restored by two
       down elements, then a delay: ABORT in the delay (a read and a write of
       every word, nothing else), after PAUSE in it, between passes and in the
       gap of a step of a down element
     - T7
   * - ``tran_restore_full``
     - full-log mode with two bits stuck in every word of the second tf, so
       that every compared read of a non-solid level or its inverse fails
       there: the log drained until that tf is in the loop, then ABORT once it
       is full, and after PAUSE
     - T2
   * - ``tran_restore_pause``
     - PAUSE inside the loop of select 14 on tf and tg (between the writes of
       a step, in a write gap, at a step boundary): no op for 300 cycles with
       the macro kept, then RESUME, and the run ends as the model predicts with
       the content kept
     -

ECC-aware testing
~~~~~~~~~~~~~~~~~

The ECC tests run on ``tb_ecc`` (``dv/tb/tb_ecc.f``), two groups of four
collars holding ea, eb, spad, tf, eb, ea, fifo and rf. Type ea (32 x 26,
latency 1) carries two (13, 8) codewords and eb (48 x 22, two-port, latency 3)
one (22, 16) codeword. tf and rf have no code. The tests below enable both ea,
both eb, tf and rf, and leave the full-size spad and fifo off to keep the runs
short.

The errors come from stuck-at faults in the model's fault list. Bits stuck at
1 in one word all fail in each read that expects 0 there, and bits stuck at 0
in each read that expects 1. The class tests write solid D, then read D and
write not D going up, and read not D going down. Each set of stuck bits is
therefore exactly the error vector of the one read it fails, and one word can
carry two errors, one in its D read and one in its not D read. The model lists
only the first 16 failing reads of a memory (``cmb_model_get_fail_read``), so
the plan keeps every memory at 16 or fewer, and a run beyond that fails. The
sets are picked from the data columns of H. On the (13, 8) code, for example,
data bits 0, 1 and 2 have the columns 07, 0b and 0d, which XOR to 01, the
column of check bit 8. Those three bits therefore give a miscorrected
codeword, and with bit 8 added the syndrome is 0 and the error goes
undetected. The planned words are these (bits of codeword 1 of ea count from
13, and the word addresses move by five times the seed):

.. list-table:: Planned errors of the class tests
   :header-rows: 1
   :widths: 10 10 40 40

   * - memory
     - word
     - bits stuck at 1, class of codewords 0 and 1
     - bits stuck at 0, class of codewords 0 and 1
   * - 0 (ea)
     - 3
     - 3: CE
     - 10 (a check bit): CE
   * - 0 (ea)
     - 7
     - 0, 1: DUE
     - 8, 9 (check bits): DUE
   * - 0 (ea)
     - 12
     - 0, 1, 2: miscorrected
     - 5, 6, 7: DUE (syndrome 1a, no column)
   * - 0 (ea)
     - 18
     - 0, 1, 2, 8: undetected
     - 3, 4, 5, 6: DUE
   * - 0 (ea)
     - 25
     - 5, 13, 14: CE and DUE
     - 0, 1, 2, 8, 16, 17, 18: undetected and miscorrected
   * - 0 (ea)
     - 31
     - 12, 25 (check bits): CE and CE
     -
   * - 5 (ea)
     - 0
     - 16: clean and CE
     - 13, 14, 16, 22: clean and undetected
   * - 5 (ea)
     - 9
     - 0, 1, 3, 13, 14, 16: miscorrected and miscorrected
     - 2, 4, 5, 6, 17: DUE and CE
   * - 5 (ea)
     - 20
     - 0, 1, 3, 9, 13, 14, 15, 21: undetected and undetected
     -
   * - 1 (eb)
     - 2
     - 5: CE
     - 21 (a check bit): CE
   * - 1 (eb)
     - 11
     - 0, 15: DUE
     - 16, 17 (check bits): DUE
   * - 1 (eb)
     - 23
     - 0, 1, 2: miscorrected
     - 3, 4, 10: DUE
   * - 1 (eb)
     - 40
     - 0, 1, 2, 16: undetected
     - 3, 4, 5, 6: DUE
   * - 1 (eb)
     - 47
     - 0, 1, 2, 3, 4: miscorrected (syndrome 1c, the column of bit 9)
     -
   * - 4 (eb)
     - 5
     - 8: CE
     - 0 to 5: DUE
   * - 4 (eb)
     - 30
     - 11, 12, 13: miscorrected
     - 16 to 19 (check bits): DUE
   * - 4 (eb)
     - 44
     - 0, 6, 7, 19: undetected
     -
   * - 3 (tf)
     - 5
     - 1, 4
     - 0
   * - 7 (rf)
     - 100
     - 7, 200
     - 31, 32, 255

The testbench works out the syndrome, class and record field of an error
from H on its own (``ecc_checks`` in ``cmb_tb_tests_ecc.svh``, on
``cmb_pkg::ecc_column``), apart from the model. Before a run it checks every
planned set against the class that the plan names, and the model's answers
for it (``cmb_model_ecc_class``, ``cmb_model_ecc_syndrome``,
``cmb_model_ecc_field``, ``cmb_model_ecc_words`` and ``cmb_model_ecc_code``)
against its own. After the run it makes the usual checks of
``check_results`` and compares every memory's records with the model's
(``cmb_model_get_log`` under ``cmb_model_set_ecc_log``), and in addition:

- each record of a full-log run, and the single record of a first-fail run,
  names the word of the failing read that it stands for in the model's list
  of failing reads, and carries that read's field worked out by H with
  ECC_LOG set on ea and eb, or its compressed syndrome otherwise;
- RESULT_ECC[0] and [1] of every memory equal the model's counters, which
  are 0 for tf, rf and every memory not launched, and the model's counters of
  ea and eb equal a count by H over the model's failing reads;
- RESULT_ECC[0] and [1] read 0 right after START, before any fetch;
- with ECC_LOG set the records are those of the run with ECC_LOG clear,
  apart from word 2 bits 19:0 of the ea and eb records.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``ecc_classes_gonogo``, ``ecc_classes_first``, ``ecc_classes_full``
     - the planned errors in go/no-go, first-fail or full-log mode, each
       with ECC_LOG clear and then set on the same faults: one to six
       failing bits in a codeword, both codewords of an ea read, check bits,
       miscorrected and undetected errors, and tf and rf failing in the same
       run with the compressed syndrome and RESULT_ECC at 0
     -
   * - ``ecc_paired``
     - eb in full-log mode with a paired element (a write of not D going up
       beside a read of D at column + 1), and bits stuck at 1 in four words of
       each eb at column select 1 or above, so that only paired reads fail:
       CE, DUE, miscorrected and undetected, four records a memory with
       PAIRED set, once with ECC_LOG clear and once set
     -
   * - ``ecc_log_full``
     - every word of both ea (CE in codeword 0, DUE in codeword 1) and both
       eb (miscorrected) fails four reads in a row, in full-log mode with
       ECC_LOG set: 640 records through a log that fills again and again,
       each fill taking CONTINUE, every record and counter against the model
     -
   * - ``ecc_saturation``
     - both ea read every word 1,088 times in hammered reads of D, each read
       failing in both codewords (CE on memory 0, undetected on memory 5), so
       that CE and UNDETECTED pass 65,535 about 4,000 reads before the end,
       then a read of not D at every word failing in codeword 0 alone (steps
       of one at the limit). CE and UNDETECTED read 0xFFFF with the other
       counters at 0. A second START without faults then reads 0 in both words
       of every memory
     -
   * - ``ecc_mode_register``
     - MODE.ECC_LOG at reset, written and read back over APB and JTAG, alone
       and beside DIAG_MODE, and refused by both while busy (a delay element
       keeps the run busy) with MODE unchanged, then written after DONE and
       back at 0 after a system reset. Writes to RESULT_ECC are refused
     -

Only CE and UNDETECTED are run into saturation, on ea. Each of the other
counters would take 32,768 more failing reads of ea (about 33,000 cycles),
and a counter of eb, with one codeword, 65,535 reads.

As a probe of these tests, each mutant of the collar's ECC stages (M500 to
M519) and of MODE.ECC_LOG and RESULT_ECC in the register block (M530 to M543)
was applied to a copy of the tree, and the seven four-state ``top_ecc_``
tests were run against it. Every one was killed. M515, the step of one at the
counter limit, had survived while every failing read of ``ecc_saturation``
added two, which is why that test ends with reads failing in one codeword.
The mutant table itself still names each mutant's own unit test.

With ``dv/bin/run_tests top_ecc_`` the seven four-state tests took 57 CPU
seconds in two batches and the six Verilator tests 71, of which
``top_ecc_saturation_vl`` alone took 55. The ``tb_ecc`` Verilator model took
about 3.5 CPU minutes to build.

Requests that meet
~~~~~~~~~~~~~~~~~~

The ``collide_*`` tests put two requests into a chosen cycle relation from
outside the block. Each test first measures how many edges after its call a
lone IRQ_EN write of each master shows at ``irq`` (on ``tb_one``, 7 for APB
and 470 for a REGACC scan at 50 MHz). We take every access of a master to be
decided in the same cycle of its transfer, whatever its register and
direction, so a command, a pop or a read lands in the cycle in which an
IRQ_EN write called at the same edge would. An engine event such as DONE,
LOG_FULL or a program error is placed by the edge at which ``irq`` shows it,
and the end of the power-up load by the rise of ``repair_ready``. The two
masters meet in one cycle when the APB call follows the start of the scan by
the difference of the two latencies. Every case is swept over a few cycles
on both sides of the meeting point. Where the specification gives no outcome
for the meeting cycle itself, the test checks that cycle only for a
consistent outcome.

Figures
~~~~~~~

``efficiency`` runs March C- on each memory of 1,024 words or more alone
and reads CYCLES. The requirement is met when CYCLES is at most the model's
op count (``cmb_model_ops_per_memory``) plus 0.5% of it plus 63 cycles of
fill. Each memory prints one line starting ``FIGURE issue-efficiency``.

``rom_efficiency`` runs select 10 alone on brom and on lrom and prints one
line starting ``FIGURE rom-efficiency`` each. The limit is the op count (2 x
depth) plus 0.5% of it plus 63 cycles. With the RTL of this tree brom takes
16,426 cycles for 16,384 ops (fill 42) and lrom 3,115 for 3,072 (fill 43)
(``top_rom_efficiency``).

``pair_efficiency`` runs select 11 alone on fifo of ``tb_pair`` and prints
one line starting ``FIGURE pair-efficiency``. Paired reads cost no cycle, so
the op count is the 34 plain ops per word (69,632) and the limit is again
that count plus 0.5% of it plus 63 cycles. The test also requires the
memory's ops to span exactly 69,632 cycles. With the RTL of this tree fifo
takes 69,690 cycles for 69,632 ops and 28,640 paired reads (fill 58, limit
70,043) (``top_pair_efficiency``).

``word_efficiency`` runs each ROM program alone on every memory of a chip
type (buf, rf and fifo in ``tb_mix``), and select 4 also alone on each B = 4
memory (td). It prints one line starting ``FIGURE word-efficiency`` per run
with CYCLES, the op count, the fill (CYCLES minus the op count) and the idle
cycles between the memory's first and last op. It fails when the fill is 64
or more on a memory of 1,024 words or more, which is the requirement read
without the 0.5% allowance, and when a chip type shows any idle cycle between
its first and last op, since the specification allows gaps between passes
only for retention delays and holds, and none occur here. ``tb_one`` runs
only the td line, for which no limit applies.

With the RTL of this release the fill is 42 to 56 cycles on buf, rf and fifo
over the nine programs (the highest under select 8), with no idle cycle
between passes, and select 4 on td takes 534 cycles for its 480 ops
(``top_mix_word_efficiency``, ``top_one_word_efficiency``).

On ``tb_deep`` the fill is 43 to 55 cycles on spad and 44 to 56 on cache over
the nine programs, one cycle more on cache throughout for its third cycle of
read latency, with no idle cycle between passes. The longest runs are select
8 (2,400,256 ops on spad and 2,179,072 on cache) and select 4 (294,912 and
475,136), each within 56 cycles of its op count. Selects 1 to 4 come from
``top_deep_word_efficiency``, 5, 6, 7 and 9 from
``top_deep_word_efficiency_cfst`` and 8 from ``make chip-sim-deep``.

``schedule`` runs March C- on every memory at each budget and compares CYCLES
with the model's bound, max(longest memory, sum of weight times cycles divided
by the budget). The requirement is within 15% of the bound, and each budget
prints one line starting ``FIGURE scheduling``. On ``tb_mix`` no schedule can
meet it at budgets 6 and 8. At 6 the buf (weight 6) must run alone for 15,360
cycles, and the fifo (weight 4) cannot share with the rf (weight 3), so at
least about 38,400 cycles are needed against 35,190 allowed. At 8 the buf and
the fifo cannot overlap, so at least 35,840 cycles are needed against about
26,400 allowed. ``schedule_tight`` therefore fails by design of the table,
and it stays in the suite with that reason.

In every repair test the op monitor of each memory feeds each failing read
it sees at the pins, with its physical row, to the model's analysis
(``cmb_ra_begin``, ``cmb_ra_fail``, ``cmb_ra_end``), starting each pass from
the repair register it predicts. It then applies the table of the
specification's "Repair passes" to predict PASSES, REPAIRED, UNREPAIRABLE and
the next repair register. It checks the repair port against that register at
the first op of every pass, and the test checks RESULT_STATUS,
RESULT_REPAIR_ROW, RESULT_REPAIR_COL, STATUS.PASS, STATUS.FAIL and
GROUP_FAIL at the end.

Chip test
~~~~~~~~~

The chip test runs on the chip build in three parts, each a simulation of its
own, so that two of them can run side by side and a stopped run costs one part
only. ``make chip-sim`` runs the three parts and the deep cCFst run, and each
part has a make target of its own. The program is March C- unless
``CHIP_ARGS`` gives ``+PROG=1`` (MATS+), and the budget is 400 against a total
weight of 992 unless it gives ``+BUDGET=``.

.. list-table::
   :header-rows: 1

   * - target (test)
     - what it does
   * - ``chip-sim-load`` (``chip_load``)
     - The eFuse array holds one image from the model's encoder with spares
       of a spad in group 1, a buf in group 3 and a cache in group 6. After
       power-up the test compares FUSE_STATUS, ERROR, the repair ports of all
       192 memories and the result window with the model's decode. The
       program then runs on all 192 memories under the budget in full-log
       mode, with faults in a spad of group 0 (three stuck cells in one
       word), a fifo of group 2 (transition faults), a cache of group 5
       (stuck cells on one IO over three rows) and an rf of group 7 (stuck-at
       faults). The log is drained by APB while the test runs. Every op
       stream, result and record is checked against the model as in the
       diagnosis tests, and CYCLES against the scheduling bound.
   * - ``chip-sim-repair`` (``chip_repair``)
     - After the load of a blank array, the program runs in repair mode with
       MAX_PASSES 3 and the full log on all 192 memories under the budget. A
       spad of group 4 is repaired by a spare row in its second pass, a buf
       of group 1 with three rows of three failing bits (two spare rows) must
       end UNREPAIRABLE, a fifo of group 6 needs its spare column, and an rf
       of group 3 has no spares. Results, repair registers, STATUS and
       GROUP_FAIL are checked against the monitors' RA, and the log is drained
       by APB during the run. The first failing pass of a memory must give
       the model's records under that pass's session. A later failing pass
       must give a subsequence of them, because spares take reads away and
       add none. Each memory must export one record for every failing read
       its monitor saw at the pins.
   * - ``chip-sim-burn`` (``chip_burn``)
     - After the power-up load of the same image as ``chip_load``, three bufs
       are repaired in a repair run of their own: one in group 0 by a spare
       row, one in group 3 by the spare row beside its fused one, and one in
       group 2 by its spare column. BURN then writes the second image, which
       is compared word by word with the model's burn, and after a system
       reset the load of both images must give the repair registers that the
       repair run left.

Each part prints lines starting ``FIGURE chip``: every load, the budgeted and
repair runs, the burn, and the clock cycles simulated. The burn is given as
the span from the first to the last eFuse strobe, and also from the BURN write
to FUSE_BUSY low as the register poll saw it (every 200 cycles, APB accesses
included). The figures below come from runs with the default program and
budget, seed 1, on the released tree, where every check of the four parts
passed (``chip-sim-load`` 900 s of wall time and 8.4 GB, ``chip-sim-burn``
809 s and 6.5 GB, ``chip-sim-repair`` 623 s and 7.1 GB, ``chip-sim-deep``
134 s and 0.6 GB). The burn's poll saw FUSE_BUSY low after 91,929 cycles in
an earlier run and 91,971 in this one, since the poll's phase moves with the
register accesses before it.

.. list-table::
   :header-rows: 1

   * - figure
     - measured
     - target
     - make target
   * - power-up load of one image (10 words, spares of 3 memories in 3
       groups), reset release to ``repair_ready``
     - 24,395 cycles
     -
     - ``chip-sim-load``
   * - load of a blank array
     - 1,285 cycles
     -
     - ``chip-sim-repair``
   * - March C- on all 192 memories at budget 400, CYCLES
     - 102,495 cycles in 33 sessions, peak weight 400
     -
     - ``chip-sim-load``
   * - the same against the bound max(longest memory, sum of weight times
       cycles divided by the budget)
     - 1.137 of 90,112
     - within 15%
     - ``chip-sim-load``
   * - log records of the budgeted run (full log, drained by APB)
     - 20 exported, 20 predicted, no log fill
     -
     - ``chip-sim-load``
   * - repair run, March C- on all 192 memories at budget 400, two memories
       re-tested, CYCLES
     - 123,043 cycles in 36 sessions, 25 records (25 predicted), no log fill
     -
     - ``chip-sim-repair``
   * - the repair run against the bound with the two re-tests' ops added
       (91,136 cycles)
     - 1.350
     -
     - ``chip-sim-repair``
   * - repair run of three bufs alone (one re-test each), CYCLES
     - 30,821 cycles in 6 sessions
     -
     - ``chip-sim-burn``
   * - burn of the second image (3 memories in 3 groups, 60 pulses, 9
       words), BURN write to FUSE_BUSY low
     - 91,971 cycles
     -
     - ``chip-sim-burn``
   * - the same burn, first to last eFuse strobe
     - 68,682 cycles
     -
     - ``chip-sim-burn``
   * - load of both images (19 words) after the burn, reset release to
       ``repair_ready``
     - 47,505 cycles
     -
     - ``chip-sim-burn``

The scheduling target is met by the budgeted run. The repair run is not held
to it, because a memory's re-test can only launch once its first pass has
failed, so the scheduler cannot plan for it. The spad's re-test alone is
40,960 cycles long.

The burn and the loads agree with the figures computed in doc/fuse.rst. The
burn walks the chain four times (init, the one existing image, size and
encode) at about 23,000 cycles a walk, and each image adds one walk to the
load.

The chip build ran at about 50 to 55 cycles per second in the four-state
simulator with 4 threads while the shared machine's load average was 20 to
27 (the first ``chip-sim-load`` and ``chip-sim-repair`` side by side), at
about 160 with a load average of 6 to 16 (the second ``chip-sim-load``), and
at about 235 with a load average near 8 (``chip-sim-burn``).

.. list-table::
   :header-rows: 1

   * - make target
     - cycles simulated
     - wall time
     - peak memory
   * - ``chip-sim-load``
     - 159,750
     - 2,915 s and 981 s
     - 8.1 GB and 7.4 GB
   * - ``chip-sim-repair``
     - 136,552
     - 2,660 s
     - 7.6 GB
   * - ``chip-sim-burn``
     - 210,766
     - 898 s
     - 7.0 GB

Two parts side by side can take about 16 GB, so on a shared machine
``HEAVY_LOCK`` puts a lock command in front of each part.

Redundancy analysis testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/ra`` drives ``cmb_ra`` alone through its ports, one lane per
spare configuration (spad, cache, buf, fifo, ta, tb, tc), and compares every
pass's ``done`` timing (2C+5 cycles after ``finish``), ``solution``,
``new_alloc`` and ``unrepairable`` with the model. Fails come one per cycle,
with gaps of one to three cycles in a fifth of the cycles on three maps out of
four, and the first and last fail share the cycle of ``start`` and
``finish`` at random. Inputs carry random values whenever they are not valid.

``ra_directed_*`` run the design review's R7 and R8 maps, the three examples
of the analysis chapter, two live rows on one address, a live row retired
and replaced, retired spares, must-repair rows, exhausted spares, a clean pass, bits above the width, fails
after ``finish`` and before ``start``, a second ``start`` that abandons a
pass, reset in a pass and between ``finish`` and ``done``, and 300 random
passes packed into eight rows and IOs from random starting registers.

``ra_random_<type>`` draw 10,000 fault maps on seed 1 (``doc/model.rst``)
and take each through up to three passes, as the scheduler's repair passes
would with MAX_PASSES 3, feeding the stream of failing reads that the march's
read passes present under the current repair register. A map is repaired
when a pass sees no fail. Each test prints one line starting ``REPAIR`` with
the share of the maps that the model's map search proves repairable which
end repaired, and fails below 99%. Every such map that is not repaired is
printed with its faults. These tests build without the analyzer's bound
checker and with an optimized C++ build, because the checker's coverage
check walks every fail of the pass in every cycle. They also drive the
thinned stream of ``cmb_ra_map_lean`` (``+lean_stream``), which leaves out
fails that change no sub-analyzer beyond the first few in a row and gives
the same solutions with far fewer cycles.
``ra_random_short`` drives the whole stream on 100 maps per type.

The last run of ``dv/bin/run_tests ra_random_`` gave the figures below,
both with the whole stream and with the thinned one. The RTL matched the
model on every pass of every map, so the model's own run of the same maps
gives the same figures. Every map that was not repaired holds a faulty spare.

.. list-table:: Repair figure, seed 1, 10,000 maps each, target 99%
   :header-rows: 1

   * - test
     - repairable maps
     - repaired
     - figure
   * - ``ra_random_spad``
     - 6,896
     - 6,871
     - 99.64%
   * - ``ra_random_cache``
     - 7,072
     - 7,039
     - 99.53%
   * - ``ra_random_buf``
     - 6,246
     - 6,217
     - 99.54%
   * - ``ra_random_fifo``
     - 6,294
     - 6,265
     - 99.54%
   * - ``ra_random_ta``
     - 7,386
     - 7,341
     - 99.39%
   * - ``ra_random_tb``
     - 6,562
     - 6,528
     - 99.48%
   * - ``ra_random_tc``
     - 6,173
     - 6,163
     - 99.84%

With the whole stream the seven tests ran in 13 minutes with two in parallel,
``ra_random_cache`` alone for 548 s. With the thinned stream they ran in 5
minutes one at a time, 2.5 of them in the build, and ``ra_random_cache``
drove 834,320 fails in 68 s. The run times were taken on a shared, heavily
loaded machine.

Scheduler testbench
~~~~~~~~~~~~~~~~~~~

``dv/unit/sched`` drives ``cmb_scheduler`` with a model of the groups and of
the program store, and checks every launch, the budget and the scheduling
bound (doc/scheduler.rst). Besides the budget sweeps, a test can run the
control scenarios (``+test=control``): START in the first cycle after reset
and a reset in mid-test, every program and budget error, ABORT at a random
point (alone and after PAUSE) followed by a clean run, PAUSE and RESUME
rounds, and the group fail flags. ``+test=all`` adds ten random RAM programs
with random enables and budgets.

Most of these runs use the smallest budget that fits (BUDGET equal to the
heaviest weight), so on the chip and random tables each one used to be a
schedule of 0.4 to 5.2 million cycles under MATS+ or March C-. Only the
first few hundred cycles matter for the event, and the rest is the clean
schedule that the sweeps already measure. With ``+control_prog=3`` these runs
take a program that only the testbench's store holds: one write element, one
op per word. Every type's test cycles shrink by the same factor, so the
schedule keeps its shape. The launch counts of every run were the same as
under the ROM programs on the chip table and rand_a, and within two on
rand_d, where the random end delay (``+extra``) weighs more against the
shorter batches. ABORT (within 400 cycles of START) and the PAUSE rounds
(within about 1,000) still fall among the first batches. ``+max_cycles=N``
draws a random program, its enables and its budget again while their
scheduling bound is over N cycles.

.. list-table::
   :header-rows: 1
   :widths: 24 10 50

   * - test
     - table
     - stimulus
   * - ``sched_one_all``, ``sched_one_all_vl``
     - tb_one
     - every scenario and ten random programs, with the ROM programs;
       ``sched_one_all`` also stops any run at 200,000 cycles
       (``+watchdog``), where its longest run takes about 10,000; every
       scheduler test stops a run that overruns a bound worked out from its
       table (doc/scheduler.rst)
   * - ``sched_mix_all``
     - tb_mix
     - every scenario and ten random programs, with the ROM programs
   * - ``sched_mix_all_vl``, ``sched_mix_repair_vl``
     - tb_mix
     - the same (the second in repair mode) with ``+max_cycles=200000``,
       where the bound counts every memory at MAX_PASSES passes: about 0.75
       and 1.05 million cycles instead of 2.9 and 3.1 million. Compared
       point by point on their coverage files, the four scheduler ``_vl``
       tests together still reach every RTL line and branch point that they
       reached with the long programs. The four-state twins keep the long
       programs
   * - ``sched_chip_control``
     - chip
     - the control scenarios with ``+control_prog=3``: about 5 million
       cycles instead of 40 million
   * - ``sched_rand_a_control``
     - rand_a
     - the same: about 3.4 million cycles instead of 27 million
   * - ``sched_rand_d_all``
     - rand_d
     - every scenario with ``+control_prog=3``, and random programs whose
       bound is at most 2,000,000 cycles (one draw of 15.7 million cycles
       was taken out): about 12 million cycles instead of 35 million
   * - ``sched_tran_transparent``
     - tb_tran
     - selects 12 to 14 in transparent mode with their cycles against the
       specification's table of cycles per word (tf, tg, th), the mode
       errors and signature elements on SRAMs
   * - ``sched_chip_word_cycles``
     - chip
     - the cycle pass of selects 12 to 14 in transparent mode against the
       same table (spad, cache, buf, fifo), each run aborted after the pass
   * - ``sched_tran_pattern``, ``sched_tran_pattern_vl``,
       ``sched_mix_pattern``, ``sched_one_pattern``
     - tb_tran, mix, one
     - the program check's transparent pattern rules: 11 accepted and 27
       refused programs in both modes, then 20 to 60 random one-field changes
       of the accepted ones, each verdict against the testbench's own
       reference of the rules

Fuse tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 12

   * - test
     - builds
     - what it checks
     - review case
   * - ``fuse_load``
     - one, mix
     - power-up loads of arrays written with the model's encoder: empty,
       three images with a retire and a later image overriding an earlier
       one, a LENGTH bit that did not blow followed by a good image, a
       damaged check word and a stray marker, and four random arrays; the
       repair ports, FUSE_STATUS and ERROR.IMAGE_ERR against the model's
       decode; then March C- with the fused repairs in place
     - R4
   * - ``fuse_not_ready``
     - one
     - START by APB and by JTAG, then BURN, while a six-image load runs:
       refused with NOT_READY and FUSE_BUSY set; accepted once
       ``repair_ready`` is high
     - R3
   * - ``fuse_burn``
     - one, mix
     - BURN with nothing to burn; a first insertion; a second insertion that
       retires a fused spare row and loads new spares, merged with the first
       image at the next load; no room; a verify mismatch on a LENGTH bit
       that does not blow, a retry after it and a load that skips the short
       image. Every array word, BURN_RESULT, NEXT_WORD and ERROR.BURN_ERR
       against the model's burn
     - R4
   * - ``fuse_flow``
     - one
     - two test insertions on memory 0: a stuck cell, March C- in repair
       mode (REPAIRED after two passes), BURN of the registers read through
       RESULT_REPAIR_ROW and RESULT_REPAIR_COL against the model, system
       reset, load and a clean March C- with the fused repair; then a new
       stuck cell and the fused spare made faulty in the macro model,
       repaired again, burnt as a delta, and after the next reset both
       images loaded and March C- clean
     - R4, R7
   * - ``fuse_insert_merge``
     - one, mix
     - insertions on every repairable memory: a first one with three stuck
       cells in a word, which need a spare row, BURN, a power-up that loads
       the image into the registers and the monitors, a second insertion whose
       new fails take
       new spares beside the fused ones (which must stay), BURN of the delta
       after the first image, a third power-up with both images, a clean
       re-test and a BURN with nothing left. The new image is also decoded on
       its own and checked against the action rule of BURN
     - R4
   * - ``fuse_insert_retire``
     - one, mix
     - the fused spare row made faulty in three IOs: the analysis retires it
       and gives the row another spare row (on tc, with one spare row, one
       bad cell takes a spare column); the delta carries the retire, the
       next power-up shows the spare retired and off at the port, and the
       re-test is clean
     - R4, R7
   * - ``fuse_insert_retire_column``
     - one, mix
     - the same for a fused spare column on IO 5: with two spare columns (ta)
       four bad cells in it make the analysis retire it and move IO 5 to the
       other one, and with one spare column one bad cell takes a spare row;
       the next power-up shows the retire, and the re-test is clean
     - R4, R7
   * - ``fuse_insert_coupling``
     - one, mix
     - couplings whose aggressor lies in a fused spare row, and one whose
       victim does, added in a second insertion: the model shows that they
       fail March C- without repair, and with the spare row live the
       insertion is clean and BURN ends with NOTHING
     -
   * - ``fuse_burn_resets``
     - one
     - system reset in the payload of a burn (the partial image counted bad,
       the soft repairs gone, the next burn appended after it) and TRST
       during a burn (it runs to GOOD)
     -
   * - ``powerup``
     - one, mix
     - the clock held low from time 0 with ``rst_n`` low: ``efuse_rd``,
       ``efuse_pgm``, ``irq`` and ``repair_ready`` are 0 for 100 ns while the
       strobe flops behind them are still unknown (``+powerup_x``); then
       ``rst_n`` asserted with the clock stopped on a read strobe of the
       power-up load, and on a program pulse of a burn with ``irq`` high,
       each falling at once with no edge and no fuse blown. It also runs
       from a random two-state start and in Verilator, where only the
       unknown-value check is left out
     -
   * - ``powerup_jtag``
     - tb_rom
     - TCK held low from power-up until ``repair_ready``, then Test-Logic-Reset
       and REGACC: the first capture is not done with address and data 0, and
       two writes to BUDGET run (pending, then OK) and read back by JTAG and
       APB; the same after TRST with TCK running. It runs from an unknown
       start and from several random starts in both simulators, some of
       which leave a pending status stored in the bridge's TCK half
     -

The fuse tests take every expected array word, decode and burn result from
the model's encoder and decoder (doc/model.rst), and compare the repair ports
(enable and address of every spare) and RESULT_REPAIR_ROW and
RESULT_REPAIR_COL (with the retired bits) after each load. To give BURN repairs
that the fuses do not hold yet, they load an array with an extra image and
then put the array back to its earlier words, which only the testbench's
eFuse model can do, so these tests run the burn on repairs set up that way
and not on repairs found by a test in repair mode, except ``fuse_flow``.

Layout build test
~~~~~~~~~~~~~~~~~

The layout build has a testbench of its own (``dv/tb/pnr/tb_pnr.sv``),
because its top holds the macros. It runs on the RTL as the test
``pnr_march`` and on the synthesized netlist (``make pnr-gate-sim``), with
the platform's cell models and no timing, from unknown state. Its checks
come from the specification and from the stuck cells it places, not from
the C model.

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 12

   * - test
     - builds
     - what it checks
     - review case
   * - ``pnr_march``
     - pnr
     - ``pready``, ``pslverr``, ``irq``, ``repair_ready``, ``tdo_en``, the
       eFuse strobes and the spare enables of the repair port known on every
       clock from two clocks after reset release; March C- on all four
       memories done and passing; eleven stuck cells in the la memory's
       macro model (IO 7 in six rows, three IOs of row 20 and two single
       cells), a run in repair mode that ends with STATUS.PASS and that
       memory REPAIRED after at least two passes, the repair port pins
       equal to RESULT_REPAIR_ROW and RESULT_REPAIR_COL, every stuck cell
       under a live spare row or column, and a plain March C- re-test of
       it that passes; transparent March C- (select 12) on lb over random
       content written through the functional ports, plain and with
       INFIELD (grant 40 cycles after the request), every word unchanged
       after each run, one grant, no lb macro access while the grant is
       low and no grant error; two stuck cells on lb under March C- in
       full-log mode with ECC_LOG, giving five CE records whose syndromes
       are worked out from H and RESULT_ECC[0] = 5
     -

Diagnosis tests drain the log through one host and keep each memory's
records in the order they came out. At the end every memory's records are
compared one by one with the model's (``cmb_model_get_log``): same count,
nothing missing or extra, every field equal, VALID set and unused bits 0.
``log_path``, ``diag_repair_retest``, ``repair_spare_faults`` and
``repair_three`` take the session from the model's launch order
(doc/model.rst) and check RESULT_STATUS.SESSION and SESSIONS against it. The
other diagnosis tests take the session from RESULT_STATUS.SESSION, because
their holds or launches can meet within a few cycles. In full-log mode the count must also
equal the failing reads that the op monitor saw at the pins. While the log is
full the op monitors must see no op from 40 cycles after LOG_FULL was read
until CONTINUE, and every memory's op stream must still be the model's, op by
op. Retention faults are left out of the full-log runs of ``diag_faults``,
because a hold keeps a cell unwritten for longer than the model's clock counts
(doc/model.rst).

``diag_volume_apb`` and ``diag_volume_jtag_10k`` print a line starting
``FIGURE diagnosis`` with the fails logged in the busiest session (memory 0,
64 words, 23 iterations of 7 failing reads per word, 10,304 fails plus those
of its stuck-at cells), the records in all and the number of log fills. The
requirement (no record lost or duplicated at 10,000 fails per session through
the 32-entry log) is met when the test passes.

Cover points
~~~~~~~~~~~~

These are the events that the tests above must reach. Each is a labelled
``cover property`` in ``dv/checkers/cmb_cover.sv`` (or in the unit checker
named), bound into the unit that sees the event, and ``make coverage``
reports every label below as hit or missed. A point is hit when any instance
reached it in any test of the coverage run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - label
     - event
   * - ``c_program_ram_buf``, ``c_program_ram_fifo``, ``c_program_ram_rf``,
       ``c_program_ram_spad``, ``c_program_ram_ta``, ``c_program_ram_tb``, ``c_program_ram_tc``,
       ``c_program_ram_td``
     - a session that ends without ABORT with the user program selected and
       a memory of that type enabled
   * - ``c_program_mats_buf``, ``c_program_mats_fifo``,
       ``c_program_mats_rf``, ``c_program_mats_spad``, ``c_program_mats_ta``, ``c_program_mats_tb``,
       ``c_program_mats_tc``, ``c_program_mats_td``
     - a session that ends without ABORT with MATS+ selected and a memory
       of that type enabled
   * - ``c_program_march_buf``, ``c_program_march_fifo``,
       ``c_program_march_rf``, ``c_program_march_spad``, ``c_program_march_ta``,
       ``c_program_march_tb``, ``c_program_march_tc``,
       ``c_program_march_td``
     - a session that ends without ABORT with March C- selected and a
       memory of that type enabled
   * - ``c_read_latency_1_3``, ``c_fail_latency_1_3``
     - a latency-1 and a latency-3 collar read in the same cycle, and both
       compare a failing read in the same cycle
   * - ``c_rom_verdict_pass``, ``c_rom_verdict_fail``,
       ``c_rom_fail_record``, ``c_rom_aborted_pass``
     - a ROM collar gives a passing verdict, a failing verdict, a failing
       verdict with a signature record queued, and ends an aborted pass with
       no verdict
   * - ``c_paired_read_issued``, ``c_paired_read_edge_skip``,
       ``c_paired_read_fail``, ``c_pair_edge``
     - a two-port collar issues a paired read beside a write, issues a
       paired-element write alone because its neighbour lies past an edge,
       and compares a failing paired read; the address generator finds no
       neighbour at an edge
   * - ``c_tran_sig_mismatch``, ``c_tran_restore_compare``,
       ``c_tran_sig_record``
     - a transparent-capable collar finds an element signature different
       from its prediction, compares the signature of a restore pass, and
       queues a transparent signature record
   * - ``c_grant_stale_wait``, ``c_grant_timeout``, ``c_grant_lost``
     - a collar launched in INFIELD mode waits with its request low while a
       stale grant is high, times out, and sees its grant fall while it holds
       the macro
   * - ``c_tran_write_pattern``, ``c_tran_lead_previous``
     - a transparent write under a pattern other than solid, and a lead read
       of a march pass under a P or not P source
   * - ``c_tran_restore_latest``, ``c_tran_restore_resting``,
       ``c_tran_restore_sit_out``
     - a collar reads a restore word under the aborted pass's last write
       pattern, reads one under its resting pattern, and sits out a restore
       pass because its restore flag is low
   * - ``c_restore_pass``, ``c_restore_split``, ``c_restore_split_loop``
     - a context loads the restore pass of a transparent ABORT, one restore
       pass drops the ``written`` mark at the stop step, and one does so in a
       pass of a loop element
   * - ``c_timer_run``, ``c_timer_overrun``
     - a PERIOD expiry starts a run, and one is an overrun
   * - ``c_down_complement_buf``, ``c_down_complement_tb``
     - a descending pass with address complement on depth 1,536 (buf) and
       depth 40 (tb)
   * - ``c_down_complement_end``, ``c_up_fast_row_end``
     - the address generator ends a descending complement walk and an
       ascending fast-row walk (``cmb_addr_gen_checker``)
   * - ``c_down_reverse_checked``
     - a descending pass whose last address was compared with the ascending
       walk before it (``cmb_addr_gen_checker``)
   * - ``c_others_issue``
     - a context issues an op while another context of its group holds on
       its own queue threshold (``cmb_group_hold_checker``)
   * - ``c_mask_sat_out_buf``, ``c_mask_sat_out_tb``
     - a march element with masked writes that a context's walker drops for
       a batch of a type without a write mask (``cmb_cover_context``). A
       batch holds one type, so its collars never see such a pass
   * - ``c_background_set_0``, ``c_background_set_1``,
       ``c_background_set_2``, ``c_background_set_3``,
       ``c_background_set_4``, ``c_background_set_5``,
       ``c_background_set_6``, ``c_background_set_7``,
       ``c_background_set_8``, ``c_background_set_9``
     - a collar takes part in a pass with background set 0 to 9 (sets 8 and
       9 are the uCFdst and crCFdst sequences)
   * - ``c_hammer_count_0``, ``c_hammer_count_3``
     - a context plans a march element with hammer ops and a count of 0,
       or of 3
   * - ``c_retention_delay``, ``c_trst_in_delay``
     - a retention delay running, and TRST asserted during one
   * - ``c_pause_in_element_0``, ``c_pause_in_element_1``,
       ``c_pause_in_element_2``, ``c_pause_in_element_3``,
       ``c_pause_in_element_4``, ``c_pause_in_element_5``
     - PAUSE while a context runs element 0 to 5 of March C-
   * - ``c_abort_in_element_0``, ``c_abort_in_element_1``,
       ``c_abort_in_element_2``, ``c_abort_in_element_3``,
       ``c_abort_in_element_4``, ``c_abort_in_element_5``
     - ABORT while a context runs element 0 to 5 of March C-
   * - ``c_reset_in_element_0``, ``c_reset_in_element_1``,
       ``c_reset_in_element_2``, ``c_reset_in_element_3``,
       ``c_reset_in_element_4``, ``c_reset_in_element_5``
     - system reset while a context runs element 0 to 5 of March C-
   * - ``c_regacc_pending``, ``c_regacc_not_done``
     - a REGACC Capture-DR that shows pending, and one that shows not done
   * - ``c_apb_wait_after_reset``
     - an APB transfer waiting for ``pready`` in the first three cycles
       after reset
   * - ``c_error_program``, ``c_error_budget``, ``c_error_not_ready``,
       ``c_error_command``, ``c_start_while_busy``
     - START refused for each ERROR cause, and START refused while busy
   * - ``c_log_go_no_go``, ``c_log_first_fail``, ``c_log_full_log``
     - a session started in go/no-go mode, and a record written in
       first-fail and in full-log mode
   * - ``c_log_full``, ``c_log_continue``
     - the log fills, and CONTINUE resumes the groups
   * - ``c_repair_second_pass``, ``c_repair_third_pass``, ``c_repaired``,
       ``c_unrepairable_at_limit``
     - a re-test after soft repair, a third pass, a memory repaired after a
       re-test, and a memory that still fails at the pass limit
   * - ``c_repaired_after_retest``
     - a memory reported repaired at the end of its second pass
       (``cmb_ra_repair_checker``)
   * - ``c_unrepairable``, ``c_retire``
     - the analyzer finds a fail map unrepairable, and retires a faulty
       spare (``cmb_ra_checker``)
   * - ``c_fuse_read``, ``c_fuse_program``
     - the eFuse array read at power-up load, and a bit programmed by BURN
   * - ``c_rom_{mats,march,march_lr,lr_ucfdst,cm_ucfst,cm_rcfst,cm_crcfst,cm_ccfst,lr_crcfdst}_{adjacent,interleaved,subarray}``
     - a session that ends without ABORT with that ROM program selected and
       a memory of that organization enabled
   * - ``c_fault_{stuck_at,transition,addr_none,addr_multi,addr_alias,state_cpl,idem_cpl,disturb_cpl,read_disturb,retention,cr_state,cr_disturb,c_state}_{buf,fifo,rf,spad,ta,tb,tc,td}``
     - a session that ends without ABORT with a memory of that type enabled
       that holds a fault of that kind (``cmb_cover_faults``)
   * - ``c_ecc_record_log``, ``c_ecc_record_plain``
     - the central log takes a read record of a type with a code with
       ECC_LOG set, and one with ECC_LOG clear (``cmb_cover_ecc``, bound
       into the group at its ``cmb_log_if``)
   * - ``c_ecc_class_ce``, ``c_ecc_class_due``,
       ``c_ecc_class_miscorrected``, ``c_ecc_class_undetected``
     - such a record with ECC_LOG set names a codeword of class 1 or 2 with
       a nonzero syndrome, of class 3 with a nonzero syndrome, and of class 3
       with syndrome 0. Classes 1 and 2 with syndrome 0 cannot occur
   * - ``c_ecc_paired_record``
     - such a record of a failing paired read
   * - ``c_ecc_both_words``, ``c_ecc_one_word``
     - such a record of a type with two codewords names both as failing, and
       one failing beside a clean one
   * - ``c_ecc_saturated``
     - a group returns a result with an ECC counter at 65,535 on its
       ``cmb_rb_if``
   * - ``c_word_{saf,tf,cfin,ucfst,ucfid,ucfdst,rcfst,rcfdst,crcfst,crcfdst,ccfst}``
     - the same for an intra-word fault of that class that the program
       targets on the memory (``word_faults``). No ROM program targets rCFid

A label with braces stands for each of its choices, so
``c_word_{saf,tf}`` is ``c_word_saf`` and ``c_word_tf``. The fault kinds and
classes are chosen in the test code and reach no port of the design, so the
tests record them per memory in ``session_fault_kinds`` and
``session_word_classes`` (cleared by every model set-up), and the cover
module bound into ``tb_top`` samples them at the end of a session.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL, and the cover
points above, over the Verilator tests (the names ending in ``_vl``: the
top-level tests on both test builds and the unit tests). Every Verilator
model that ``dv/bin/run_tests`` builds carries ``--coverage-line
--coverage-user``, so each ``_vl`` run writes its coverage file into
``build/tests/<name>/``, in ``make test`` as well. Beside it the runner keeps
a result record: pass or fail, and a stamp of the tree (every source file
under ``rtl/`` and ``dv/``, the Verilator version and its flags) and of the
test's line in ``tests.list``.

``make coverage`` calls ``dv/bin/run_tests --coverage``, which takes every
``_vl`` test that has a record on the same tree from that record, failed
runs included, and runs only the ones without. In CI it follows ``make
test``, so it merges and reports and never simulates again. On a fresh clone
it builds the models and runs every ``_vl`` test itself.

``dv/coverage/report`` merges the files with ``verilator_coverage`` and
prints the figures of the files under ``rtl/``, per folder and in total, and
every cover point as hit, excluded or missed. The missed RTL points are
listed in ``build/coverage/misses.txt`` and the annotated sources are in
``build/coverage/annotate``.

Verilator decides what a point is. A line point is a block of statements
(an always body, a case item, a function body, the first arm of an
if-else-if chain) and a branch point is one arm of an if-else or of a ``?:``
operator. We count each point once per source position, and it is hit when
any build, parameter set or instance reached it. Code that the test builds
never elaborate, such as generate branches for the chip table only, has no
points, so it is not in the figures.

The target is 90% of the line points, 90% of the branch points, and every
cover point of the plan hit or excluded. The report fails when the target is
not met, and when the figures cannot be trusted:

* a ``_vl`` test failed or did not run, or its result record or coverage
  file is missing,
* a line of the results, of a coverage file or of the tool's summary cannot
  be read, or the report and the tool count a different number of points,
* an exclusion matches no point, or excludes a cover point that was hit or
  is not in the plan,
* a label of the plan has no point, or a point has no label of the plan.

Tests listed in ``dv/known_failing.list`` are named and left out of the
merge.

Every exclusion is a line of ``dv/coverage/exclusions`` with its reason. An
RTL rule names the source text rather than the line number, so an edit that
moves the line keeps the rule and an edit that changes or removes it makes
the report fail until the rule is updated. Code is excluded only where no
input can reach it after reset. Today these are the constant functions that
set a localparam (the compiler runs them once and simulation never does), and
the default items of state cases. Three state registers name every value
they can hold, and the others are reset to a named state and only ever move
to one, so their defaults are reached at most from the random start state of
a Verilator run before its first reset.

Two more kinds are excluded. Some arms guard a limit that the specification's
sizes keep out of reach, for example the saturation of IMAGES (a valid image
takes four words at least, so the array holds 64 of them) or a read of the
program RAM past element 31. Others test a parameter that is constant in every
Verilator build and changes only in the chip build, such as a scheduler of
more than four groups. The reason for each is on its line.

Figures
~~~~~~~

These are the figures of ``make coverage`` on this tree, over the 76
Verilator tests, with 113 line and 22 branch points excluded. All 214 cover
points of the plan were hit and none is excluded, and no line or branch point
was missed.

.. list-table::
   :header-rows: 1

   * - folder
     - line points
     - branch points
   * - access
     - 163 of 163 (100%)
     - 158 of 158 (100%)
   * - collar
     - 55 of 55 (100%)
     - 118 of 118 (100%)
   * - diag
     - 26 of 26 (100%)
     - 52 of 52 (100%)
   * - fuse
     - 84 of 84 (100%)
     - 110 of 110 (100%)
   * - group
     - 98 of 98 (100%)
     - 100 of 100 (100%)
   * - prog
     - 23 of 23 (100%)
     - 24 of 24 (100%)
   * - ra
     - 80 of 80 (100%)
     - 104 of 104 (100%)
   * - sched
     - 129 of 129 (100%)
     - 144 of 144 (100%)
   * - cfg, lib, pkg
     - 16 of 16 (100%)
     - 4 of 4 (100%)
   * - total
     - 674 of 674 (100%)
     - 814 of 814 (100%)

The missed points are listed in ``build/coverage/misses.txt`` after a run.

Formal proofs
-------------

SymbiYosys proves three invariants of the design at small sizes, each in a
harness of its own under ``dv/formal``. Every proved property of the design
is also written as concurrent SVA in the unit's bound checker, so each
simulation run checks it too (the unit READMEs give the names). Helper facts
about a harness's own registers, such as its delay lines or its per-stage
power account, are asserted in the harness only.

.. list-table::
   :header-rows: 1

   * - invariant
     - unit and harness
     - strength
   * - each element visits every address exactly once
     - address walk, ``dv/formal/addr_gen``
     - unbounded (abc pdr), depths 4 to 9 in CI and 16 in ``make formal-full``
   * - the running batches never exceed the power budget, repair passes
       included
     - scheduler, ``dv/formal/sched``
     - unbounded, in three layers: the launch rules and bookkeeping (abc
       pdr), the launcher's power account (k-induction, k = 1) and the
       budget from the account (k-induction, k = 1)
   * - a memory is never reported repaired while a fail of the pass is
       uncovered
     - redundancy analysis, ``dv/formal/ra``
     - unbounded for ta, tb and tc (k-induction, depth 2, with helper
       invariants)
   * - a memory is never reported repaired while a fail since START is
       uncovered, over a whole pass, its analysis, a soft repair and the
       whole re-test
     - collar repair passes on the formal-only type fa (8 x 4, one spare
       row and one spare column), ``dv/formal/ra/pass.sby``
     - bounded at 60 cycles (abc bmc3), 80 in ``make formal-full``; the
       cover reaches the end of the re-test at step 52

The scheduler harness lets ``retest`` come back free at every ``ctx_done`` in
repair mode and replaces the program check and the backfill limit by free
values (``dv/formal/sched/README.rst`` says why this only adds behaviour).
Its proof is split in three layers, each taking the ones below it as proved.
The launch rules and the bookkeeping (33 properties) are proved by abc pdr
with nothing assumed. The launcher's power account is proved by 1-induction.
It follows a weight from its context through the release pipeline back to
the free budget, with each stage kept as a sum over one group and the weight
on the contexts added up one context at a time, so that no induction step
adds more than a few terms. The budget then follows from the account in one
step. All three layers run in ``make formal`` for both builds. The bounded
checks of the free harness (24 cycles) are in ``make formal-full``.

The analyzer harness asserts helper invariants beside its four properties,
and all of them are proved together by k-induction at depth 2. The helpers
tie the analyzer's pick stages, sub-analyzers, ranking and winner to delay
lines of the harness's own view of the ports, so that the watched cell's
fail can be followed from the port to the solution
(``dv/formal/ra/README.rst`` lists them). The pick order, the sub-analyzer
counts and the distinct new spares are also asserted in the checker.

The repair-pass proof (``pass.sby``) stays bounded at 60 cycles in ``make
formal`` and 80 in ``make formal-full``. It runs a whole collar with its
address walk, compare, fail buffer, analyzer and repair register, and its
unbounded task (abc pdr) reached its 30 minute limit without helper
invariants. The analyzer's helpers were not carried over to it.

``make formal`` runs the tasks tagged ``ci`` in the three ``.sby`` files
through ``dv/formal/run_proofs``, at most two at a time (``FORMAL_JOBS``), and
``make formal-full`` those tagged ``full``. Each task has a time limit (8
minutes in CI, 30 in the full set). A task passes only when sby reports PASS;
a failure, an undecided proof, a time-out or an error fails the target. The
script prints one line per proof (name, engine, depth or "unbounded",
result, wall seconds, CPU seconds) and the wall time of the whole run. Work
folders and logs are in ``build/formal/<unit>/<task>``.

The times below are from one run of ``make formal`` on the shared 8-core
development machine under a load average of about 19. It passed every task
in 369 s of wall time at two tasks at a time, with 418 s of user CPU time
for the whole target (GNU time). The CPU times per task are the ones sby
reports. The longest task took 95 s of wall time, so ``make formal`` should
take about four minutes on an idle two-core machine. That figure is an
estimate from these times, and it has not been measured.

.. list-table:: ``make formal`` tasks (wall and CPU seconds from sby)
   :header-rows: 1

   * - task
     - engine
     - depth
     - result
     - wall (s)
     - CPU (s)
   * - ``sched/pdr_g2_c2``, ``pdr_g1_c4``
     - abc pdr
     - unbounded
     - proved
     - 78, 52
     - 42, 35
   * - ``sched/prove_g2_c2``, ``prove_g1_c4``
     - smtbmc bitwuzla
     - unbounded (k = 1)
     - proved
     - 95, 30
     - 62, 21
   * - ``sched/budget_g2_c2``, ``budget_g1_c4``
     - smtbmc yices
     - unbounded (k = 1)
     - proved
     - 10, 14
     - 6, 9
   * - ``sched/cover_g2_c2``
     - smtbmc yices
     - cover, 26 steps
     - all covers reached
     - 43
     - 24
   * - ``ra/pass_bmc_60``
     - abc bmc3
     - 60
     - pass
     - 68
     - 42
   * - ``ra/prove_ta``, ``prove_tb``, ``prove_tc``
     - smtbmc yices
     - unbounded (depth 2)
     - proved
     - 27, 4, 2
     - 20, 2, 2
   * - ``addr_gen/d4_m1``, ``d4_m2``, ``d5_m1``, ``d6_m2``, ``d7_m1``
     - abc pdr
     - unbounded
     - proved
     - 6, 7, 17, 36, 30
     - 4, 4, 6, 15, 13
   * - ``addr_gen/d8_m2_twist``, ``d8_m4_reverse``, ``d9_m1``
     - abc pdr
     - unbounded
     - proved
     - 69, 68, 45
     - 34, 34, 34
   * - ``addr_gen/cover_d6_m2``
     - smtbmc
     - cover, 24 steps
     - both covers reached
     - 3
     - 1

Earlier runs under a load average of 55 to 100 took several times as long,
and some tasks then reached their 8 minute limit (the two d8 address walks,
the scheduler cover and the bounded analyzer check of ta).

Running
-------

``dv/bin/run_tests top_`` runs every test here, ``dv/bin/run_tests
top_one_march`` one group of them. Logs are in ``build/tests/<name>/run.log``.
A test can be run by hand with the simulator wrapper, for example
``tools/sim -F dv/tb/tb_one.f --top tb_top --seed 1 +TEST=march``.

``make chip-sim`` runs the three parts of the chip test and the deep cCFst
efficiency run, outside CI, with logs in ``build/chip-sim/<name>/run.log``.
``make -j 2 chip-sim`` runs two of them at a time, and ``chip-sim-load``,
``chip-sim-repair``, ``chip-sim-burn`` and ``chip-sim-deep`` run one each.
``CHIP_ARGS`` passes ``+PROG=`` and ``+BUDGET=`` to the chip test.

Continuous integration
----------------------

``.ci/run`` runs on a clean clone with an empty ``HOME``: ``make lint``,
``make elab``, ``make test``, ``make coverage``, ``make formal`` and ``make
mutants``, and prints the wall, user and system seconds of each target (lines
starting ``ci time``). It calls ``make test`` with ``TEST_PROOFS`` empty,
because every quick proof that ``make test`` runs for a developer is also a
task of ``make formal``. ``make lint`` starts first and runs beside the
other targets with its own log (``build/ci/lint.log``), with one job on two
cores and two on more. ``make elab``, ``make test``, ``make coverage`` and
``make mutants`` follow one after the other and stop at the first failure.
``make formal`` comes last, because its task limits are wall-clock ones and
beside other work the solvers get too little of the machine. On two cores it
also waits for lint to end. The lint log is printed at the end, and a failure
in any target fails the run. CI must end within 120 minutes on an 8-core
machine and within 100 minutes on a 2-core machine with 24 GiB (``taskset -c
0,1``), and aims at 30 minutes on 8 cores.

``make lint`` has one target for each build's Verilator lint and for each
slang run, and CI calls it with ``-j 2``. The chip build's Verilator lint is
the long one: it runs on one core and takes about 8.3 GB, so it overlaps all
the others, and on a shared machine ``HEAVY_LOCK`` can put a lock command in
front of it. Each of the other lints takes under 0.4 GB (0.2 GB for the
Verilator lint of ``tb_mix``, 0.3 GB for slang on the chip build), so two at
a time stay well inside 24 GiB. Nearly all of the chip lint's time goes into
Verilator's conversion passes, which this Verilator runs in full even for
``--lint-only``. In a run with ``--stats`` on a loaded machine (558 CPU
seconds, 636 s wall), the data-flow graph passes took about 130 s, emit
46 s, the four name-linking passes about 85 s, and unroll, scope and gate
about 30 s each.

How the test runner spends its time
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/bin/run_tests`` runs as many tests at once as the CPUs it may use
(``-j``). Every run's wall and CPU seconds go into
``build/tests/times.tsv``, longest CPU time first, together with each
Verilator model build and each batch, and the runner prints the sum.

Four-state tests of the same file list and top share one compile, whatever
their seeds. The runner hands them to the simulator as a batch of at most
six, which runs them one after the other, each with its own seed, and writes
each test's output to its own ``build/tests/<name>/run.log``. A test prints
the same in a batch as alone (the 28 ``access_`` tests of ``tb_access`` and
``tb_regs`` were compared line by line). Tests started from a random
two-state state run alone, because the simulator compiles again for every
such run anyway. The 295 four-state tests make 82 jobs this way, against 139
when the seed also split the batches. Every simulator run stops at its
hundredth error. A run that logs that many has already failed, and a mutant
that floods the log with assertion errors (M60) now ends in seconds instead
of reaching the time limit.

A Verilator model is converted once per run and shared by all its tests.
One model converts at a time, and two models can be in flight, one
converting while the other compiles.

Each top-level model holds the bodies of its own build's Verilator tests
only. Every ``CMB_TEST`` body is a generate block that is built when its
name is in the testbench parameter ``BUILT_TESTS``, and the runner sets that
parameter to the ``+TEST=`` names of the model's rows in the test lists. The
parameter is empty in the simulator, which builds every body and compiles
in seconds. Before this, each of the six top-level models carried all the
test bodies, although ``tb_quad`` runs one of them and ``tb_pair`` three.
A model whose tests change is converted again. The runner also gives
Verilator ``--unroll-count 8``, because the fully unrolled loops of the
testbench's per-cycle budget check in ``tb_top.sv`` came to one function
of 10 MB of C++ in every top-level model. The testbench files carry no line
or branch counters (``coverage_off`` in a configuration file that the
runner writes beside each model), since the coverage report counts those of
``rtl/`` only. Cover properties are user points and stay. On ``tb_quad``
and ``tb_pair`` the RTL line and branch points of the Verilator tests were
the same points, hit and missed alike, before and after these changes, and
the tests printed the same results.

The per-cycle code is compiled at
``-O1`` and the start-up code at ``-O0``. The testbench's initial blocks,
which hold the test bodies, run once and also stay at ``-O0``: the runner
finds the files that hold them and writes ``opt.mk`` beside the model's
makefile, which compiles them with the start-up flags and precompiled
header. Files are split at 20,000 statements, because each one reads the
model's precompiled header (about 100 MB for ``tb_one``).

Verilator inlines a module task at every call site, and the top-level tests
call the host helpers and the JTAG driver thousands of times. We therefore
keep those task bodies in classes, ``host_tasks`` in
``dv/tb/tests/cmb_tb_host.svh`` and ``jtag_tasks`` in
``dv/tb/cmb_tb_jtag.sv``, which Verilator builds once, and the module tasks
of the same names only call them. Note that a module holding a class is not
inlined into its parent, so the random start state of a top-level model is
drawn in another order than before this change. The tests print the same
results, but three RTL points that only the old start state hit, once each
before reset, are no longer hit (``cmb_seq_walker.sv`` lines 276 and 331 and
the else branch at ``cmb_prog_store.sv`` line 192). Line 276 is reached by
``closure_first_fetch`` on ``tb_quad``.

Each model also compiles the same Verilator run-time files
(``verilated*.cpp``), about 25 CPU seconds. The runner keeps these objects
in ``build/vl/runtime`` under the hash of their compile command and copies
them into every later model whose command is the same. The unit testbench
``tb_addr_gen``, for example, took 80 CPU seconds to build before and 52
with the kept objects (``build`` rows of ``dv/bin/run_tests
addr_gen_small_vl --exact -j 2`` on the earlier tree, and of ``make coverage
COVERAGE_JOBS=2`` on this one).

The mutant runner (``dv/mutants/run``) copies ``rtl/``, ``dv/`` and
``tools/`` for each row of its table, changes the row's one line in the copy
and runs the row's test there with ``dv/bin/run_tests``. The copies link to
the tree's ``build/vl/runtime``, so a Verilator test in a copy would not
compile the run-time objects again. The simulator stops at a mutant's first
error (``SIM_ERROR_LIMIT``, tools/README.rst), because one error already
fails the test and so kills the mutant. The cycle watchdog of the testbench
reports its end as an error too. The table's tests are all four-state ones,
and most of a mutant's time is the compile of its own copy.

.. list-table:: Top-level model builds, CPU seconds
   :header-rows: 1

   * - Model
     - Before
     - After
   * - ``tb_top``, ``dv/tb/tb_one.f``
     - 983 (121 MB of C++, conversion 204 s and 5.4 GB)
     - 321 (44 MB, conversion 21 s and 0.3 GB)
   * - ``tb_top``, ``dv/tb/tb_mix.f``
     - about 1,290 (141 MB, conversion 264 s and 5.4 GB)
     - 439 (64 MB, conversion 50 s and 0.5 GB)

All were measured on a loaded shared machine. The figures after the
change are the ``build`` rows of ``build/tests/times.tsv`` from
``dv/bin/run_tests top_one_ --simulator verilator -j 2`` and
``dv/bin/run_tests top_mix_ --simulator verilator -j 2``. Before it,
``tb_one`` was measured the same way by ``dv/bin/run_tests top_one_mats_vl
--exact -j 2``.
For ``tb_mix`` the conversion figure comes from the model build log of the
last clean-clone CI run, and the C++ of that run's model, compiled again
with its own makefile and ``opt.mk``, took 1,024 CPU seconds. That compile
was restarted once and one file compiled twice, so the figure is slightly
high.

The smaller models also run faster. In ``tb_one`` the resume calls that
Verilator's scheduler makes for waiting processes went from 3,883 call sites
to 14. The 47 top-level Verilator tests took 394 CPU seconds in the two runs
above (256 for ``tb_one`` and 138 for ``tb_mix``), against 2,356 in the last
clean-clone CI run. The longest, ``top_one_jtag_slow_vl``, went from 734 to
103 CPU seconds.

The time limit of a test (``--timeout``, 1,200 s by default) counts CPU
seconds, and three times as many wall-clock seconds stop a run that waits on
nothing. A limit in wall-clock time alone failed ``top_mix_efficiency`` and
``top_mix_schedule`` on the shared machine, where they got 118 s and 2 s of
CPU time in 20 minutes.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were taken on the shared 8-core development machine while
other jobs kept its load average between 35 and 70 and its free memory often
under 2 GB, so wall times there are many times the CPU times and are not CI
figures. CPU seconds are the measure, and a 2-core time is computed from them
(CPU seconds over two, for work that keeps both cores busy).

The four-state tests ran with one compile per test in
``dv/bin/run_tests --simulator sim -j 2``: 155 tests in 4,314 CPU seconds
(71.9 minutes). The ten longest, in CPU seconds:

.. list-table::
   :header-rows: 1

   * - test
     - CPU (s)
   * - ``top_one_diag_volume_jtag_10k``
     - 461
   * - ``sched_chip_control``
     - 205
   * - ``top_mix_word_efficiency``
     - 155
   * - ``top_mix_diag_faults``
     - 109
   * - ``top_mix_log_hosts``
     - 105
   * - ``top_mix_word_faults_ccfst``
     - 93
   * - ``sched_rand_d_all``
     - 91
   * - ``pnr_march``
     - 91
   * - ``top_mix_word_programs_ccfst``
     - 88
   * - ``top_mix_diag_same_cycle``
     - 85

A compile takes about 5.6 CPU seconds of a ``tb_one`` test: the four tests
``top_one_mats``, ``top_one_march``, ``top_one_mats_faults`` and
``top_one_march_faults`` took 38 CPU seconds alone and 21 in one batch. The
batches save 75 of the 155 compiles, about 7 CPU minutes (computed). The 61
``top_one_*`` four-state tests took 999 CPU seconds in batches
(``dv/bin/run_tests top_one_ --simulator sim -j 2``, 12.7 minutes of wall time
at a load average of about 31) against 1,420 with one compile each in the
run above. Part of that difference is the heavier load of the earlier run,
which also raises CPU time.

C++ compile cost was sampled on files of the ``tb_one`` model, one GCC run
each without the precompiled header, so every figure holds about 20 s of
header reading. With the header a small file takes 2.2 s.

.. list-table:: CPU seconds per file
   :header-rows: 1

   * - file
     - kind
     - ``-O0``
     - ``-O1``
     - ``-O2``
   * - 0.15 MB
     - per-cycle
     - 19.6
     - 20.0
     - 20.3
   * - 1.0 MB
     - per-cycle
     - 24.0
     - 38.9
     - 104.5
   * - 1.9 MB
     - start-up
     - 24.7
     - 41.5
     - 52.9
   * - 3.1 MB
     - initial block
     - 37.0
     - 137.7
     - not run
   * - 4.9 MB
     - initial block
     - 51.4
     - 162.7
     - not run
   * - 6.7 MB
     - initial block
     - 72.2
     - 344.1
     - not run

On the address walk model, ``addr_gen_all_vl`` took 12.0 CPU seconds with
all C++ at ``-O0``, 4.0 with the per-cycle C++ at ``-O1`` and 6.1 with the
initial blocks left at ``-O0``. The build as the runner now does it took 157
CPU seconds. The random analyzer model ran 1,000 spad maps in 6.0 CPU
seconds at ``-O0`` and 4.3 at ``-O1``, and its build took 560 and 614 CPU
seconds.

Seven mutants (M01, M10, M15, M26, M50, M60 and M70) were all
killed, in 71 CPU seconds together, and M60 ended in 19 s of wall time. The
passing runs of the tests of the 77 rows in CI add up to 1,106 CPU seconds,
so the mutant run takes at most about 18 CPU minutes, and about 13 at the
sample's rate (computed). ``make formal`` no longer follows a second run of
the quick proofs, which saves about 4 CPU minutes (computed from the proof
table above).

A whole ``.ci/run`` on a clean clone, limited to two cores (``taskset -c
0,1``, so ``make`` and the runner take two jobs) with the chip lint under
``HEAVY_LOCK``, took 73.2 minutes of wall time and 135.8 CPU minutes (124.7
user, 11.1 system). Other jobs ran on the remaining six cores, and in its
first 25 minutes also on these two. The targets took:

.. list-table:: ``.ci/run`` on two cores
   :header-rows: 1

   * - target
     - wall (s)
     - user + system (s)
   * - ``make lint``
     - 566
     - 634
   * - ``make elab``
     - 19
     - 19
   * - ``make test``
     - 3,258
     - 6,450
   * - ``make coverage``
     - 10
     - 9
   * - ``make formal``
     - 210
     - 389
   * - ``make mutants``
     - 324
     - 643

On all eight cores of the same machine, otherwise idle, ``.ci/run`` took
15.1 minutes of wall time and 106 CPU minutes: ``make test`` 732 s, with
``make lint`` (908 s) and ``make formal`` (619 s) beside it, ``make elab``
17 s, ``make coverage`` 7 s and ``make mutants`` 107 s. The two-core run
was on the tree before the coverage-closure tests, the launcher's registered
``ctx_busy`` and the sequencer's loop-mark change joined; the closure tests
add about 40 CPU seconds.

The collision, random-program and tb_quad tests then joined. A two-core run
on the tree with the collision and tb_quad tests but before the ten
random-program tests took 76.3 minutes of wall time and 140 CPU minutes
(128.2 user, 12.2 system): ``make lint`` 485 s, ``make elab`` 12 s, ``make
test`` 3,477 s, ``make coverage`` 10 s, ``make formal`` 221 s and ``make
mutants`` 372 s. An eight-core run on the tree with all of them took 22.3
minutes and 161 CPU minutes (147.9 user, 13.0 system): ``make test`` 1,170 s
with ``make lint`` (1,156 s) and ``make formal`` (860 s) beside it, ``make
elab`` 21 s, ``make coverage`` 13 s and ``make mutants`` 133 s.

With the ROM signature test (35 top-level ROM tests, four scheduler tests on
tb_rom and twelve more mutant rows), an eight-core run on an otherwise idle
machine took 13.8 minutes (825 s) and 106 CPU minutes (97.4 user, 8.9
system): ``make test`` 728 s with ``make lint`` (632 s) and ``make formal``
(389 s) beside it, ``make elab`` 12 s, ``make coverage`` 6 s and ``make
mutants`` 76 s. An earlier eight-core run of the same RTL and tests took
17.1 minutes and 134 CPU minutes. On two cores (``taskset -c 0,1``) the same tree took 56.9
minutes (3,413 s) and 107 CPU minutes (97.5 user, 9.9 system): ``make
lint`` 361 s, ``make elab`` 13 s, ``make test`` 2,651 s, ``make coverage``
7 s, ``make formal`` 120 s and ``make mutants`` 257 s. Synthesis runs and
four-state tests used the other six cores of the machine during part of
that run.

Release 1.1 (the two-port test, 19 top-level tests on tb_pair, seven more
unit tests and 17 more mutant rows) took 56.8 minutes (3,407 s) and 107 CPU
minutes (97.6 user, 9.7 system) on two cores (``taskset -c 0,1``): ``make
lint`` 310 s, ``make elab`` 9 s, ``make test`` 2,685 s, ``make coverage``
6 s, ``make formal`` 134 s and ``make mutants`` 260 s. Synthesis, layout and
chip simulations used the other six cores during its first 20 minutes. The
same RTL and tests on all eight cores of an otherwise idle machine took 15.6
minutes (938 s) and 107 CPU minutes: ``make test`` 849 s with ``make lint``
(621 s) and ``make formal`` (451 s) beside it, ``make elab`` 10 s, ``make
coverage`` 6 s and ``make mutants`` 71 s.

Scheduler tests and mutants
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shorter scheduler stimulus (see the scheduler testbench above) and the
new tests of mutants M10 to M12 change the CPU time of these runs. The
earlier figures come from ``make test`` and ``make mutants`` in the last run
of ``.ci/run`` on an idle 8-core machine. The new ones come from
``dv/bin/run_tests sched_ -j 2`` and ``dv/mutants/run sched -j 2`` on the
shared machine at a load average of about 20, where the runs whose stimulus
did not change took up to 15% more CPU time than in CI
(``sched_chip_marchc_target`` 139 to 152 s against 142 s).

.. list-table:: CPU seconds
   :header-rows: 1

   * - run
     - before
     - after
   * - ``sched_chip_control``
     - 398
     - 73
   * - ``sched_rand_a_control``
     - 188
     - 39
   * - ``sched_rand_d_all``
     - 154
     - 71
   * - ``sched_mix_all_vl``
     - 121
     - 29
   * - ``sched_mix_repair_vl``
     - 126
     - 40
   * - mutants M10, M11 and M12 (watchdog of the test)
     - 394
     - 6
   * - mutant M14 (waived, survives ``sched_rand_d_all``)
     - 156
     - 72
   * - sum
     - 1,537
     - 330

The saving is about 20 CPU minutes, 12 of them in ``make test``. M10 to M12
stop the scheduler (a held launcher or a plan held in reset), so a test ends
only at its run watchdog. They were caught by the 50-million-cycle default
of ``sched_rand_d_all``, then by ``sched_one_all``, which sets 200,000, and
are now caught by the testbench's progress check at cycle 51 of the first
run of ``sched_one_all``, in about 0.3 CPU seconds each (``dv/mutants/run
sched``).

Top-level test time
~~~~~~~~~~~~~~~~~~~

In Verilator the top-level testbench simulates about 1,000 cycles of ``clk``
per CPU second whatever the test does, so a test costs what it simulates. A
JTAG access at 5 MHz takes about 15,000 cycles and one at 50 MHz about 1,500,
against a few cycles by APB. The longest tests spent most of their time on
JTAG read-back and on waits, and were cut where their point is reached
sooner, as their rows above say. ``repair_cases`` also waited 200,000 cycles
for a re-test that never came, because the soft repairs left by its TRST case
made the first pass clean and its system reset then fell after the run. It
now powers up before that case, so the reset lands in the re-test, and each
of its three waits fails when no re-test opens.

The Verilator figures below are CPU seconds of the last CI run on a clean
clone (``make test``) before the change, and of ``dv/bin/run_tests top_
--simulator verilator -j 2`` after it, at a load average of about 20. That
run took 1,389 CPU seconds for the 47 top-level Verilator tests, against
2,356 in the CI run. ``top_one_jtag_slow_vl`` and
``top_one_user_program_jtag_vl`` were cut further afterwards and took 130
and 163 CPU seconds alone (``dv/bin/run_tests --exact``) against 201 and 197
in that run. That run also held shorter fault tests (``march_faults`` with
four kinds a round and ``diag_faults`` with two rounds to a run), which
were taken back because they left three branch points of the redundancy
analysis unhit, and which took 83 CPU seconds less than the full ones. With
both corrections the 47 tests take about 1,367 CPU seconds (computed). The
two model builds took 1,119 and 1,205 CPU seconds in that run, before the
testbench's task classes made them smaller (see the model-build table
under How the test runner spends its time).

.. list-table:: CPU seconds of the shortened Verilator tests
   :header-rows: 1

   * - test
     - before
     - after
   * - ``top_one_jtag_slow_vl``
     - 734
     - 130
   * - ``top_one_user_program_jtag_vl``
     - 273
     - 163
   * - ``top_one_repair_cases_vl``
     - 183
     - 26
   * - ``top_one_log_path_vl``
     - 156
     - 56
   * - ``top_one_reset_trst_vl``
     - 62
     - 18

The four-state tests were run alone with ``tools/sim`` on the seeds of
``tests.list``, the tree before the change and the tree after it side by
side, one test at a time on the loaded machine. Each figure holds the test's
own compile, which a batch shares, and carries up to about 20% of noise, so
``top_one_user_program`` and ``top_mix_user_program``, whose changed part
is a few APB writes, came out slower.

.. list-table:: CPU seconds of the shortened four-state tests
   :header-rows: 1

   * - test
     - before
     - after
   * - ``top_one_jtag_slow``
     - 38
     - 20
   * - ``top_one_user_program_jtag``
     - 23
     - 18
   * - ``top_one_user_program``
     - 9
     - 12
   * - ``top_one_log_path``
     - 22
     - 18
   * - ``top_one_reset_trst``
     - 12
     - 9
   * - ``top_one_repair_cases``
     - 26
     - 16
   * - ``top_mix_user_program``
     - 55
     - 58
   * - ``top_mix_log_path``
     - 108
     - 94
   * - ``top_mix_repair_cases``
     - 57
     - 34
   * - all of the above
     - 351
     - 278

With the transparent in-field test (43 top-level tests on tb_tran, tb_deep
and tb_mix, unit benches for the collar, the group and the registers, and 23
more mutant rows), an eight-core run of ``.ci/run`` on a clean clone, with
other jobs of the machine beside it, took 58 minutes (3,475 s) and 368 CPU
minutes (285 user, 83 system) for ``make test``, of which the seven Verilator
model builds took 112 CPU minutes, with ``make lint`` (2,407 s) and ``make
formal`` beside it. Two scheduler proofs ran out of their wall-clock limits
there with a tenth of their time on a CPU, so ``.ci/run`` now runs the proofs
after the tests. ``make coverage`` then passed on that run's records. No
two-core run was made then.

CI time after the transparent tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We measured ``make test TEST_PROOFS=`` on the tree of that run (main at
``f3ff56c``) on the shared eight-core machine, at a load average of 25 to
40. It took 34.6 minutes of wall time and 145 CPU minutes (7,929 s user and
778 s system, ``/usr/bin/time``). Of the 144 CPU minutes that the runner
counted in ``build/tests/times.tsv``, the 20 Verilator model builds took 79,
the four-state batches 42, the single four-state runs 10 and the Verilator
tests 13. Each of the six top-level models took 480 to 660 CPU seconds and
155 to 235 MB of C++, although ``tb_quad`` runs one Verilator test and
``tb_pair`` three. Most of that C++ held the bodies of all the top-level
tests, which every model carried, and the rest held the unrolled per-cycle
budget check of ``tb_top.sv``, one function of 10 MB in each model.

These changes followed, each described above where the runner is:

.. list-table::
   :header-rows: 1

   * - change
     - effect
   * - A top-level model holds the test bodies of its own Verilator tests
       only (``BUILT_TESTS``)
     - ``tb_quad`` 235 MB of C++ to 96 MB
   * - Loops of more than eight passes stay loops (``--unroll-count 8``)
     - ``tb_quad`` 96 MB to 64 MB; the three ``tb_sched`` builds about 205
       CPU seconds each to about 50
   * - No line or branch counters in testbench files
     - ``tb_quad`` 64 MB to 58 MB
   * - Four-state tests of one build share a compile whatever their seeds
     - 139 simulator jobs to 82
   * - A mutant's simulation ends at its first error, which decides the
       verdict
     - ten rows (M01, M17, M50, M84, M94, M109, M144, M159, M174, M189)
       took 31.9 CPU seconds before and 27.5 after, run one at a time on one
       core, so most of a mutant's time is its own compile
   * - Lint beside the other targets on two cores, and the proofs last
     - lint no longer holds a core of its own while its longest part, the
       chip build's Verilator lint (about 420 CPU seconds), runs alone

With the first three together, the model builds take 29 CPU minutes instead
of 79, and the smaller models also run faster. The Verilator tests of
``tb_pair`` went from 36 to 26 CPU seconds (``top_pair_faults_full_vl``) and
from 11 to 7 (``top_pair_program_vl``) and printed the same results.

.. list-table:: Verilator model builds, CPU seconds
   :header-rows: 1

   * - model
     - before
     - after
   * - ``tb_top``, ``tb_one.f``
     - 560
     - 164
   * - ``tb_top``, ``tb_mix.f``
     - 661
     - 174
   * - ``tb_top``, ``tb_tran.f``
     - 572
     - 189
   * - ``tb_top``, ``tb_rom.f``
     - 551
     - 170
   * - ``tb_top``, ``tb_pair.f``
     - 482
     - 134
   * - ``tb_top``, ``tb_quad.f``
     - 638
     - 213
   * - ``tb_sched``, three file lists
     - 616
     - 143
   * - ``tb_ra``, ``tb_ra_random.f``
     - 240
     - 192
   * - the ten other unit models
     - 423
     - 380

Both columns come from ``build/tests/times.tsv`` on the loaded machine, the
first from the run above and the second from the eight-core CI run below.
In that run the Verilator tests took 10.9 CPU minutes and the four-state
runs 53 (49 in batches), about what they took before (13 and 52), since the
load of the machine moves CPU time by more than the compiles that the new
batches save. ``make coverage`` gave the same figures as before (99.6% of
line and 99.9% of branch points, 230 of 232 cover points), and every test
that passed before passed.

The four unit testbenches of ``tb_collar.f`` (``tb_collar_take_part``,
``tb_collar_pair``, ``tb_collar_tran`` and ``tb_collar_grant``) are still
four Verilator models of about 20 CPU seconds each. They are separate top
modules, and one model of all four would run all their tests at once. The
longest four-state tests were left as they are. The longest, the JTAG run of
``top_one_diag_volume_jtag_10k``, measures the diagnosis figure of the
requirements, and the long ``tb_mix`` tests compare every op with the
reference model.

.. list-table:: ``.ci/run`` on a clean clone of ``ci`` at ``3cfcc02``
   :header-rows: 1

   * - target
     - 8 cores, wall (s)
     - 8 cores, user + system (s)
     - 2 cores, wall (s)
     - 2 cores, user + system (s)
   * - ``make lint`` (beside the others)
     - 1,006
     - 474
     - 1,234
     - 536
   * - ``make elab``
     - 15
     - 8
     - 26
     - 15
   * - ``make test``
     - 1,545
     - 6,118
     - 2,736
     - 5,451
   * - ``make coverage``
     - 4
     - 4
     - 3
     - 3
   * - ``make mutants``
     - 204
     - 759
     - 301
     - 597
   * - ``make formal``
     - 289
     - 391
     - 133
     - 250
   * - whole run
     - 2,061 (34.4 minutes)
     - 7,285 (121 minutes)
     - 3,202 (53.4 minutes)
     - 6,321 (105 minutes)

The eight-core run (``CI=true bash .ci/run``) shared the machine with the
other jobs on it, at load averages between 13 and 88, so its wall time is
not that of an idle machine. The two-core run (``CI=true taskset -c 0,1 bash
.ci/run``) followed it on the same machine, while the load average fell
from about 17 to 2. When sampled, the two cores held only the run's own
processes. Both runs passed every target, with 426 tests passed and none
failed (the seven listed in ``dv/known_failing.list`` failing as known), all
147 mutant rows killed or waived and every proof passed. The total is
``/usr/bin/time`` of the whole ``.ci/run``. The two-core run took 53.4
minutes, within the 100 minutes of the requirements. Before these changes
``make test`` alone took 145 CPU minutes (above), which two cores need at
least 72 minutes of wall time for. The eight-core aim of 30 minutes was not
measured on an idle machine.


ECC at full size, transparent and repair runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``ecc_run_*`` tests run on ``tb_ecc``, where spad (4,096 x 144, two
(72, 64) codewords) and fifo (2,048 x 72, one codeword) are at full size,
beside the small ECC types ea and eb and two types without a code, tf and rf.
Every fault is a stuck-at bit. The test draws a plan from its seed: a few
words per memory, each with the bits stuck at 1 and those stuck at 0, and
hands the plan to the model, which drives the macro models from it.

The bits of each codeword are chosen for the class they must give. The test
draws bit sets of the wanted weight, with a check bit among them where asked,
until its own classifier returns the wanted class. The classifier builds H
from ``cmb_pkg::ecc_column`` and follows the class table of the
specification. For every planned fail vector it must agree with the model's
``cmb_model_ecc_class``, ``cmb_model_ecc_syndrome`` and
``cmb_model_ecc_field``, and the model's code sizes must match the type
table.

Since the faults are stuck bits on solid data, the plan also gives the fail
vector of every read. Under MATS+ and March C- a read of D fails in the bits
stuck at 1 and a read of not D in those stuck at 0, and the odd elements of
both programs read D. In a transparent run the first read already captures
the stuck value into the content, and both verify reads of the word (op 2
of elements 2 and 3 of select 12) expect its inverse. So every verify read
of a planned word fails in all of its stuck bits, whatever the content. From
this the tests work out each record's syndrome field and the four counters
on their own, and compare the top with them as well as with the model:
every record, RESULT_ECC[0] and RESULT_ECC[1] of every memory (0 on tf, rf
and memories not enabled) and the column-fail vectors.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12

   * - test
     - what it checks
     - review
   * - ``ecc_run_full``, ``ecc_run_first``
     - spad, tf, fifo and rf under MATS+ (March C- with ``+ECC_PROG=2``, as
       the Verilator runs use), four planned words on spad, five on fifo and
       two on tf and rf. Failing codewords carry 1 to 4 bits, check bits
       among them, in the classes CE, DUE, miscorrected and undetected, most
       spad reads fail in both codewords, and the four counters end at
       different totals under either program. ``ecc_run_full`` runs in full-log
       mode with ECC_LOG set, ``ecc_run_first`` in first-fail mode with it
       clear, where every type logs compressed syndromes. Results and records
       against the model, each record's syndrome field, the column fails and
       the counters against our own figures
     -
   * - ``ecc_run_tran``
     - select 12 in INFIELD mode on every transparent SRAM: stuck words on
       the first ea, eb, spad and fifo that give CE, DUE, miscorrected and
       undetected codewords, two stuck bits on tf, the second ea and eb
       fault-free. The run goes once with ECC_LOG set and once with it clear
       from the same content. Besides the checks of the transparent tests,
       every read record must be a verify read of a planned word with the
       classes of its stuck bits, two per word, every faulty memory must make
       signature records, and the second run's records must equal the
       first's except for the syndrome field of the read records
     - T4, T8
   * - ``ecc_run_abort``
     - select 12 on both ea and both eb, three of them with the same stuck
       bits in every word (CE and DUE, miscorrected, undetected). The ABORT
       is aimed with the model's issue cycles into the write gap of a step of
       the first eb: in element 2 in full-log mode with ECC_LOG set and
       clear, in element 3 in first-fail mode. Records are checked as in the
       transparent ABORT tests. Each memory's ops after the ABORT must go on
       with the model's stream to the end of its step, or of the next step
       since the pins lag the context, and then be one restore pass or
       nothing. The counters must hold every failing compared read, the
       verify reads after the ABORT included, and at least one of those must
       have made no record. A restore read is a first read and counts nothing
     - T4
   * - ``ecc_run_repair``
     - REPAIR_MODE with MAX_PASSES 2 under March C- on both ea and both eb.
       The first of each type has three bits stuck in one word and one IO
       stuck over three rows, and its re-test passes. The second eb has four
       bits stuck in a word and a bad cell in its spare row, the second ea a
       stuck IO and a bad cell in its spare column, so their re-tests fail and
       they end UNREPAIRABLE. The run goes with ECC_LOG set, then after a
       system reset with it clear. Results, repair registers and every record
       of both passes against the model, pass 1's syndrome fields against our
       own. With ECC_LOG set each record's classes must fit its syndromes and
       the counters must equal the classes summed over the records of both
       passes, which for a memory whose re-test passed is exactly what its
       plan gives for pass 1. With ECC_LOG clear the counters and the repair registers must
       equal those of the first run
     -

The plan's bits and addresses change with the seed. Each test has a
four-state run and a Verilator run, and the Verilator runs of
``ecc_run_full`` and ``ecc_run_first`` use March C-, which reads every word
five times. Measured with ``dv/bin/run_tests top_ecc_run_ -j 4``, the ten
runs took 148 CPU seconds: 76 for the four-state batch of five and 73 for the
Verilator runs, 45 of them in ``ecc_run_tran``, whose two runs of select 12
on spad take 102,461 cycles each. The ``tb_ecc`` Verilator model, which the
other ECC tests share, took 207 CPU seconds to build. An earlier run with
``-j 2``, before fifo had its fifth planned word, took 117 CPU seconds.
