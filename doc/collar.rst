Collar and comparator
=====================

Every memory sits behind a collar (``cmb_collar``). In functional mode the
collar is a plain mux between the chip's own bus and the macro pins. In test
mode it takes the op word of its group's context, walks its own depth with the
address generator, drives one macro op per cycle from a register, and compares
every read with expected data that it regenerates on the read side. The
comparator (``cmb_compare``) turns each read into a fail vector, a fail flag and
a compressed syndrome, and accumulates the sticky fail flag and the column-fail
vector.

The collar is built once per memory with the type number as its only
parameter. Depth, width B, mux, latency L, byte mask, scramble and organization
all come from the type's row of ``MEM_TYPES`` in ``cmb_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - system clock and synchronous reset
   * - ``op``
     - ``cmb_op_if.collar``
     - op word, descriptor, ``test_en``, session, clear, ``aborting``,
       ``repair_mode``, ``max_passes`` and ``golden`` from the group;
       ``busy``, ``fail``, ``retest`` and ``result`` back (the SRAM collar
       leaves ``golden`` unread)
   * - ``func``
     - ``cmb_mem_if.slave``
     - the chip's functional bus to this memory
   * - ``mem``
     - ``cmb_mem_if.master``
     - the macro pins, repair port included
   * - ``test_mode``
     - out
     - the memory is taken over by a test (drives ``mem_test``)
   * - ``chain_update``, ``chain_value``
     - in
     - merge of the chain segment into the repair register (types with
       spares only)
   * - ``repair_value``
     - out
     - the repair register, for the chain segment's capture (0 for types
       without spares)

Functional mode
---------------

With ``test_mode`` low every request output on ``mem`` equals the matching
``func`` input through the mux alone, with no register, and ``func.rd_data``
is ``mem.rd_data`` in both modes. Bits above the memory's own width are passed
through unchanged, so the chip's logic must drive them 0 for the rule on unused
bits to hold at the top level.

``test_mode`` is a register that sets in the cycle after ``test_en`` rises. It
clears only when ``test_en`` is low and nothing is in flight, so the mux never
switches under an op even if ``test_en`` falls early. A system reset clears it
synchronously, and the mux is driven by the register alone, so the memory
returns to functional mode at the first rising edge of ``clk`` with ``rst_n``
low. An op that is at the macro pins in the cycle before that edge completes at
the edge. We keep ``rst_n`` out of the mux because in the chip build the reset
tree on some 300 select bits per collar would miss the clock by about 0.2 ns.
Before the first edge in reset at power-up, the pins may carry whatever the
uninitialized flops hold, which is harmless because the memory contents are
undefined at that point anyway.

The repair port (``rep_row_en``, ``rep_row``, ``rep_col_en``, ``rep_col_io``) is
driven from the repair register in both modes, with each enable cleared for a
retired spare and every spare beyond the type's own count at 0. A type without
spares drives the port 0.

Pipeline
--------

Cycle 0 is the cycle in which the op word is on ``op.op`` at the collar input.
A read moves through these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - 1 op register
     - 0
     - op word and take-part decision registered; descriptor double buffer
   * - 2 generation
     - 1
     - address generator output, write data from the first background
       generator, byte mask
   * - 3 macro input register
     - 2
     - ``rd_en``/``rd_addr`` or ``wr_en``/``wr_addr``/``wr_data``/``wr_mask``
       at the pins; the macro samples them at the end of the cycle
   * - macro
     - 2 + L
     - read data on ``mem.rd_data``
   * - 4 capture
     - 2 + L
     - expected data from the second background generator; read data and
       expected data registered
   * - 5 compare
     - 3 + L
     - XOR of the B data bits, fail vector registered
   * - 6 reduce
     - 4 + L
     - fail flag, syndrome, sticky fail and column fails registered

The result of a read is visible in cycle 5 + L, so from the op word at the
collar input to the fail result of stage 6 there are:

.. list-table::
   :header-rows: 1

   * - latency L
     - types
     - cycles from op word to fail result
   * - 1
     - fifo, rf, ta, td
     - 6
   * - 2
     - spad, buf, tc
     - 7
   * - 3
     - cache, tb
     - 8

