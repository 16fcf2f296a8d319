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

Besides the shared front end (``cmb_collar_front``), the address generator and
the comparator, the collar holds these modules:

.. list-table::
   :header-rows: 1

   * - module
     - work
   * - ``cmb_expect_gen``
     - expected data of a read from its tag
   * - ``cmb_tran_path``
     - the transparent datapath, in transparent-capable types only
   * - ``cmb_collar_ecc``
     - the ECC stages (syndromes, classes and class counters), in types with
       a code only
   * - ``cmb_grant_ctl``
     - the test-mode register and the request and grant handshake, also used
       by the ROM collar
   * - ``cmb_collar_repair``
     - the analyzer, the repair register, the pass count, the repair results
       and the macro's repair port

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
       ``repair_mode``, ``max_passes``, ``golden``, ``transparent``,
       ``infield`` and ``grant_expire`` from the group; ``busy``, ``fail``,
       ``retest``, ``result``, ``grant_wait`` and ``grant_event`` back (the
       SRAM collar leaves ``golden`` unread)
   * - ``func``
     - ``cmb_mem_if.slave``
     - the chip's functional bus to this memory
   * - ``mem``
     - ``cmb_mem_if.master``
     - the macro pins, repair port included
   * - ``test_mode``
     - out
     - the memory is taken over by a test (drives ``mem_test``)
   * - ``mem_req``
     - out
     - request to the functional side, in INFIELD mode only
   * - ``mem_grant``
     - in
     - grant from the functional side, read in INFIELD mode only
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

``test_mode`` is a register (in ``cmb_grant_ctl``) that sets in the cycle
after ``test_en`` rises, or in INFIELD mode in the cycle after the grant is
taken (see "Request and grant"). It clears only when ``test_en`` is low and
nothing is in flight, so the mux never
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
     - fail flag, syndrome, sticky fail and column fails registered; in a type
       with a code also each codeword's syndrome and error weight
   * - 7 classify
     - 5 + L
     - types with a code only: codeword classes, the delayed read result and
       the class counters registered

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

A type with a code (spad, fifo, lb, ea and eb) hands its read results to the
fail queue from stage 7, one cycle later (in cycle 6 + L). The RA still takes
the fail vector of stage 5, so repair sees no difference.

A write ends at stage 3. Since the context issues one op per cycle, at most
4 + L ops are in flight, of which at most 3 + L are reads at the macro pins or
beyond (one more of each in a type with a code).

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
source and that row and column. The macro input register holds only these B
bits, and the pin mux drives the bits of ``wr_data`` above B 0, so they are 0
in every test-mode cycle, also before the first write of a run.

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

ECC classification
------------------

A type with a code carries a ``cmb_collar_ecc``, which the collar instantiates
in a generate branch, so the other types have none of its flops. It works out
what the functional SECDED decoder would have made of each failing read (see
"ECC-aware testing" in doc/interface.rst for the code and the classes).

Stage 6 runs beside the comparator's reduction, from the same fail vector. For
each codeword it forms the syndrome s = H e, one XOR tree per syndrome bit
over the codeword's n bits, and the number of failing bits, saturating at 3,
in a balanced tree of 2-bit saturating adders. H is a constant built from
``cmb_pkg::ecc_column``, so each XOR tree only takes the bits whose column
has that row set (22 to 29 of the 72 bits on the (72, 64) code).

Stage 7 compares each syndrome with all n columns of H and gives the class. A
weight of 1 is always CE and a weight of 2 always DUE, so the compare only
decides between DUE and the silent class at weight 3 or more. In the same
stage we register the read result of stage 6 (valid, fail flag and fail
entry), so the result and its classes reach the fail queue together. With
ECC_LOG set, the entry's syndrome field is replaced by {class 1, s1, class 0,
s0}, each syndrome zero-extended to 8 bits and codeword 1's half 0 on a type
with one codeword. For example, on ea a read whose only failing bit is data
bit 3 of codeword 1 (column 0x0e) gives the field 0x4_3800 (class 1 and s1 =
0x0e, codeword 0 clean).

The four class counters (CE, DUE, MISCORRECTED, UNDETECTED, 16 bits each)
update at the edge that ends stage 7, by the number of codewords of the read
in that class (0, 1 or 2). We take count + 1 and count + 2, each clipped at
65,535, from the counter alone and let the class pick one of them, so the
compare against the columns and the counter add never sit in one path. The
counters clear on ``clear`` and count every compared read, in every
diagnosis mode and pass, also when its record is muted after an ABORT. The
reads of a restore pass are lead reads, which are never compared, so they do
not count. The counters leave on ``result.ecc``.

