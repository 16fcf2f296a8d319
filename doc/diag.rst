Diagnosis log
=============

Every collar puts its logged fails into a short queue of its own. Each group
has a collector that takes one entry per cycle from its collars' queues in
round-robin order and adds the memory number, and the central log
(``cmb_diag_log``) takes one record per cycle from the groups, also in
round-robin order, into a 32-entry FIFO that the host reads through the
register block. Nothing is ever dropped. When a queue runs short of room its
group's contexts hold, and when the log is full every context holds until the
host has drained everything and written CONTINUE. The rules seen at the
registers are in doc/interface.rst ("Diagnosis records").

.. list-table::
   :header-rows: 1

   * - module
     - where
     - contents
   * - ``cmb_fail_fifo``
     - one per collar
     - mode filter, fail queue, threshold flag
   * - ``cmb_fail_collect``
     - one per group
     - round-robin grant over the collars, four-entry output queue, group
       pending flag
   * - ``cmb_diag_log``
     - central
     - round-robin grant over the groups, 32-entry log, head register,
       LOG_FULL, CONTINUE, drained flag
   * - ``cmb_rr_arbiter``
     - one in each collector and one in the log
     - the registered round-robin grant

The log talks to the register block through ``cmb_diag_if`` (mode, pop,
CONTINUE and START out; head record, count, drained, full and ``clearing``
back). ``clearing`` is high from the START pulse until the log has cleared, and
the register block shows an empty log while it is high (doc/regs.rst, "Log
snapshots").

Fail queue
----------

The queue sits at stage 6 of the collar, where the comparator's result comes
out with its log tag (see doc/collar.rst). In a collar whose type has a code
(spad, fifo, lb, ea and eb) the result first passes the ECC stage and reaches
the queue from stage 7, a cycle later, with the codewords' syndromes and
classes in its syndrome field when ECC_LOG is set. A result is pushed when it
fails and the mode asks for it:

- full log: every failing result;
- first fail: the first failing result since the collar's ``test_en`` rose or
  since ``clear``, after which a ``logged`` flag blocks the rest of the
  session;
- go/no-go and the reserved mode: nothing.

A transparent-capable collar also offers the signature record of a failing
element compare (doc/collar.rst, "Transparent datapath"). It is pushed in
first-fail and full-log modes whatever the ``logged`` flag says, and it does
not set the flag, because first-fail filtering applies to read records only.
From ``aborting`` on in a transparent run the collar mutes the queue, and
neither kind of record is pushed.

The entry is built from the tag that travelled with the read, so its session
is the one captured at issue. A paired read of a two-port collar (the read
issued beside a write in an element with a pair relation) makes an entry like
any other read. Its address is the neighbour's logical address, its op index
is that of the write it was paired with, and its ``paired`` bit is set. The bit
is 0 in every other read entry and in the ROM's signature record, and 1 in
the signature record of a transparent element compare, which no read shares
because transparent runs have no paired reads. It travels in
``fail_entry_t`` through the queue, the collector and the log unchanged, and
the register block shows it as bit 19 of record word 1, beside the op index
(doc/interface.rst, "Diagnosis records").

The queue is a flop array with registered read
and write pointers and a count. ``valid`` and ``more`` are decoded from the
count. ``clear`` (START) empties it and rearms the first-fail flag.

Queue depth
~~~~~~~~~~~

The queue must take every fail that can still arrive once its threshold flag
is up, with the log stalled. The flag is a register, high in the cycle after
the count exceeds the slack S = 2. Its way to the contexts, and the way of the
last op back to the queue, is:

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - Y
     - ``threshold`` low at the collar output (count at most S); the group
       ORs the thresholds of each context's batch into that context's
       ``ctx_hold``
   * - Y+1
     - the sequencer's ``hold_q`` register still low, so a context may issue
   * - Y+2
     - ``hold_q`` high if the flag rose in Y+1, no issue from here on; the op
       issued in Y+1 is in the context's output register, which is the
       collar's cycle 0
   * - Y+2+5+L
     - that op's result is at stage 6 and is pushed at the end of the cycle

So after any cycle Y with the flag low, at most the results of cycles Y to
Y+7+L arrive before the flag drops again, which is 8+L pushes on top of at
most S entries. The depth is therefore S+8+L.

A transparent-capable collar also queues signature records, at most one per
pass. Its record is pushed 6+L cycles after the pass's final op, one
cycle after that op's own read result, in the slot of the next pass's first
read, which is a lead read and pushes nothing. So its pushes never exceed one
per cycle, but the last op issued in Y+1 can still give a push in Y+8+L,
which is 9+L pushes on top of S entries. Its queue is therefore one entry
deeper, S+9+L.

A collar whose type has a code pushes its read results from stage 7, in cycle
Y+2+6+L for the op of Y+1, so its queue needs one entry more again. Its
signature record moves a cycle later with the reads (cycle 7+L after the
final op) and keeps the slot of the next pass's lead read. The depth is
therefore S+8+L, plus one for a transparent-capable type, plus one for a type
with a code. The queue takes the two extra entries from its ``SIGNATURE`` and
``ECC`` parameters, which the collar sets to ``is_transparent(TYPE)`` and
``has_ecc(TYPE)``. The threshold is S+1 = 3 entries and an entry is 63 bits
in every case:

.. list-table::
   :header-rows: 1

   * - read latency L
     - depth S+8+L
     - transparent-capable, +1
     - with a code, +1
     - transparent-capable with a code, +2
   * - 1
     - 11 (rf, ta, td, la, lc, ld)
     - 12 (tf)
     -
     - 13 (fifo, ea, lb)
   * - 2
     - 12 (tc, te)
     - 13 (buf, tg)
     -
     - 14 (spad)
   * - 3
     - 13 (tb)
     - 14 (cache, th)
     -
     - 15 (eb)

The slack of 2 lets a single collar that fails on every read keep its
queue below the threshold, since the collector takes an entry two cycles after
it is pushed. Note that the stages counted are the collar's six stages (seven
with a code, doc/collar.rst), the context's output register and the
sequencer's hold input register. A stage added on any of these paths needs a deeper queue, and the
overflow assertion in ``cmb_fail_fifo_checker`` will catch it. The design
review's case R11 (every read failing at latency 3 while the log is full) is
exactly this bound.