A write ends at stage 3. Since the context issues one op per cycle, at most
4 + L ops are in flight, of which at most 3 + L are reads at the macro pins or
beyond.

Descriptors
-----------

The descriptor of a pass arrives with ``desc_valid`` at least two cycles before
the pass's first op and after the previous pass's first op. The collar keeps
two copies:

- the pending descriptor, loaded on ``desc_valid``;
- the current pass, loaded from the pending descriptor at the input edge of the
  op with ``first`` set.

Because the copy happens on the input edge, the last ops of the previous pass,
one stage further on, still use their own set, index and pattern. Every read
also carries its own copy in its tag (see below), so a pass change never
touches a read in flight.

In the cycle after ``desc_valid`` the pending descriptor drives the address
generator's ``prep`` with its order, walk and complement. The generator keeps
the prepared walk apart from the running one and starts it on the first op.

Taking part
-----------

The collar decides once per pass, from the pending descriptor and its own
type, whether it takes part. It sits out a pass when any of these hold:

- ``intra_runs`` says its organization does not run the element's intra-word
  class, taking the class invert bit into account (with it set, the element
  runs only where the class alone would skip it);
- the descriptor has a masked op and the type has no write mask;
- the pass is in a loop and its iteration is not below the type's own count,
  ``loop_iterations`` of the loop count mode and count;
- the element is a signature element.

All but the loop rule are one call of ``elem_takes_part`` in ``cmb_pkg``,
which the contexts and the scheduler also use.

The pass index j is computed at the same time: the fixed index, the iteration
plus the index in loop mode, or the type's own count minus 1 in last-level
mode. It is held with the current pass, so no op pays for the add.

An op of a pass that the collar sits out is dropped at the op register and is
never in flight. Within a pass the collar also drops every op once the address
generator's ``active`` is low, which is how a shallower collar idles while the
context runs on to the barrier of the deepest one. For example, a tb collar
(40 words) beside a spad (4,096 words) issues the first 40 steps of each pass
and then idles for 4,056 steps.

Addresses and write data
------------------------

In stage 2 the address generator gives the logical address for the pins and
the physical row and column select for the data. The first background
generator builds the write data from the current set and index, the op's data
source and that row and column. Bits above B are driven 0.

Both 1RW and 1R1W types take reads on the read port and writes on the write
port. Since one op is issued per cycle, a single-port macro never sees both
enables together. A two-port macro sees them together only for a paired read
(below). An idle cycle in test mode drives both enables low. ``rd_addr``
changes only with a read or a paired read, and ``wr_addr``, ``wr_data`` and
``wr_mask`` only with a write.

Masked writes and reads
-----------------------

``wr_mask`` has one bit per byte. A plain write enables every byte of the type.
A write with the byte-mask flag enables byte k when bit (k mod 4) of the
descriptor's mask pattern is set. Types without a write mask (buf, tb) drive
``wr_mask`` 0 and never take part in a masked element.

A masked read expects its source data in the enabled bytes and the inverse in
the others. For example, on the fifo (8 bytes of 9 bits) with pattern 0101, an
element (w D, r D) with both ops masked, run over memory that held not D,
writes D into bytes 0, 2, 4 and 6. The read then expects D in those bytes and
not D in bytes 1, 3, 5 and 7, which is exactly what the memory holds.

Paired reads
------------

A 1R1W macro can fail where a read on one port and a write on the other meet
in the same cycle at neighbouring cells. To test for it, an element carries a
pair relation and a source for the paired read (``desc.pair``,
``desc.pair_src``). In a pass with ``pairs_reads(TYPE, pair)`` true, which
needs a two-port type and a relation other than ``PAIR_OFF``, every write op
(every hammer repeat too) also issues a read on the read port in the same
cycle, at the written cell's neighbour. The address generator gives that
neighbour (doc/addr_gen.rst). Where it does not exist, at the first or last
column select or row, the write goes out alone. Read ops are unchanged, and a
paired read costs no cycle.