MODE.ECC_LOG reaches the collar as ``fail.ecc_log``, and ``cmb_collar_ecc``
registers it once, as ``cmb_fail_fifo`` does the diagnosis mode. MODE is
refused while busy, so the register never changes under a read in flight.

A signature record of a transparent element compare also waits one cycle in
``cmb_collar_ecc`` and so keeps the slot of the next pass's lead read (see
"Element compare" below). Its entry is read live from ``cmb_tran_path``,
whose verdict registers and session hold until the next launch.

.. list-table:: Flops of the ECC stages
   :header-rows: 1

   * - type
     - code
     - stage 6 (syndromes, weights)
     - stage 7 and counters
     - total
   * - spad
     - 2 x (72, 64)
     - 20
     - 131
     - 151
   * - fifo
     - 1 x (72, 64)
     - 10
     - 131
     - 141
   * - lb
     - 1 x (39, 32)
     - 9
     - 131
     - 140
   * - ea
     - 2 x (13, 8)
     - 14
     - 131
     - 145
   * - eb
     - 1 x (22, 16)
     - 8
     - 131
     - 139

Stage 7 holds the valid, fail, record and ECC_LOG bits, the 63-bit fail entry
and the 64 counter bits. The fail queue of these types is one entry (63 bits)
deeper as well (doc/diag.rst).

Each stage holds one tree: the XOR trees and the weight tree in stage 6, the
compare against the columns in stage 7. With ``make synth-unit
SYN_LIST=rtl/tb_ecc.f UNIT=cmb_collar PARAMS=TYPE=0`` (spad, two (72, 64)
codewords) the collar meets the 2,353 ps clock at the slow corner with 247.0
ps to spare. That worst path is in the comparator's reduction, whose fail
vector register now also drives the XOR trees (350.8 ps on the tree before
the ECC stages). No endpoint of the ECC stages has less than 586.1 ps.

Transparent datapath
--------------------

A transparent-capable type (``is_transparent(TYPE)``) carries a
``cmb_tran_path``, which the collar instantiates in a generate branch, so no
other type has any of its flops. It works only while ``op.transparent`` is
high. Outside a transparent run the collar behaves exactly as without it.

In a transparent run the data source of an op stands for a pattern x, the
data that a run without TRANSPARENT would write or expect for that op at that
word: the pass's pattern j of its set for D, its inverse for not D, pattern
j - 1 for P and its inverse for not P. We take x from the generators that the
ordinary path already has, the write background at the issue stage for a
write and the expected-data generator at the capture stage for a read, so
there is no second generator. On the solid background x is all zeros for D
and all ones for not D. The op word's ``lead`` bit marks the first issue at
each word, which is always a read. We treat the reads and writes of a word as
follows:

.. list-table::
   :header-rows: 1

   * - op
     - what the collar does
   * - lead read
     - captures c = read data XOR x (x of its own source, so a P-led element
       captures through pattern j - 1) into the content register when it
       returns, and compresses c into a signature register a cycle later; it
       is not compared, so it makes no fail vector, no record and no RA input
   * - other read
     - expects c XOR x, formed from the content register when the read
       returns, and is compared as any read
   * - write
     - drives c XOR x from the content register with every byte enabled

The lead read carries its own small tag beside the ordinary read tag: the
lead bit, whether it is the pass's first op and its target register. Its
pattern travels in the ordinary tag (set, index, source, row and column). The
datapath registers are these:

.. list-table::
   :header-rows: 1

   * - register
     - width
     - use
   * - content
     - B
     - c of the last lead read
   * - UP, DOWN
     - B each
     - predictions, loaded by the signature passes of their order (either
       counts as up)
   * - E
     - B
     - element signature of the current march pass or restore pass
   * - step count
     - log2(depth + 1)
     - steps issued in the current pass
   * - resting pattern
     - 16
     - set, index and source of the last write of the last pass with a write
       that we completed; solid D at launch
   * - written, last source
     - 1 + 2
     - we have written in the current pass, and the source of our last write
   * - ``restore_need``
     - 1
     - some word holds a pattern other than solid D

The three signature registers are ``cmb_misr`` instances with the type's
``sig_poly`` and ``sig_seed``. The first lead read of a pass compresses into
the seed instead of the register (the ``restart`` input), so a pass needs no
load cycle and the register of the previous pass stays readable until the
new pass's first word arrives.