An rf collar adds 11 x 63 = 693 flops. The chip's 192 queues hold 2,448
entries (48 spad at 14, 32 cache at 14, 16 buf at 13, 32 fifo at 13 and 64 rf
at 11), about 154,000 flops, which is more than the plan's estimate of 500 per
collar. The ``paired`` bit adds one flop per entry.

Fail collector
--------------

The collector grants one collar per cycle in round-robin order, starting after
the last winner. The grant is made by ``cmb_rr_arbiter``, which the central log
uses too. A queue that holds an entry therefore waits at most
NUM_COLLARS-1 grants to other queues of its group before its own. For example,
in a group of four with queues 1, 2 and 3 all holding entries, the grants go
1, 2, 3, 1, 2, 3 and never 1, 2, 1, 2.

The grant is a register (``pop``), so the collar's queue pops in the cycle
after the choice and the collector muxes the head entries by the one-hot grant
into its output queue. Because the queue sees ``pop`` one cycle
late, a collar granted in cycle t may be granted again for t+1 only if its
``more`` flag shows a second entry. This keeps one collar at full rate without
granting an empty queue.

The output queue has four entries. A grant is made only when the entries
held, plus the one already granted, leave room for it, so the output queue
never overflows and the collector stalls (and the queues behind it fill)
when the log stops taking records. The memory number is
``GROUP x NUM_COLLARS + collar``, a constant per input.

The group's ``pending`` flag, registered, is the OR of: a collar queue not
empty, a grant or an entry in the output queue, and the sequencer's
``stopped`` flag being low (doc/group.rst). ``stopped`` covers every op
between a context and the fail result, and it is low for two cycles after the
last collar went idle, so a fail leaving stage 6 (stage 7 in a collar with a code, whose ``busy``
covers stage 6) is counted by ``stopped`` until it is in its queue.

