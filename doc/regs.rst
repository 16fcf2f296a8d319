Register block and program store
================================

The register block sits between the two bus masters (the APB slave and the
system side of the JTAG bridge) and the rest of the design. It takes one
access at a time, decodes it, applies the refusal rules of the specification
and answers on the master's ``cmb_reg_if``. Commands leave as one-cycle pulses
on ``cmb_ctrl_if``, and the configuration registers drive that interface as
held values. The program store next to it holds the program RAM and the
built-in ROM, and serves elements to the scheduler and to every group. The
register map itself is in the interface specification (doc/interface.rst) and
is not repeated here.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``cmb_regs``
     - refusal rules, configuration registers, read data and the access
       sequence
   * - ``cmb_regs_decode``
     - the register an address names, and whether it is read-only or refused
       while busy
   * - ``cmb_regs_control``
     - command pulses, the pending START, ERROR and IRQ_STATUS, GRANT_ERRS
   * - ``cmb_period_timer``
     - PERIOD, the expiry count, TIMER_RUNS and TIMER_OVERRUNS
   * - ``cmb_regs_pkg``
     - the decoded register names and the CTRL, ERROR and IRQ_STATUS bits
   * - ``cmb_reg_arbiter``
     - the choice between APB and JTAG, and the latched access fields
       with the granted master
   * - ``cmb_regs_snapshot``
     - each master's snapshot of the log's head record and its live flag
   * - ``cmb_results_window``
     - the memory-to-group table, the readback request and the stored result,
       ECC counters included
   * - ``cmb_prog_store``
     - program RAM, read-port arbiter and element read pipeline
   * - ``cmb_prog_rom``
     - the constant table of built-in programs

Register accesses
-----------------

A master raises ``req`` with its fields and holds them until ``ack``, which is
a one-cycle pulse with ``rdata`` and ``err`` valid in the same cycle. The
master drops ``req`` in the cycle after ``ack``. Both masters share one
``rdata`` and ``err``, which are only meaningful in the cycle of their own
``ack``.

We count cycles from the cycle in which the arbiter sees the request and
grants it (cycle 0). The fields are latched at the end of that cycle, decoded
and checked in cycle 1, and every effect of the access (a register write, a
command pulse, an ERROR bit) is registered at the end of cycle 1. So when the
master sees ``ack``, the write has already happened.

.. list-table::
   :header-rows: 1

   * - access
     - ``ack`` in cycle
   * - register read or write, refused access
     - 2
   * - program RAM read
     - 4
   * - accepted RESULT_SEL write
     - L + 4, where L is the group's readback latency
   * - START, BURN and the other commands
     - 2, with the command pulse on ``ctrl`` in the same cycle

The arbiter grants APB when both masters request in the same cycle. A master
holds its request low for the cycle after its ack, and the arbiter is free
again in that very cycle. So a JTAG request that waited behind an APB access
always wins the next grant, and JTAG never waits for more than one APB access.
We need no turn state for this, but the rule relies on the masters keeping the
protocol, which the checker asserts. ``ack`` is also gated by ``rst_n``, so no
access completes in the first cycle of a system reset.

Refusal rules
-------------

The checks run in this order, and the first that matches decides. A refused
access answers ``err`` with ``rdata`` 0 and changes nothing except the ERROR
bit named in the table.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - address not in the map (reads and writes)
     - refused
   * - write to a read-only register
     - refused
   * - write with any ``strb`` bit low
     - refused
   * - write to MODE, BUDGET, PROG_SEL, MEM_EN, GRANT_TIMEOUT or PROG_RAM
       while busy
     - refused
   * - write to FUSE_PULSE while a burn runs
     - refused
   * - RESULT_SEL write with bits 7:0 not below the number of memories
     - refused
   * - LOG_POP write with bit 0 set while the writing master's snapshot is
       not live
     - refused
   * - CTRL write that is not exactly one of bits 5:0, with bits 31:6 zero
     - refused, ERROR.CMD_ERR
   * - START or BURN before ``repair_ready``
     - refused, ERROR.NOT_READY
   * - START or BURN while busy or while a burn runs
     - refused
   * - anything else
     - accepted

Note that a CTRL write of bit 7 alone counts as a bad command (CMD_ERR),
because it does not name one of the six commands. Bits of a writable register
that the map does not define are dropped, and bits 1:0 of the address are
ignored. Reads of CTRL return 0 without an error.

BUSY after START
~~~~~~~~~~~~~~~~