Patterns after an ABORT
~~~~~~~~~~~~~~~~~~~~~~~

Every word holds c XOR the pattern of the last write we made there. We keep
the pattern that our words rest under between passes, and the pattern of the
current pass's last write, which is (current set, current index, last source).
Each write of a pass we take part in sets ``written`` and the last source. The
final op of the pass moves that pattern into the resting pattern and clears
``written``, so only a pass cut short by ABORT leaves ``written`` set. Then
the steps already issued hold the pass's last write pattern (P1) and the
others the resting pattern (P0). A collar that sat the pass out, by its class
or because the iteration is past its own count, never writes in it and keeps
P0 everywhere.

``restore_need`` is registered from these: the resting pattern is not solid,
or ``written`` is set and P1 is not solid. A pattern is solid when it is zero
at every word of our type, that is set 0, or level 0 of sets 4 to 9, or a
level beyond the set's range for our width: above ceil(log2 B) for sets 4 and
8, above 1 for set 5, above 3 for sets 6 and 9 and above B for set 7. The
inverse sources are never solid, and neither are sets 1 and 3, nor set 2
unless the type has one row.
For select 14 on tg the loop's last iteration writes level 4 of set 4, which
is beyond the range at B = 8, so a completed run leaves the flag low.

In the restore pass the descriptor is that of the aborted pass, so the current
set and index are those of P1 again. A restore read takes P1 when the op
word's ``written`` bit is set and we have written in the aborted pass, and P0
otherwise, and its tag carries that pattern to the capture. The restore
write's pattern is forced to zero, so it drives the captured c. The pass's
final op sets the resting pattern to solid D and clears ``written``, which
drops the flag. The front decides take-part for a restore pass from the flag
alone, so a collar whose words all hold solid D issues nothing in it.

Timing at the word
~~~~~~~~~~~~~~~~~~

Both timing paths of the datapath are one XOR and a mux beside a generator:
from ``mem.rd_data`` to the content register, where the expected-data
generator runs from registered tags in parallel with the macro's read, and
from the content register to the macro input register, where the write
generator runs from the op register and the current pass. With
``make synth-unit SYN_LIST=rtl/tb_deep.f UNIT=cmb_collar PARAMS=TYPE=0``
(spad, B = 144) the read data inputs keep 842.6 ps of slack and every path
of the collar outside its kept units 543.0 ps, against the unit's worst of
353.5 ps in the analyzer. The context leaves G = L + 1 idle cycles before the
first write of an element at each word, which is exactly what the second path
needs. For
example, on th (L = 3, G = 4) under an element (rD, w not D, r not D), with
the lead read at the collar input in cycle t:

.. list-table::
   :header-rows: 1

   * - cycle
     - lead read rD
     - write w not D
     - verify read r not D
   * - t
     - at the collar input
     -
     -
   * - t + 1
     - op register, tag launched
     -
     -
   * - t + 2
     - at the pins
     -
     -
   * - t + 5
     - data on ``rd_data``, c registered at the end of the cycle
     - at the collar input
     -
   * - t + 6
     - c compressed into E
     - c XOR x into the macro input register
     - at the collar input
   * - t + 7
     -
     - at the pins
     - op register
   * - t + 8
     -
     -
     - at the pins
   * - t + 11
     -
     -
     - data on ``rd_data``, c XOR x into the capture register
   * - t + 14
     -
     -
     - read result in stage 6

The next word's lead read can be at the collar input in cycle t + 7. Its data
returns in cycle t + 12, one cycle after the verify read has taken its
expected data from the content register, so one content register is enough.

Element compare
~~~~~~~~~~~~~~~

A march pass that is not a signature element is compared once its final step
has been issued. We count the steps (ops with ``last``) from the pass's first
op, and the op that completes the depth's last step is the final op. A pass
cut short by ABORT never issues it and so is never compared. With the final op
at the collar input in cycle f:

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - f + 4 + L
     - E holds the pass's last lead read; E XOR prediction (of the pass's
       order) registered, its low 32 bits kept for the record
   * - f + 5 + L
     - verdict: a nonzero difference sets FAIL
   * - f + 6 + L
     - FAIL visible; the signature record is pushed into the fail queue
       (first-fail and full-log modes, not for a restore pass)