The paired read is a read like any other from the macro input register on.
It sets ``rd_en`` and ``rd_addr`` in the cycle of the write, enters the read
tag pipe, and is captured and compared L cycles later. Reads never issue in
the cycle of a write otherwise, so there is still one read and one compare per
cycle. The tag is filled as follows:

.. list-table::
   :header-rows: 1

   * - tag field
     - paired read
     - ordinary read
   * - row, column select
     - the neighbour's physical row and select
     - the cell's
   * - set, index
     - the pass's
     - the pass's
   * - source
     - ``pair_src`` of the pass
     - the op's
   * - mask flag
     - 0
     - the op's
   * - address, row (record)
     - the neighbour's logical address and physical row
     - the cell's
   * - op index, element, iteration, session
     - the write's op index, the pass's
     - the op's, the pass's
   * - paired
     - 1
     - 0

The ``paired`` bit of the fail entry comes from the tag. A failing paired read
then does everything a failing read does: ``FAIL``, the column-fail vector,
the RA at the neighbour's row, the fail queue and first-fail.

The collar does not work out which value the neighbour holds. It expects the
background under ``pair_src`` at the neighbour's position, and the program
picks the source. Under up order the NEXT relations point at cells the walk
has not reached (they hold the value from before the element) and the PREV
relations at cells it has passed (they hold the element's last write), and
under down order the other way round. For example, in the element
up (r D, w not D) with ``PAIR_COL_NEXT``, the write of not D to (5, 1) on te
reads (5, 2), which still holds D, so the element's ``pair_src`` is D. In
down (r D, w not D) with the same relation, (5, 2) was written a step earlier
and holds not D.

A single-port collar never pairs. It runs a paired element as if ``pair``
were ``PAIR_OFF``, since ``pairs_reads`` is 0 for its type, which is a
constant. The ROM collar ties the generator's relation to ``PAIR_OFF`` and
reads nothing of the descriptor's pair fields.

Expected data
-------------

The expected data is never a delayed copy of the write data. Each read carries
a short tag through the macro latency, launched with the read at stage 3:

.. list-table::
   :header-rows: 1

   * - tag field
     - use
   * - row, column select
     - background position
   * - set, index, source
     - background pattern and polarity
   * - mask flag, mask pattern
     - bytes to invert
   * - address, op index, element, iteration, paired
     - fail record
   * - session
     - fail record, captured with the read

At stage 4 a second background generator builds the expected word from the
tag, and the bytes outside a masked read's pattern are inverted. The tag is 87
bits per stage (34 for the expected data, 53 for the record), against up to 256
bits for a copy of the data. From stage 4 on only the 53 record bits travel.

Compare and syndrome
--------------------

Stage 4 keeps only the B data bits of ``mem.rd_data``, so junk above the width
never reaches the compare. Stage 5 registers the fail vector, read data XOR
expected data. Stage 6 reduces the vector with balanced trees of depth
ceil(log2 B), one per result, all in parallel:

.. list-table::
   :header-rows: 1

   * - result
     - width
     - tree node
   * - fail
     - 1
     - OR of the two halves
   * - lowest failing bit
     - 8
     - left half's index if it has a fail, else the right half's with the
       level bit set
   * - highest failing bit
     - 8
     - the mirror of the lowest
   * - failing-bit count
     - 4
     - sum of the halves, saturating at 15

Each stage therefore holds at most one 256-bit reduction, which is about eight
levels of small logic and fits the 2.353 ns cycle with margin. A saturating add
per level gives the same result as a full count clipped at 15.

Results
-------

.. list-table::
   :header-rows: 1

   * - signal
     - set by
     - cleared by
   * - ``result.tested``
     - ``test_en`` rising
     - ``clear``, reset
   * - ``result.session``
     - ``op.session`` when ``test_en`` rises
     - ``clear``, reset
   * - ``result.fail``, ``fail``
     - any failing read, in stage 6
     - ``clear``, reset
   * - ``result.col_fail``
     - bit i on a read failing in bit i, in stage 6
     - ``clear``, reset

``clear`` is a pulse at START with nothing in flight. Where it meets a rising
``test_en`` in one cycle, the rise wins for ``tested`` and ``session``.

``busy`` is the OR of the valid bits of stages 1 to 5, including the reads
waiting out the macro latency, the end of the pass, and in repair mode the
repair analysis after a pass. It rises in the cycle after an accepted op is at
the collar input and falls in the cycle in which the last result is visible.
The context drops ``test_en`` in the cycle after its last op, which has then
already been taken at the collar input, so the collar sees ``test_en`` low
while its last reads are still in flight. The pass ends in the first cycle in
which ``test_en`` is low and stages 1 to 5 are empty, and in repair mode
``busy`` stays high until the analysis has ended (2C + 6 cycles for C spare
columns, one cycle without spares), so ``test_mode`` and the context's
``ctx_done`` follow any soft repair. Without repair mode the analysis result
is not used, so it does not hold the test.

Towards the log and the RA
--------------------------

Stage 6 feeds the collar's fail queue (``cmb_fail_fifo``, doc/diag.rst):
``result_valid`` with ``result_fail``, ``result_syndrome`` and ``result_log``
(address, op index, paired bit, element, iteration and session). The queue's port is the
collar's ``fail`` (``cmb_fail_if.collar``). Stage 5 gives the RA the fail
vector with the same tag a cycle earlier.

Repair passes
-------------

A collar whose type has spares holds a ``cmb_ra`` and a ``cmb_repair_reg``
(doc/ra.rst). The collar runs them as follows:

.. list-table::
   :header-rows: 1

   * - event
     - what the collar does
   * - ``test_en`` rises (launch)
     - pulses the RA's ``start`` with the repair register as ``live``, counts
       the pass, clears the pass's fail and abort flags and ``retest``
   * - stage 5 with a nonzero fail vector
     - gives the RA the vector and the physical row of its tag, and sets the
       pass's fail flag
   * - ``aborting`` while ``test_en`` is high
     - marks the pass as aborted
   * - ``test_en`` low and stages 1 to 5 empty
     - pulses the RA's ``finish`` once per pass; every read of the pass has
       been compared by then
   * - RA ``done``
     - in repair mode and for a pass not aborted, applies the table of
       "Repair passes" in doc/interface.rst: soft load, ``retest``, REPAIRED
       or UNREPAIRABLE
   * - ``clear`` (START)
     - clears the pass count, the flags and ``retest``; the repair register
       keeps its value

The repair register's chain inputs come from the collar's ports
``chain_update`` and ``chain_value``, driven by the chain segment beside the
collar in the group, and its value leaves on ``repair_value`` for the
segment's capture (doc/fuse.rst). ``op.fail`` towards the group is the sticky fail flag with REPAIRED
clear, so a repaired memory drops out of the group's fail flag, while
``result.fail`` keeps the sticky flag.

Assertions
----------

``cmb_collar_checker`` is bound to every collar:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_single_port``
     - in test mode, never both enables in one cycle on a single-port macro
   * - ``a_one_op``
     - in test mode, both enables in one cycle only on a two-port collar in a
       paired pass, at differing addresses, with the read at the neighbour of
       the write (the checker maps ``wr_addr`` back to physical, applies the
       relation and scrambles again)
   * - ``a_paired_read_due``
     - a write of a paired pass whose neighbour exists has its paired read
   * - ``a_op_from_issue``, ``a_issue_to_pins``
     - every issued op reaches the pins once, a cycle later, and nothing else
       does
   * - ``a_read_result``, ``a_result_from_read``
     - a read at the pins has its result exactly L + 3 cycles later, and every
       result has its read
   * - ``a_passthrough``, ``a_read_data``
     - functional mode passes the bus through, and read data always
   * - ``a_busy_accept``, ``a_busy_read``, ``a_busy_write``
     - ``busy`` covers every accepted op and every op in flight
   * - ``a_no_op_idle``
     - no op while ``test_en`` is low
   * - ``a_mode_switch``
     - ``test_mode`` changes only with nothing in flight
   * - ``a_reset_mode``
     - ``test_mode`` is low after every clock edge with ``rst_n`` low
   * - ``a_desc_lead``, ``a_desc_before_pass``
     - a descriptor arrives before every pass, at least two cycles ahead
   * - ``a_clear_idle``
     - ``clear`` only with nothing in flight

The unit tests in ``dv/unit/collar/tests.list`` run the collar alone.
``collar_take_part`` checks the take-part decision. ``collar_pair`` runs the
inter-port elements (both orders, all four relations, both sources) on a te
collar, with a tb collar on the same op stream, over a two-port macro model
in the testbench. It checks every op at the pins in the cycle after its
macro input register (three edges after the op word at the collar input),
with the paired read at the neighbour that it computes from its own walk and
scramble, 640 paired reads per walk and none on the tb collar, and no fail on
a good macro under a checkerboard. With a read fault on one cell that only a
paired read sees, it checks for exactly one fail entry, with the cell's
address, ``paired`` set and the write's op index. The top-level tests run the
collar with these assertions on.

``cmb_cover_collar`` (``dv/checkers/cmb_cover.sv``) holds three covers on
two-port types: ``c_paired_read_issued``, ``c_paired_read_edge_skip`` (a
write of a paired pass with no neighbour) and ``c_paired_read_fail``.

ROM collar
==========

A ROM sits behind its own collar (``cmb_rom_collar``), which the group
instantiates instead of ``cmb_collar`` for every type whose kind is ROM. There
is no expected data to compare a ROM read with, so the collar compresses every
word it reads into a signature register (``cmb_misr``) and compares the
signature with the instance's golden value once the launch has ended. It keeps
the SRAM collar's op register, descriptor double buffer, take-part decision,
address generator and latency alignment, with the same names, and has no
background generator, comparator, analyzer, repair register or chain segment.

The collar takes two parameters: the type number and ``GOLDEN``, the
instance's ``rom_golden(GROUP, c)`` from the build's ``cmb_cfg_pkg``. Its ports
are those of the SRAM collar. ``chain_update`` and ``chain_value`` are unused,
and ``repair_value`` and the macro's repair port are driven 0.

Functional mode and the write port
----------------------------------

Only the read side has a mux. With ``test_mode`` low, ``rd_en`` and
``rd_addr`` follow ``func`` combinationally, and ``func.rd_data`` is
``mem.rd_data`` in both modes. ``wr_en``, ``wr_addr``, ``wr_data`` and
``wr_mask`` are tied to 0 in both modes, so a functional write from the chip
never reaches a ROM. ``test_mode`` is set and cleared exactly as in the SRAM
collar.

Pipeline
--------

The collar takes part in a pass when ``elem_takes_part`` says so, which for a
ROM means the element is a signature element, and the iteration is below the
type's own loop count. Every accepted op is a read, whatever its write bit,
source and mask flag. Cycle 0 is the cycle in which the op word is at the
collar input:

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - 1 op register
     - 0
     - op word and take-part decision registered; descriptor double buffer
   * - 2 address
     - 1
     - address generator output, with the type's scramble
   * - 3 macro input register
     - 2
     - ``rd_en`` and ``rd_addr`` at the pins
   * - macro
     - 2 + L
     - read data on ``mem.rd_data``
   * - 4 capture
     - 2 + L
     - the low W bits of ``mem.rd_data`` are compressed into the signature
       register at the end of the cycle

We compress straight from the macro pins. The register's next state is one
XOR of three terms per bit, about as deep as the SRAM collar's capture mux, so
the signature register is the capture register and no extra word of flops is
needed.

Signature register
------------------

``cmb_misr`` is W bits wide, with W the ROM's word width, and takes the
polynomial P = ``sig_poly(TYPE)`` and the seed ``sig_seed(TYPE)`` (W ones) as
parameters. In each cycle with a read word d at the capture stage it computes
``S' = ((S << 1) mod 2^W) ^ (S[W-1] ? P : 0) ^ d`` on the whole word. Its
other operations are:

.. list-table::
   :header-rows: 1

   * - event
     - S becomes
   * - ``test_en`` rises (launch)
     - the seed
   * - ``clear`` (START)
     - 0
   * - a read word at the capture stage
     - the compressed value
   * - reset
     - 0

A launch wins over ``clear`` in the same cycle. Neither can meet a read word,
because ``clear`` comes only with nothing in flight and a launch's first read
reaches the capture stage three cycles after ``test_en`` rises at the
earliest. Holds and gaps between passes only delay reads, so they never change
the signature.

Verdict and record
------------------

The pass ends as in the SRAM collar, in the first cycle in which ``test_en``
is low and stages 1 to 3 and the reads waiting out the latency are empty. The
last read has then been compressed. In that cycle we register the full
difference S XOR golden, and the flag that a verdict is due, which is set when
``op.golden`` is high and the launch was not aborted. The wide compare then
has a cycle of its own: in the next cycle a nonzero difference is the failing
verdict. With the last op at the collar input in cycle t, the pass ends in
cycle t + 3 + L, the verdict is taken in cycle t + 4 + L, and FAIL and the
record are visible from cycle t + 5 + L.

The abort flag is latched as in the SRAM collar, from ``aborting`` at the
launch and while ``test_en`` is high. The group's ``aborting`` leads the fall
of ``test_en`` after an ABORT by two cycles, so an ABORT during the walk
always drops the verdict. An ABORT that comes after ``test_en`` has fallen
leaves the verdict in place, which the specification allows.

A failing verdict sets FAIL, which stays set until ``clear``, and in repair
mode also UNREPAIRABLE. In first-fail and full-log modes it also puts one
signature record into the collar's queue. The mode is registered at the
collar, as in ``cmb_fail_fifo``. With D the low 32 bits of the difference
(zero-extended for W below 32), the record is:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - session
     - the session of the launch
   * - addr
     - D[12:0]
   * - elem
     - ``SIG_RECORD_ELEM`` (63)
   * - iteration, op index
     - 0
   * - syndrome low bit, high bit
     - D[20:13], D[28:21]
   * - syndrome count
     - {0, D[31:29]}

For example, a brom whose signature differs from its golden value only in
bit 14 gives D = 0x4000, so the record has address 0 and lowest failing bit
0x02.

The queue holds one entry, because a ROM makes at most one verdict per launch
and is never re-tested. ``valid`` is high while the entry is held, ``pop``
empties it, and ``more`` and ``threshold`` are always 0. ``clear`` empties
the queue, as it does the SRAM collar's.

Busy and results
----------------

``busy`` is the OR of stages 1 to 3, the reads in the latency pipe, the pass
end and the verdict cycle. It falls in the cycle in which FAIL and any record
are visible, so the context's ``ctx_done`` always follows the verdict, and the
record is in the queue (and so in the group's ``pending``) before ``busy``
drops.

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``result.tested``, ``result.session``, ``result.passes``
     - as in the SRAM collar
   * - ``result.fail``, ``fail``
     - the verdict's sticky FAIL
   * - ``result.col_fail``
     - S, zero-extended, live
   * - ``result.unrepairable``
     - set by a failing verdict in repair mode
   * - ``result.repaired``, ``retest``, ``result.repair``
     - 0

ROM assertions
--------------

``cmb_rom_collar_checker`` is bound to every ROM collar:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_no_write``
     - the write port is 0 in every cycle
   * - ``a_read_in_test``, ``a_read_from_issue``
     - a test read reaches the pins only in test mode, once per issued op
   * - ``a_queue_one``, ``a_no_overflow``, ``a_pop_valid``
     - the queue never reports a second entry, is never pushed while full
       without a pop, and is popped only when valid
   * - ``a_record_mode``, ``a_record_verdict``
     - a record only in first-fail or full-log mode, and only with a failing
       verdict under ``golden`` without an abort
   * - ``a_verdict_golden``, ``a_verdict_after_end``, ``a_one_verdict``
     - a verdict only under ``golden`` without an abort, in the cycle after
       the pass end, and at most once per launch
   * - ``a_verdict_busy``
     - ``busy`` covers the pass end and the verdict
   * - ``a_fail_golden``
     - FAIL rises only from a failing verdict under ``golden``
   * - ``a_end_after_begin``, ``a_clear_idle``
     - a pass end only after a launch, and ``clear`` only when idle

Its cover points (``cmb_cover_rom_collar``) are a passing verdict, a failing
verdict, a failing verdict with a record, and an aborted ROM pass.