The scheduler raises ``ctrl.busy`` a cycle or more after the start pulse. To
avoid a window in which a second START or a configuration write could slip
in, the block keeps its own pending flag from the accepted START until it sees
``ctrl.busy`` high, or a ``prog_err``, ``budget_err``, ``mode_err`` or
``done_pulse`` from the scheduler. STATUS.BUSY and every busy check use the OR
of the two. A scheduler that answers START with none of these signals would
leave BUSY set, so it must give one of them for every start pulse. A START
from the period timer sets the same flag and sends the same pulse.

Errors and interrupts
~~~~~~~~~~~~~~~~~~~~~

ERROR.PROG_ERR, BUDGET_ERR and MODE_ERR set on the scheduler's pulses,
GRANT_ERR on any cycle with a nonzero ``ctrl.grant_events``, BURN_ERR and
IMAGE_ERR on the fuse controller's pulses, and NOT_READY and CMD_ERR on
refused commands. IRQ_STATUS.ERROR sets on every such event,
even when the ERROR bit was already set, so a new error after the host cleared
only IRQ_STATUS still raises the interrupt. IRQ_STATUS.DONE sets on
``ctrl.done_pulse``, and IRQ_STATUS.LOG_FULL each time STATUS.LOG_FULL sets.

Both registers are write-one-to-clear. When an event and a clear of the same
bit fall in the same cycle, the event wins, so no event is lost. ``irq`` is a
register of ``|(IRQ_STATUS & IRQ_EN)`` and follows IRQ_STATUS by one cycle.

Transparent mode and grant events
---------------------------------

MODE.TRANSPARENT, MODE.INFIELD and GRANT_TIMEOUT are held on ``ctrl`` like
REPAIR_MODE, and all three are refused while busy, so they cannot change
under a run. GRANT_TIMEOUT resets to 0x1000, and a 0 is passed on unchanged,
since the rule that 0 acts as 1 belongs to the deadline counter.

The scheduler sums the grant events of all groups into ``ctrl.grant_events``,
a registered count of the events of one cycle. GRANT_ERRS adds that count
every cycle and stops at 255. It clears in the cycle in which a START (from
the host or the timer) is decoded, and the events of that cycle are dropped
with the old value, because they belong to the run before. STATUS.PASS is
read as DONE without ABORTED or FAIL, and with GRANT_ERRS 0 and no grant
event in the read's own cycle. So a run that saw any grant event never
passes, even when GRANT_ERRS has saturated.

Period timer
------------

The timer counts cycles and units separately, a 16-bit cycle count that wraps
every 65,536 cycles and a 16-bit unit count compared with PERIOD minus one,
which is registered at the write. The expiry itself is a register set one
cycle ahead, so the decision below starts from a flop and not from a 32-bit
compare. A PERIOD write restarts both counts, and a period of 0 holds them.

A PERIOD write decoded in cycle W expires in cycles W + k x PERIOD x 65,536
for k = 1, 2 and so on. An expiry in cycle E starts a run when all of these
hold in E:

- BUSY reads 0 (the scheduler's busy and the pending START);
- FUSE_BUSY reads 0 and ``repair_ready`` is high;
- IRQ_STATUS.DONE and STATUS.ERROR read 0, with the events of cycle E
  included as a read would show them;
- LOG_STATUS.COUNT reads 0;
- no CTRL write is accepted in E.

The start is then exactly that of a host START decoded in E. The START pulse
goes out in E + 1, the pending flag sets, and the results window, GRANT_ERRS
and the log clear as for the host. The program, budget and mode checks run in
the scheduler as usual and report through ERROR. The expiry counts in
TIMER_RUNS, and any other expiry counts in TIMER_OVERRUNS. Both stop at
65,535 and clear only at a system reset.

The last condition goes further than a START write. An expiry in the cycle of
an accepted BURN would start a test beside the burn, and a host that writes
ABORT or PAUSE at that moment expects no run to follow, so we count any
accepted command there as an overrun. A START write accepted in E is the
host's own run, so the host's START pulse goes out in E + 1 and the expiry
counts as an overrun. One decoded in E + 1 finds BUSY set and is refused.

For example, with PERIOD 1 written in cycle 1,000, the first expiry comes in
cycle 66,536. If the run it starts has ended by cycle 132,072, DONE is still
set then, and the second expiry is an overrun. Once the host has cleared
IRQ_STATUS.DONE, the third expiry in cycle 197,608 starts the next run.

Log snapshots
-------------

Each master has its own snapshot of the log's head record, so two hosts can
drain the log at once without tearing a record. A LOG_DATA0 read (``take``)
copies words 1 and 2 of the head, as the register map lays them out, into
the reading master's snapshot and sets its live flag if the log holds a
record. Word 0 comes straight from the log's head register and is not kept.
LOG_DATA1 and LOG_DATA2 are then read from the snapshot. A LOG_POP with bit 0
set is accepted only while the writing master's live flag is set, and an
accepted pop clears both live flags in the same cycle that it is decoded. The
log itself pops one cycle later, on the registered ``pop``, which is still
before the next access is decoded.

For example, APB reads LOG_DATA0 and JTAG then reads and pops the same
record. JTAG's pop clears APB's live flag, so APB's next LOG_POP is refused,
while its LOG_DATA1 and LOG_DATA2 reads still return the record it started on.

START needs care. The log clears two cycles after the command pulse, to match
the collars' queues (doc/diag.rst), and until then its head and count still
show the records that START removes. The log therefore reports ``clearing``
from the pulse to its clear, and the register block shows an empty log
(LOG_DATA0, LOG_STATUS.COUNT, LOG_FULL) and clears both live flags while it is
high. The only access that can be decoded in that window is the other
master's, in the clear cycle itself.

Results window
--------------

A RESULT_SEL write of memory m looks up m's group and collar in a constant
table built at elaboration (m = g x NUM_COLLARS + c), so there is no divider.
The window then sends a one-cycle ``req`` on that group's ``cmb_rb_if`` with
``collar``, which stays valid until the answer. The group may answer after any
number of cycles with ``rsp_valid`` and ``rsp``. Only the target group's answer
is taken, and the write is acknowledged two cycles later. The window has no
time-out, so a group that never answers stalls the register block.

The window keeps the fetched result until the next fetch. It clears to 0 when
START is accepted, because START clears every memory's results. A RESULT_SEL
write while busy is served normally and returns the result as it stood when
the group answered.

For example, on the chip table a write of 100 to RESULT_SEL fetches group 4,
collar 4. RESULT_STATUS then reads TESTED in bit 0, FAIL in bit 1,
GRANT_TIMEOUT and GRANT_LOST in bits 8 and 9 and the session in bits 25:16, and RESULT_COLFAIL[0] to [7] read the 256-bit
column-fail vector, of which a memory uses its own width. A ROM has no
column-fail vector, so the same words read its signature register, with the
bits above the ROM's width at 0.

ECC log and counters
~~~~~~~~~~~~~~~~~~~~

MODE.ECC_LOG (bit 7) is a held bit like the rest of MODE and is refused while
busy. It does not go to the scheduler. The block drives it on
``diag.ecc_log``, and the log and each group's collector register it once on
its way to the collars, exactly as they register ``diag_mode``. A collar
therefore sees a MODE write three cycles after the cycle in which the write is
decoded, long before any record of the next run.

RESULT_ECC[0] and RESULT_ECC[1] are two more words of the results window. They
read the ``ecc`` counters of the stored result, so they clear at START and
refresh with every fetch like the other words.

.. list-table::
   :header-rows: 1

   * - word
     - bits 15:0
     - bits 31:16
   * - RESULT_ECC[0] (0x094)
     - CE
     - DUE
   * - RESULT_ECC[1] (0x098)
     - MISCORRECTED
     - UNDETECTED

For example, a spad memory whose run had three reads with a single-bit error
in one codeword and one read with a double-bit error in each codeword reads
0x0002_0003 in RESULT_ECC[0] and 0 in RESULT_ECC[1] after its fetch.

Program store
-------------

The program RAM is 32 elements of 128 bits held in flops (4,096 bits), reset to
0. Only the host writes it, one 32-bit word at a time. The host port takes
``wr`` or ``rd`` with a word address (element e, word w is address 4e + w).
Read data is registered and valid in the cycle after ``rd``, and it holds until
the next read. A write is seen by any read from the next cycle on. The register
block refuses RAM writes while busy, so a running program never changes under
the groups.

Read ports
~~~~~~~~~~

There is one read port for the scheduler and one per group. A requester raises
``req`` with ``index`` and a 2-bit ``tag`` and holds them until ``gnt``. The
store grants at most one port per cycle. ``gnt`` is registered, so it comes at
the earliest in the cycle after the request is first seen, and the element
follows in the cycle after ``gnt``, with ``rsp_valid`` on that port and the
echoed ``rsp_tag``. The latency from ``gnt`` to ``rsp_valid`` is always one
cycle.

.. list-table::
   :header-rows: 1

   * - cycle
     - requester
     - store
   * - 0
     - ``req``, ``index``, ``tag``
     - arbitrates, latches index and tag
   * - 1
     - sees ``gnt``, may present its next request from cycle 2
     - reads the RAM or ROM, ``gnt`` high
   * - 2
     - takes the element by its tag
     - ``rsp_valid``, ``rsp_tag``, ``rsp_elem``

The scheduler port wins over every group. It only reads at START, while no
group runs. The groups share the rest in round-robin order, starting after the
last group granted, so a requesting group is granted within NUM_GROUPS group
grants. A port is left out of the arbitration in its own ``gnt`` cycle, since
its request is still high then. That means one port gets at most one grant
every two cycles, while the store as a whole can grant every cycle.
``rsp_elem`` and ``rsp_tag`` are one set of registers shared by every port,
and only ``rsp_valid`` is per port.

Program select
~~~~~~~~~~~~~~

PROG_SEL picks the program that every port reads:

.. list-table::
   :header-rows: 1

   * - PROG_SEL
     - index below the length
     - index at or past the length
   * - 0, program RAM (length 32)
     - RAM element
     - END
   * - 1, MATS+ (length 4)
     - ROM element
     - END
   * - 2, March C- (length 7)
     - ROM element
     - END
   * - 3 to 9, March LR and the word-oriented tests (lengths 7, 10, 8, 8,
       8, 8 and 10)
     - ROM element
     - END
   * - 10, ROM signature (length 3)
     - ROM element
     - END
   * - 11, inter-port test (length 19)
     - ROM element
     - END
   * - 12 to 14, transparent March C-, transparent March LR and transparent
       March C- with uCFst (lengths 8, 8 and 9)
     - ROM element
     - END
   * - 15
     - reserved kind (3), all other fields 0
     - reserved kind (3)

An unknown select reads as a program whose every element has the reserved
kind, so the program check at START refuses it with PROG_ERR. The END answered
past the RAM is only a guard. A RAM program with no END in its 32 elements
must still be refused, and the check has to count that limit itself rather
than stop at the first END it reads.

Built-in programs
~~~~~~~~~~~~~~~~~

Every ROM element uses the solid set at index 0 (fixed mode), fast-column
walking, no complement, intra-word class 0, no loop, hammer and delay fields 0.
Each program ends with an END element. The ops are shown as the march
notation, with D the background.

.. list-table::
   :header-rows: 1

   * - program
     - element
     - order
     - ops
   * - MATS+
     - 0 to 2
     - either, up, down
     - w D; r D, w not D; r not D, w D
   * - March C-
     - 0 to 5
     - either, up, up, down, down, either
     - w D; r D, w not D; r not D, w D; r D, w not D; r not D, w D; r D
   * - ROM signature
     - 0, 1
     - up, down
     - r D; r D, both with the signature flag (element bit 57)
   * - inter-port test
     - 0 to 17
     - either; then up, up, down, down four times; either
     - w D; four times the middle four elements of March C-; r D

Only the two elements of select 10 carry the signature flag, so only ROM
types take part in them and every SRAM type sits them out. The word-oriented
selects 3 to 9 add backgrounds, classes and loops, and their field tables are
in the interface specification (doc/interface.rst, "Built-in programs").

Select 11 is the only program with paired elements. Elements 1 to 16 repeat
elements 1 to 4 of March C- once for each relation, in the order column + 1,
column - 1, row + 1, row - 1 (``pair`` 1 to 4, element bits 60:58). The pair
source (element bits 62:61) is the value the neighbour holds when the write
beside it happens. A neighbour that the walk has not reached yet holds the
value from before the element, and one that it has passed holds the written
value. So the + 1 relations expect D, not D, not D and D in the four steps,
and the - 1 relations the inverse. Elements 0 and 17 are not paired.

.. list-table::
   :header-rows: 1

   * - elements
     - pair
     - pair source in the four steps (up, up, down, down)
   * - 1 to 4
     - 1, column + 1
     - D, not D, not D, D
   * - 5 to 8
     - 2, column - 1
     - not D, D, D, not D
   * - 9 to 12
     - 3, row + 1
     - D, not D, not D, D
   * - 13 to 16
     - 4, row - 1
     - not D, D, D, not D

For example, element 1 walks up with r D, w not D. When it writes word a, the
neighbour at column + 1 has not been visited and still holds D, so its paired
read expects D. Element 3 walks down with the same ops, and by then the
neighbour at column + 1 has already been written with not D.

The table lives in ``cmb_prog_rom`` as a packed constant with room for 32
elements per program. A new program gets a case in the contents function, a
length and the next select number, and PROG_SEL_MAX in ``cmb_pkg`` moves up
with it.

Assertions
----------

``cmb_regs_checker`` is bound to ``cmb_regs`` and checks, for both masters,
that the fields are held until ``ack``, that ``ack`` is a one-cycle pulse
only while ``req`` is high, that ``req`` drops after ``ack``, and that an error
answer reads 0. It also checks one answer per grant, no answer in reset, that a
JTAG request waiting at an APB ack is answered before the next APB ack, that
command pulses are one-hot and last one cycle, and one readback answer per
fetch.

``cmb_regs_control_checker`` is bound to ``cmb_regs_control`` and checks that
a timed START comes only in a cycle that meets every condition of the period
timer and gives a START pulse in the next cycle, that every START pulse has a
START write or an expiry behind it, and that GRANT_ERRS clears at START,
never decreases between STARTs and grows on every grant event below 255.
``cmb_period_timer_checker`` is bound to ``cmb_period_timer`` and checks that
a start comes only from an idle expiry, that every expiry counts once as a run
or an overrun, that the counts change on nothing else, and that a period of 0
never expires.

``cmb_regs_snapshot_checker`` is bound to ``cmb_regs_snapshot`` and checks
that a pop goes to the log only on a live snapshot of a non-empty log, that a
pop or START ends both snapshots, that a LOG_DATA0 read renews the reading
master's snapshot, that a live snapshot never belongs to an empty log, and
that a snapshot changes only on a LOG_DATA0 read.

``cmb_prog_store_checker`` is bound to ``cmb_prog_store`` and checks, for every
port, that the request is held until ``gnt``, that ``gnt`` is a one-cycle pulse
on a held request, that ``rsp_valid`` and the echoed tag follow ``gnt`` after
exactly one cycle, and the END and reserved-kind answers of the table above.
It checks that among the built-in programs only select 10 answers signature
elements and only select 11 paired ones, and it also checks one grant per
cycle and the round-robin bound.

Testbench
---------

The register block has a testbench of its own (``dv/unit/access/tb_regs.sv``)
on the tb_one configuration. It drives APB only and places a request so that
it is decoded in a chosen cycle, which the timer tests need. Stubs stand in
for the scheduler (a run of 20 cycles, a held run, a run ending in a chosen
cycle, or a program or mode error), for the readback bus (a result per
collar), and for the log and the fuse controller, whose status the tests set.
The program store and the JTAG side are tied off. The log snapshots, the
program RAM and JTAG are left to the top-level tests.

.. list-table:: Tests (``access_regs_*`` in ``dv/unit/access/tests.list``)
   :header-rows: 1

   * - test
     - what it covers
   * - ``mode_fields``
     - reset values of the new registers, MODE bits 5 and 6 and
       GRANT_TIMEOUT on ``ctrl``, read-only writes refused, MODE and
       GRANT_TIMEOUT refused while busy and PERIOD accepted
   * - ``error_bits``
     - MODE_ERR alone and with PROG_ERR, GRANT_ERR, an event in the cycle of
       its clear, STATUS and IRQ_STATUS reads in the cycle of an event
   * - ``grant_errs``
     - counting, saturation at 255 with no decrease on the way, a refused
       START and an ERROR clear leaving it, clearing at START, PASS with and
       without grant events
   * - ``results_grant``
     - RESULT_STATUS bits 8 and 9 for each combination, cleared at START
   * - ``timer_period``
     - expiry cycles for periods 1 and 2, a rewrite restarting the count, an
       overrun on DONE, period 0
   * - ``timer_overruns``
     - each condition that turns an expiry into an overrun, including an
       error event and a DONE in the expiry cycle itself
   * - ``timer_collide``
     - a START decoded one cycle before, in and after the expiry cycle, and
       ABORT, PAUSE, BURN and a BUDGET write in the expiry cycle
   * - ``timer_path``
     - a timed START clearing the results window and GRANT_ERRS, and a mode
       error reported for it
   * - ``timer_saturate``
     - TIMER_RUNS and TIMER_OVERRUNS at 65,535, reached by forcing the
       counts (Verilator only, see below)

Every test runs in the four-state simulator and in Verilator, except
``timer_saturate``. It forces the counts to 65,534 with the timer's checker
switched off by ``$assertoff``, and the four-state simulator does not honour
``$assertoff``, so there the forced jump fails the checker.