Cycle f + 4 + L is the only cycle that works: it is the first in which E
holds the final op's own lead read, and the last before the next pass's
first lead read, which can follow the final op at once, restarts E. The push
in cycle f + 6 + L takes the queue slot of that next lead read, which makes no
record of its own, so the signature record lands after every read record of
its pass and before any record of the next one, with at most one push per
cycle. In a type with a code the read records leave from stage 7, and the
signature record is pushed in cycle f + 7 + L, one cycle later, to keep the
same slot.

The record has the pass's element index, iteration 0, op index 0 and PAIRED
1, the launch's session, D[12:0] in the address and D[31:13] in the syndrome
fields as in a ROM record, with D the difference zero-extended to 32 bits. The
mismatch sets FAIL but not the column-fail vector. First-fail filtering
applies to read records only, so a signature record neither needs nor uses up
the session's first fail.

From ``op.aborting`` on, in a transparent run, the queue takes no record at
all (``mute``), read records and signature records alike. FAIL, the column
fails and the compares go on, so the restore pass can still set FAIL. The
mute is cleared at the next launch and by ``clear``.

``busy`` covers the compress and the compare up to the push, so ``ctx_done``
always follows FAIL and the record.

Flops per type
~~~~~~~~~~~~~~

Counted from the RTL: four words of B bits (content, UP, DOWN, E), the step
count, a four-bit lead tag per read-pipe stage, L + 3 bits of compare delay,
about 60 bits of pass, verdict and record state, including up to 32 bits of
difference, and 20 bits of patterns (resting pattern, ``written``, last
source, ``restore_need``). The fail queue of these types is one entry (63
bits) deeper.

.. list-table::
   :header-rows: 1

   * - type
     - B
     - L
     - datapath flops
   * - spad
     - 144
     - 2
     - 687
   * - cache
     - 64
     - 3
     - 373
   * - buf
     - 128
     - 2
     - 621
   * - fifo
     - 72
     - 1
     - 393
   * - tf
     - 16
     - 1
     - 147
   * - tg
     - 8
     - 2
     - 111
   * - th
     - 12
     - 3
     - 136
   * - ea
     - 26
     - 1
     - 197
   * - eb
     - 22
     - 3
     - 187

Request and grant
-----------------

``cmb_grant_ctl`` holds the test-mode register and, in INFIELD mode
(``op.infield``), the four-phase handshake with the functional side. Both
collars instantiate it. With ``op.infield`` low the request stays low, the
grant is ignored and the macro is taken in the cycle after ``test_en`` rises,
as in any test. In INFIELD mode a launch goes through these states:

.. list-table::
   :header-rows: 1

   * - state
     - leaves on an edge with
     - to
   * - seek (from the launch cycle)
     - grant sampled low; ``mem_req`` rises in the next cycle
     - ask
   * - ask
     - grant sampled high; ``test_mode`` rises in the next cycle
     - held
   * - held
     - ``test_en`` low and nothing in flight; ``test_mode`` and ``mem_req``
       fall together
     - idle
   * - seek, ask
     - ``grant_expire`` high: ``mem_req`` falls, GRANT_TIMEOUT, one
       ``grant_event``
     - out
   * - seek, ask
     - ``aborting`` high or ``test_en`` low: ``mem_req`` falls, no flag
     - out
   * - out
     - ``test_en`` low
     - idle

The launch cycle samples the grant too, so a grant that is low at the launch
gives a request in the next cycle. ``grant_expire`` wins over a grant sampled
high in the same cycle, since the deadline has then passed. ``grant_wait`` is
high in seek and ask while ``test_en`` is high. In out the collar takes part
in nothing: the front end sees ``test_en`` low, so no op is accepted, and
``busy`` and ``test_mode`` stay low. A launch that ends in out also clears
TESTED, since the memory was never tested. Its pass end gives no result
either. ``cmb_grant_ctl`` raises ``missed`` in the cycle of the drop and holds
it until the next launch, and with it high the ROM collar takes no verdict
and the SRAM collar applies no repair outcome (no soft repair, REPAIRED,
UNREPAIRABLE or ``retest``). No op was accepted, so FAIL, the column fails,
the class counters and the fail queue are untouched, and a ROM's signature
register keeps the seed of the launch.

In held, the first grant sampled low sets GRANT_LOST and gives one
``grant_event``. The macro is kept until the pass ends, and the request with
it. GRANT_TIMEOUT and GRANT_LOST are cleared by ``clear``. ``grant_event`` is
a register, high for one cycle in the cycle after the edge that decided the
event.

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
     - any failing read, in stage 6, or a failing element compare
     - ``clear``, reset
   * - ``result.tested``
     - (cleared) a launch that timed out or was aborted while waiting for its
       grant
     -
   * - ``result.grant_timeout``, ``result.grant_lost``
     - see "Request and grant"
     - ``clear``, reset
   * - ``result.col_fail``
     - bit i on a read failing in bit i, in stage 6
     - ``clear``, reset
   * - ``result.ecc``
     - each failing codeword of a compared read, by class, in stage 7 (0 in a
       type without a code)
     - ``clear``, reset