Central log
-----------

The log grants one group per cycle in the same way (``ready`` is the
registered grant, ``more`` allows back-to-back grants of one group), so a
group with a record waits at most NUM_GROUPS-1 grants of other groups, and
writes the record into a 32 x 71 bit flop array. A grant is made only while
the count plus the grant in flight is below 32, so the count stops at exactly
32. The head record is kept in a register that is reloaded whenever the
head changes, which keeps the 32:1 read mux off the register block's read
path.

``full`` (STATUS.LOG_FULL) sets in the cycle after the count reaches 32 and
is the log's ``hold`` to every group. It clears on CONTINUE when ``drained``
is set, or on START. ``full_event`` is high in the cycle it sets, for
IRQ_STATUS.LOG_FULL. ``drained`` is the count at 0 with no grant in flight and
no group ``pending``. Each group's ``pending`` lags its state by a cycle, but a
record always shows up in the next place in the same cycle that it leaves the
last, so ``drained`` never has a gap.

Holds
~~~~~

A context holds when any of its hold sources is high: the scheduler's
PAUSE or ABORT hold, the log's ``hold`` and the OR of the queue thresholds
of the collars in its own batch. A threshold never holds the other contexts
of the group, since their ops do not reach that queue. The log's hold is
registered once in the group and again in the sequencer, so a context issues nothing from the second cycle after ``hold``
rises at the log (cycle F+2), its last op reaches the collar in F+2 and the
pins in F+4. The threshold hold takes one register less, because it is
already a register in the collar.

START and reset
~~~~~~~~~~~~~~~

START clears the collars' queues and the collectors through the group's
``clear`` (two cycles after the CTRL pulse: the scheduler's ``test_start``
register, then the group's). The log delays its own copy of START by the same
two registers, so every part empties in the same cycle and no record can move
between a cleared and an uncleared part. A system reset clears everything in
the same way. The log has no TCK-side state.

Timing
------

Every path crossing the group's floorplan or the chip starts and ends at a
register: the collars' ``valid``, ``more``, ``entry`` (read by a registered
pointer) and ``threshold``, the collector's ``pop``, the group's ``valid``,
``more``, ``record`` and ``pending``, and the log's ``ready`` and ``hold``. The
longest logic in one cycle is a round-robin pick over 24 requesters (two
find-first-one of 24 bits) into the grant register, and the 24:1 AND-OR mux
of 63-bit entries into the collector's output queue.

Assertions
----------

The checkers are in ``dv/checkers/cmb_diag_checker.sv``.

.. list-table::
   :header-rows: 1

   * - checker
     - bound to
     - rule
   * - ``cmb_fail_fifo_checker``
     - ``cmb_fail_fifo``
     - no push into a full queue (the depth bound), no read record and
       signature record in one cycle, no pop of an empty queue,
       no push outside the logging modes
   * - ``cmb_fail_collect_checker``
     - ``cmb_fail_collect``
     - at most one pop per cycle and only with ``valid``, no second pop of a
       one-entry queue, the output queue never overflows, ``ready`` only
       with a record
   * - ``cmb_diag_hold_checker``
     - ``cmb_group``
     - no op leaves a context two cycles after a threshold of a collar in its
       batch, or two cycles after the group's registered log hold
   * - ``cmb_diag_log_checker``
     - ``cmb_diag_log``
     - at most one grant per cycle and only with ``valid``, no write into a
       full log, LOG_FULL sets only after 32 records and always then, clears
       only on START or CONTINUE with ``drained``, the head is stable without
       a pop and 0 in an empty log, a signature record is never paired
   * - ``cmb_diag_rr_checker``
     - ``cmb_fail_collect``, ``cmb_diag_log``
     - a requester with an entry waits at most N-1 grants of the others,
       counted from ``valid``, ``more`` and the grant register alone
   * - ``cmb_rr_arbiter_checker``
     - ``cmb_rr_arbiter``
     - the grant is one-hot, goes only to a requester that still holds an
       entry, and was chosen with room and against a queue that was not
       emptied by the grant before

Synthesis
---------