``clear`` is a pulse at START with nothing in flight. Where it meets a rising
``test_en`` in one cycle, the rise wins for ``tested`` and ``session``.

``busy`` is the OR of the valid bits of stages 1 to 5 (1 to 6 in a type with
a code), including the reads waiting out the macro latency, the transparent
element compare up to its record, the end of the pass, and in repair mode the
repair analysis after a pass. It rises in the cycle after an accepted op is at
the collar input and falls in the cycle in which the last result is visible.
The context drops ``test_en`` in the cycle after its last op, which has then
already been taken at the collar input, so the collar sees ``test_en`` low
while its last reads are still in flight. The pass ends in the first cycle in
which ``test_en`` is low and stages 1 to 5 (1 to 6) are empty, and in repair mode
``busy`` stays high until the analysis has ended (2C + 6 cycles for C spare
columns, one cycle without spares), so ``test_mode`` and the context's
``ctx_done`` follow any soft repair. Without repair mode the analysis result
is not used, so it does not hold the test.

A lead read of a transparent pass is not compared, so it leaves the pipe with
its compress, one cycle before a compared read would leave stage 5. ``busy``
stays high for that cycle too, so every read is covered for L + 3 cycles from
the macro pins. At a pass end the end cycle covers it anyway. Under a hold
(PAUSE, LOG_FULL or a queue threshold) ``test_en`` stays high and only this
term keeps ``busy`` up, for example when a hold stops the context just after a
lead read.

In a type with a code the class counters take the last read at the same edge
as stage 7, so they are final in the cycle in which ``busy`` falls, as FAIL
is. The stage-7 push into the fail queue happens at the end of that cycle,
as the stage-6 push does in a type without a code.

Towards the log and the RA
--------------------------

Stage 6 feeds the collar's fail queue (``cmb_fail_fifo``, doc/diag.rst):
``result_valid`` with ``result_fail``, ``result_syndrome`` and ``result_log``
(address, op index, paired bit, element, iteration and session). In a type
with a code the same result goes through stage 7 first and reaches the queue
as ``log_valid``, ``log_fail`` and ``log_entry``. The queue's port is the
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
     - in repair mode and for a pass that was not aborted and took its
       macro, applies the table of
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
     - a read at the pins has its result exactly L + 3 cycles later, unless it
       is the lead read of a transparent run, and every result has its read
   * - ``a_lead_not_compared``
     - a transparent lead read at the pins has no result L + 3 cycles later
   * - ``a_tran_write``
     - a transparent write drives the checker's own copy of c XOR x with
       every byte enabled, x taken from the collar's write generator and c
       from the read data XOR the expected-data generator at the lead read
   * - ``a_restore_write``
     - a restore write drives the checker's copy of c, with every byte
       enabled
   * - ``a_restore_needed``
     - no op issues in a restore pass unless ``restore_need`` is set
   * - ``a_restore_same_pattern``
     - a restore pass that starts with ``written`` set keeps the set and
       index of the aborted pass (``cmb_tran_path_checker``)
   * - ``a_passthrough``, ``a_read_data``
     - functional mode passes the bus through, and read data always
   * - ``a_busy_accept``, ``a_busy_read``, ``a_busy_write``
     - ``busy`` covers every accepted op and every op in flight
   * - ``a_busy_ecc``, ``a_log_stage``
     - in a type with a code ``busy`` covers stage 6, and the fail queue
       takes each read result one cycle after stage 6 (in the same cycle in
       any other type)
   * - ``a_log_push``
     - in full-log mode and not muted, a failing read result is pushed in
       the cycle it reaches the fail queue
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

``cmb_grant_ctl_checker`` is bound to the handshake of every collar, ROM
collars included:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``a_req_after_low_grant``
     - the request never rises in the cycle after a grant sampled high
   * - ``a_take_with_grant``
     - in INFIELD mode ``test_mode`` rises only after a cycle with request
       and grant high
   * - ``a_req_in_test``, ``a_req_falls_with_mode``
     - in INFIELD mode the request is high while the macro is taken, and it
       never falls before the macro is given back
   * - ``a_req_infield``
     - the request is low with INFIELD clear
   * - ``a_wait_not_held``, ``a_event_pulse``
     - no ``grant_wait`` with the macro taken, and each ``grant_event`` lasts
       one cycle

The fail queue's overflow assertion (``cmb_fail_fifo_checker``, doc/diag.rst)
also holds for the signature records, and ``a_one_source`` checks that a read
record and a signature record never meet in one cycle.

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
address, ``paired`` set and the write's op index.

``collar_tran`` (tg) and ``collar_tran_th`` (th, L = 3) drive the op streams
of selects 12 to 14 and of a program of P sources and fixed levels of sets 4
to 9 as a context does: descriptors inside the previous pass, passes back to
back, the write gap G before each element's first write at every word. The
memory model starts from random content. Every write at the pins is checked
against the start content XOR the background of its own source, which the
bench computes from the specification's table. On a good memory
the bench checks that no record or FAIL appears and that every word ends at
its start value. With one stuck bit it checks FAIL, read records in full-log
mode, exactly one read record in first-fail mode, none in go/no-go, and every
signature record against the bench's own signature model fed from the lead
reads at the pins, each placed after its element's read records and before
later ones. ``collar_grant`` runs a tf collar in INFIELD mode against a stale
grant, a grant 40 cycles late, no grant (timeout), a grant dropped while the
macro is held, an ABORT while waiting, and INFIELD clear, and checks the
request, the take and the release to the cycle, the result flags, TESTED and
the number of grant events. A ra ROM collar runs the same launches under
``golden`` with a golden value that never matches, so it must fail its
verdict with one record where it took its macro, and keep FAIL clear, make
no record and hold its seed where it timed out or was aborted. In repair mode
the bench then runs three launches without a clear: a clean pass 1, a pass 2
that times out and must give neither REPAIRED nor UNREPAIRABLE nor
``retest``, and a clean pass 3 that gives REPAIRED. For the ABORT, ``collar_tran`` cuts the program
short inside a writing pass, at its last step, between passes, in a read-only
pass, in each iteration of select 14's loop and in every element of the
pattern program (30 cases on tg, 24 on th), and appends the restore pass a
context would send. It checks ``restore_need`` against the words at the pins
(some word differs from its start value), no read or write at the pins in a
restore pass that the collar does not need, no record or FAIL, the flag low
afterwards and every word back at its start value. The top-level tests run
the collar with these assertions on.

``collar_pins`` runs SRAM collars of types ta, tb, te, ea and rf and a ra ROM
collar on one op stream: a read-only pass first, then plain and masked writes
and a read. In every test-mode cycle it checks that the bits of ``wr_data``,
``wr_mask``, ``rd_addr`` and ``wr_addr`` above the type's width, mask and
depth are 0 and the repair port's unused spares are off, with an unknown
counting as nonzero, and that a ROM's write and repair ports are 0. It runs
from an unknown start in the four-state simulator, from a random one in
Verilator and from a random start of ``cmb_collar`` in the simulator.

``collar_tran_ea`` and ``collar_tran_eb`` run the same bench on the ECC types
ea and eb, where every read record and signature record leaves a stage later.
With the stuck bit the bench also checks the class counters (every failing
read is one correctable codeword, so CE equals the number of read records in
full-log mode and the other counters stay 0), and with ECC_LOG set it checks
the syndrome field of every read record against the stuck bit's column.

``collar_ecc`` runs ``cmb_collar_ecc`` alone on ea, eb, spad and fifo, with
the testbench playing the comparator's stage-6 result. Its reference is a
SECDED decoder of its own, built from the specification's list of columns:
it decodes the error, corrects the bit that the syndrome names and checks
whether the word is then right. The bench drives every error of weight 1 to 3
in each codeword of ea and eb (and of weight 4 on ea), random errors of
random weight over both codewords of ea and spad and over fifo, ECC_LOG set
and clear, a clear between them, and each counter on ea up to 65,535 with
reads that add 1 and 2, through 65,533 and 65,534. It checks every stage-7
output, ``busy`` and all four counters in every cycle.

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
and ``repair_value`` and the macro's repair port are driven 0. The test-mode
register and the request and grant handshake are the SRAM collar's
``cmb_grant_ctl``, and a ROM ignores ``op.transparent``.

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
``op.golden`` is high, the launch was not aborted and the collar took its
macro. The wide compare then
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
   * - ``result.repaired``, ``retest``, ``result.repair``, ``result.ecc``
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