Units alone at the slow corner, from ``make synth-unit SYN_LIST=rtl/chip.f
UNIT=... PARAMS=...`` on release 1.1:

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - cells
     - flops
     - worst setup slack
   * - ``cmb_diag_log``
     - chip (8 groups)
     - 8,847
     - 2,380
     - 434.5 ps
   * - ``cmb_fail_collect``
     - ``GROUP=4`` (24 collars)
     - 2,068
     - 334
     - -16.1 ps
   * - ``cmb_collar`` with its queue
     - ``TYPE=1`` (cache, 13 entries)
     - 21,368
     - 3,369
     - 257.3 ps
   * - ``cmb_collar`` with its queue
     - ``TYPE=4`` (rf, 11 entries)
     - 12,259
     - 2,362
     - 397.1 ps

The collector alone misses because the unit constraints give its queue flags
30% of the period outside. In the chip those flags come from the collars'
queue counters in the same group, and the whole chip in one run (``make
synth BUILD=chip``) gives every collector 261.6 ps or more at the same
round-robin endpoint. The fail queues hold 153,776 flops in that run, 654 to
898 per collar.

Verification
------------

The top-level tests ``top_one_log_path``, ``top_one_log_path_vl`` and
``top_mix_log_path`` (dv/tb/tests/cmb_tb_tests_log_path.svh) run March C- with
random stuck cells in full-log mode through APB (the log fills and is
continued), in first-fail mode through JTAG and in go/no-go mode, then MATS+
with every read of the last group failing (4,256 records and 106 CONTINUE
cycles on tb_mix). They compare
every record of each memory with the model field by field, under the session
that the model's launch order gives, and the SESSIONS register. A last run
under the March LR word test adds loop iterations. Mutant M60 runs against ``top_mix_log_path``.

The round-robin bound needs a waiting queue beside two busy ones, which the
dense run does not give on tb_mix. There a group has three collars, and in the
dense run collar 0 of the last group never held an entry while collars 1 and
2 did. ``top_one_log_fairness``, ``top_one_log_fairness_vl`` and
``top_mix_log_fairness`` therefore make every read of the first 64 words of
collars 1 to 3 of group 0 fail (of collars 1 and 2 on tb_mix), and then of
every collar, in full-log mode, with the log filling and being continued. The
program is a single element that writes each word and reads it three times.
A ROM program would not do on tb_mix, because the memories of a group run in
step (they launch together and share every hold) and each ROM program starts
with a write pass as long as the memory, so under MATS+ tb's reads (ops 40 to
199) are over before rf's begin (op 256) and rf's before buf's (op 1,536).
With reads from the second op on, the three memories fail in the same cycles.
``cmb_diag_rr_checker`` checks the bound above, and the test also fails if a
run with three or more failing collars never had three queues holding entries,
so that it cannot pass without the contention it is for (1,261 and 2,986 such
cycles in the two runs of ``top_one_log_fairness``, 3,956 in the second run of
``top_mix_log_fairness``). Mutants M91 to M96, drawn on the lines of the
shared arbiter and its hook-up, run against ``top_one_log_fairness``.

``top_one_log_snapshot`` (dv/tb/tests/cmb_tb_tests_log_snapshot.svh) walks
through the snapshot rules of the register block with APB and JTAG on one
log. It fills the log in full-log mode, lets both masters snapshot the same
head, pops it by JTAG, checks that APB still reads the rest of its own
snapshot and that its pop is refused, pops twice by APB after one read, and
checks that a pop without a snapshot (before any record, and after an
accepted START) is refused. The records taken by accepted pops and the rest
of the log, drained as usual, are then compared with the model as in
``top_*_log_path``, so a record lost or taken twice fails the test. Mutants
M97 to M102 run against it. The accesses are issued one at a time, and
``top_one_log_hosts`` and ``top_mix_log_hosts``
(dv/tb/tests/cmb_tb_tests_log_hosts.svh) cover two hosts draining at full
rate: APB and JTAG drain about 2,000 records at once, and every record the
model predicts must be taken whole by exactly one accepted pop.
