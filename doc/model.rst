Reference model
===============

The reference model is a transaction-level C model of Chengde-MBIST, written
from the interface specification alone. It decodes a program, produces the op
stream that each memory sees at its pins, runs that stream on a faulty memory
and reports what the collar should find. The SystemVerilog testbench calls it
through DPI-C, and its behavioral macro models keep their contents in the
model's faulty storage, so the injected faults and the prediction follow the
same rules.

The sources are in ``dv/model``, and ``dv/model/model.f`` lists them for both
simulators. They build warning-free as C11 and also compile as C++, which is
how Verilator builds C files from a file list.

Structure
---------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``cmb_model.h``
     - the DPI-C entry points, fault kinds and program select values
   * - ``cmb_model_int.h``
     - declarations shared by the sources
   * - ``cmb_types.c``
     - the memory-type table, typed in from the specification with the
       transparent-capable flag, signature taps and ECC organization, a
       16-bit adjacent type for the fault simulator, data-word helpers and
       the signature register step
   * - ``cmb_prog.c``
     - program RAM, the fourteen built-in programs, element decode and the
       START program check with its transparent rules
   * - ``cmb_walk.c``
     - the address walk, the scramble and each type's pass list
   * - ``cmb_bg.c``
     - the background sets on physical rows and columns
   * - ``cmb_fault.c``
     - the faulty memory and the random fault generator
   * - ``cmb_predict.c``
     - declared memories, fault lists, the prediction (the transparent run
       and the mode rules included), the scheduling bound and the storage
       behind the testbench's macro models
   * - ``cmb_log.c``
     - the fail-log prediction and the diagnosis record layout
   * - ``cmb_sched.c``
     - the batch launches of one START, which number the sessions
   * - ``cmb_fuse.c``
     - the eFuse array, the image encoder, the power-up decoder and the
       burn delta
   * - ``cmb_fsim.c``
     - the intra-word fault lists and the one-word fault simulator
   * - ``cmb_ecc.c``
     - the SECDED codes: H, syndromes, classes, the record field and the
       class counters
   * - ``cmb_ra.c``
     - the redundancy analysis, the two repairability searches and the
       random fault maps of the RA testbench

For each memory type the model expands the selected program once into a list
of passes. A pass holds its first op number, its walk (order, fast row or
column, complement), its op slots after hammer expansion and its data patterns.
Every background set depends on the row only through its parity, so a pass
keeps the patterns D and P for both row parities and each column select. Op n
of a memory is then found by a binary search over the passes, with no op list
stored, which keeps the chip table (192 memories, up to 81,920 ops each under
March C-) small.

A memory runs on its own in the model. A loop runs for the memory's own count,
and a pass it does not take part in is left out. Since the specification makes
every memory's op stream independent of the schedule, this is the stream that
the testbench sees at the memory's pins.

Program reading
---------------

The model reads the program format as follows where the specification leaves
room.

- Loop begin and loop end marks are read on march elements only. A retention
  delay uses its kind, delay count and delay shift, and sits inside a loop
  when it lies between the marks.
- An element with the last-level index mode inside a loop uses the loop's
  count. Outside a loop it uses its own count mode and count. The conversions
  end with such an element after their loop, which has to carry the loop's
  count fields again.
- An element with loop index mode outside a loop runs as iteration 0.
- A program select other than 0 to 13 holds no program, so the check refuses
  it for the missing END.
- The signature flag (bit 57) is read on march elements only. The check
  refuses a signature element with the write, hammer or byte-mask flag on any
  of its first ``op count`` ops, and ops past the count are not looked at.
- The pair field (bits 60:58) and pair source (bits 62:61) are read on march
  elements only, so a delay element with a reserved pair value passes. The
  check applies the specification's pair refusals to the first ``op count``
  ops, so a masked write past the count does not refuse a paired element.
- The ROM encodes ⇕ as order "either".

Op at the pins
--------------

``cmb_model_get_op`` gives for op n of a memory the direction, the logical
address, the data and a mask.

.. list-table::
   :header-rows: 1

   * - op
     - data
     - mask
   * - write
     - the source data, bits above B are 0
     - every byte enabled, or the pattern's bytes for a masked op
   * - read
     - the expected data
     - 0, or the enabled bytes for a masked read
   * - any op on a type without a write mask
     - as above
     - 0

On a ROM every op is a read, its data is the content word at its address
(what a fault-free ROM returns) and its mask is 0.

On a two-port type a paired element's writes carry paired reads, and the
op numbers count them: a paired read is the op right after its write, reads
the neighbour's logical address, expects the pass's background at the
neighbour under the pair source, and has mask 0. ``cmb_model_op_paired``
gives 1 for it, and its write is the op before it, issued in the same cycle.
Under select 11 the te stream starts element 1 with op 48, a read of address
0, then op 49 writes ¬D there and op 50 reads D at address 2, which is
physical (0, 1) after the column reverse. The write of (0, 3) at op 58 has
no neighbour at column + 1 and goes alone.

A masked read expects the source data in its enabled bytes and the inverse in
the others. For example, ta (two bytes of 8 bits) reading D = 0 with mask
pattern 0x1 expects 0xFF00 with mask 0x1.

Faulty memory
-------------

The storage holds one word of B bits per logical address, and the fault list
refers to cells as (logical address, data bit). A fault whose two cells lie in
one word is intra-word, otherwise inter-word, and both are allowed. An access
first finds the cells that the pin address reaches, then applies the op, then
the effects of the couplings, and then re-applies the state conditions (state
coupling, then stuck-at). Couplings act on cells, so a coupling whose
aggressor is reached through an address decoder fault still fires.

A write enables the bits of its mask (every bit on a type without a mask), and
a cell keeps its value in the other bits. A read returns the whole word.

The macro model leaves out the cells that a live spare replaces, through the
``_bits`` forms of the storage access. A bit that is not enabled is not
accessed at all: a write leaves it, and neither a read disturb on it nor a
coupling with it as aggressor fires, whether the op is a write or a read. A
neighbour coupling (crCF) fires only with both neighbours enabled. State
conditions still act on cells that are not accessed, because they depend on
the values held and not on the op.

.. list-table:: Fault kinds
   :header-rows: 1

   * - kind
     - name
     - cells
     - value
     - param
     - behaviour
   * - 0
     - stuck-at
     - addr, bit
     - held value
     - unused
     - the cell always holds value
   * - 1
     - transition
     - addr, bit
     - target of the failing transition
     - unused
     - a write that would take the cell from not value to value leaves it
       unchanged
   * - 2
     - no cell
     - addr
     - read value
     - unused
     - writes to addr are lost, reads return value on every bit
   * - 3
     - two cells
     - addr, aggr_addr
     - 0 wired AND, 1 wired OR
     - unused
     - a write to addr goes to both cells, a read of addr returns the two
       words ANDed or ORed
   * - 4
     - wrong cell
     - addr, aggr_addr
     - unused
     - unused
     - addr reads and writes aggr_addr's cell, and its own cell is never
       reached
   * - 5
     - state coupling
     - victim addr, bit; aggressor aggr_addr, aggr_bit
     - forced victim value
     - aggressor state
     - while the aggressor holds param the victim holds value
   * - 6
     - idempotent or inversion coupling
     - as 5
     - 0 or 1 forces, 2 inverts
     - aggressor transition target
     - a write that takes the aggressor from not param to param sets or
       inverts the victim
   * - 7
     - disturb coupling
     - as 5
     - 0 or 1 forces, 2 flips
     - 0 read, 1 write, or 2 + 2 op + x (op 0 read, 1 write)
     - a read of the aggressor's word, or a write that enables the
       aggressor's byte, forces or flips the victim. With param 2 to 5 only
       an op that finds (read) or leaves (write) x in the aggressor does
   * - 8
     - read disturb
     - addr, bit
     - sensitizing state, 2 either
     - 0 plain, 1 deceptive
     - a read of the cell while it holds value flips it. A plain fault
       returns the flipped bit, a deceptive one the old bit
   * - 9
     - retention
     - addr, bit
     - decayed value
     - threshold in cycles (at least 1)
     - when more than param cycles have passed since the last write of the
       cell, the next access finds value in it
   * - 10
     - concurrent restricted state coupling
     - addr, bit (1 to B-2)
     - forced victim value
     - bit 0 the state of bit-1, bit 1 the state of bit+1
     - while both neighbours of the victim in its word hold their states,
       the victim holds value
   * - 11
     - concurrent restricted disturb coupling
     - addr, bit (1 to B-2)
     - 0 or 1 forces, 2 flips
     - bits 0 and 1 as for 10, bit 2 the op (0 read, 1 write)
     - a read that finds, or a write that leaves, both neighbours in their
       states forces or flips the victim. A write must enable both
   * - 12
     - concurrent state coupling
     - addr, bit
     - forced victim value
     - the state of the other bits
     - while every other bit of the word holds param, the victim holds value
   * - 17
     - paired read
     - victim addr, bit
     - bit 0 the written bit, bit 1 the victim's state
     - relation 1 to 4 from the written word to addr
     - a read of addr in the cycle of a write whose neighbour at relation
       param is addr, where the write enables bit with value bit 0 and the
       cell holds value bit 1, returns the inverse of the cell in that bit.
       The cell keeps its value
   * - 18
     - paired read and flip
     - as 17
     - as 17
     - as 17
     - as 17, and the cell takes the inverse too
   * - 19
     - paired write
     - victim addr, bit
     - target of the failing transition
     - relation 1 to 4 from addr to the word read
     - a write of addr in the cycle of a read of its neighbour at relation
       param leaves bit unchanged where it would take it from not value to
       value

The order inside one access matters in a few cases, and the model fixes it as
follows.

- Coupling effects apply after the op. A read returns the data from before a
  disturb, and a write to a word that holds both cells of an intra-word
  coupling is overridden by the coupling.
- A retention cell that has never been written does not decay. This keeps the
  storage independent of the absolute cycle at which the testbench starts.
- Decay is checked when the cell's word is accessed, so a state coupling
  whose aggressor decays takes effect at the aggressor's next access.
- Effects do not chain: a victim forced by one coupling does not act as the
  aggressor of another in the same access. Stuck-at cells stay stuck.
- The first address decoder fault listed for an address decides how it is
  reached.

``cmb_model_add_fault`` returns -1 for a memory that was not declared, an
unknown kind, an address or bit outside the type, a coupling whose two cells
are the same, a decoder fault from an address to itself, or a value or param
outside the table. Fields that a kind does not use are ignored.

Kinds 0 to 12 apply to SRAM types, kinds 13 to 16 to ROM types (see "ROMs"
below) and kinds 17 to 19 to two-port types (see "Two-port memories").
``cmb_model_add_fault`` refuses a kind on any other type, and
``cmb_model_random_faults`` adds nothing there.

Random faults
~~~~~~~~~~~~~

``cmb_model_random_faults`` draws its faults from a SplitMix64 generator
seeded from the seed, memory number and kind, so a seed always gives the same
list. Half of the couplings of kinds 5 to 7 are intra-word, and kinds 10 to
12 always are. Random disturb couplings use param 0 and 1 only, and random
inter-port faults draw the relation from 1 to 4. The retention threshold is drawn
from 1 to 64 times the depth, so a march element without a delay never reaches
it but a delay of the right length does.

Prediction
----------

``cmb_model_predict`` runs the selected program on every declared memory, each
on a private faulty memory that starts from its start content (all zeros
unless the testbench gave words, see "Transparent in-field test") with the
fault list applied. A read fails when any of its B bits differs from the expected data.
For each memory the model keeps the fail flag, the column-fail vector and the
first 16 failing reads (op number, address, expected and returned data). When
the program check fails, START runs nothing, and every memory predicts no ops
and no fail.

The retention clock of the prediction is an approximation. Ops of a memory
follow each other one per cycle, a retention delay adds its
``delay_count << delay_shift`` cycles, and nothing else passes time. In the
real block a memory also waits at element barriers, holds and batch launches,
so tests choose retention thresholds far from every such gap, and the outcome
cannot depend on the schedule.

The model does not count log-full holds either. Such a hold lasts from the
cycle the log fills until the host has drained it and written CONTINUE, so
its length is the host's choice, and the cycle in which the log fills
depends on how every memory's records meet in the collectors' and the log's
round robins, on the queue thresholds and on the batch launch times. Counting
it would take a cycle-accurate copy of the scheduler, the sequencers and the
log path, driven by the host's own access timing, so full-log runs with many
fails leave retention faults out.

Fail log
~~~~~~~~

The prediction also keeps every failing read of a memory as a diagnosis
record, in op order: memory number, logical address, element index (the
element's position in the program, delay elements counted), loop iteration (0
outside a loop), op index within the element (a hammer op repeats its index),
and the syndrome of the B data bits, which is the lowest and highest failing
bit and the failing bit count saturating at 15 (or the codewords' syndromes
and classes with ECC_LOG set, see "ECC-aware testing"). A paired read's record has
the paired bit (word 1 bit 19) set and the op index of its write. ``cmb_model_set_diag_mode``
takes MODE.DIAG_MODE and decides how many of them the log shows: none in
go/no-go, the first one in first-fail mode and all of them in full-log mode.
The mode can be set before or after the prediction.

The session counts batch launches, so it depends on the schedule and not on
the op stream. The model numbers the launches with the batch rule of the
scheduler chapter (doc/scheduler.rst), run as events over the memories that
``cmb_model_set_enable`` leaves enabled, with the budget of
``cmb_model_set_budget`` and the groups that ``cmb_model_set_collars`` gives
(memory m is in group m / collars). Every declared memory is enabled, the
budget is 0xFFFF and all memories share one group until a test says
otherwise. Each pass of each memory is one launch member, and a re-test joins
its group's pending set once the batch of its last pass is done.

The events use the rule's order (type cycles, then type number, then group),
the budget, the four contexts of a group, one launch every six cycles,
backfill and the delays after ``ctx_done`` (the context free one cycle later,
the power three cycles later). A batch runs for its type's ops and delays plus
a fixed fill of 24 cycles, which stands for the launch, the pipeline and the
end of the pass. The real fill differs a little by read latency and the
model counts no hold, so two launches whose order hangs on a few cycles can
come out swapped. Tests that compare sessions with the model choose cases
whose order is clear by tens of cycles, and the others hand the session of
the result window to ``cmb_model_set_session``, which puts it into every
record of that memory, or set one pass's session with
``cmb_model_set_pass_session``. For example, tb_mix's buf, tb and ta under
the program "⇑(w0) ⇓(r0)" with faults that take tb through three passes and
the other two through two launch as buf, ta and tb (sessions 0 to 2, in rank
order), then tb's re-test (3), ta's (4), tb's third pass (5) and buf's
re-test (6). ``cmb_model_sessions`` gives the launch count for SESSIONS.

Repair passes
~~~~~~~~~~~~~

With ``cmb_model_set_repair_mode`` on, each memory runs the program again
for every re-test, as the interface's table of repair passes says. Pass 1
starts from the register given by ``cmb_model_set_repair`` (all spares free
by default). Every failing read of a pass goes to the RA model below with
its physical row and fail vector, and the end of the pass follows the table:
a clean pass ends the memory (REPAIRED when p > 1), an unrepairable pass, a
solution that adds nothing or a pass p = MAX_PASSES ends it as UNREPAIRABLE,
and otherwise the solution becomes the register of pass p + 1. A type without
spares has an RA with no spare, so any fail makes it unrepairable.

The passes run on one faulty memory in a row, so the main array keeps its
contents from one pass to the next and the retention clock runs on. The
spares have storage of their own, zero at the start of the prediction, and
follow the macro rules of doc/ra.rst: a spare column serves its IO in every
row, spare rows included, a spare row serves the rest of its row, and the
higher-numbered of two enabled spares wins. As in the testbench's macro
models, an op does not reach the main array's cells under a live spare: a
word in a spare row is not accessed there at all, and a word with a bit under
a spare column is accessed through the ``_bits`` forms without that bit. So a
coupling whose aggressor lies under a live spare, or an address decoder fault
whose faulty address does, stays silent. For example, tb with spare row 0 on
row 3 and an idempotent coupling from a cell of row 3 to one of row 11 fails
no read under March C-, though the same coupling is caught without the
spare (``top_one_repair_spare_faults``). ``cmb_model_add_spare_fault`` makes
a spare cell read a fixed value, a cell of spare row k being (column select,
IO) and a cell of spare column k being (position, column select), where the
positions are the main rows followed by one per spare row.

The fail log keeps the records of every pass, pass by pass. In first-fail
mode it shows the first failing read of each pass that failed. The fail flag
and the column-fail vector gather over all passes. For example, tb under
March C- with IO 3 stuck in rows 2, 4 and 6 and the spare column's cell at
row 9 stuck at 1 runs three passes: the first takes the spare column, the
second fails three reads at row 9 and takes a spare row there, and the third
is clean (``top_*_diag_repair_retest``).

For example, a stuck-at-1 at address 10, bit 13 of ta under March C- gives
three records in full-log mode, at elements 1, 3 and 5 with op index 0, each
with bit 13 as lowest and highest failing bit and a count of 1. In first-fail
mode only the one at element 1 remains.

ROMs
----

The ROM types brom, lrom, ra and rb sit in the type table with their kind,
scramble, weight and signature polynomial. With te, the transparent test
types tf, tg and th and the ECC test types ea and eb after them the model has
23 types, and the fault simulator's 16-bit type w16 follows as number 23. Type fa, which only the
analysis proofs use, is not in the model.

Content
~~~~~~~

A ROM memory's storage holds its content, all zeros until the testbench
gives one. ``cmb_model_load_rom`` reads a file with one hexadecimal word per
line in address order, as ``dv/bin/gen_rom`` writes them
(``dv/tests/cases/rom/tb_rom/mem<N>.hex``). Blank lines are skipped, and the
file must hold exactly depth words, each no wider than the type, or the call
returns -1 and the content stays as it was. ``cmb_model_set_rom_word`` sets
one word. The content is read-only: ``cmb_mem_write`` on a ROM does nothing,
and ``cmb_mem_clear`` puts the content back and forgets the previous read.
The macro model reads a ROM through ``cmb_mem_read`` as it reads an SRAM,
and gets the content with the ROM faults applied.

Launch
~~~~~~

A memory takes part in an element by the rule of ``elem_takes_part`` in
``cmb_pkg``: a ROM type in signature elements only, an SRAM type never in
one except a transparent-capable type in transparent mode. A type that takes part in no march element before END (loop counts
left out) is not launched. Such a memory predicts no ops, zero passes, no
fail and a zero signature, is in no session and does not count in the
budget or in ``cmb_model_schedule_bound``. So a program of retention delays
alone launches nothing and ``cmb_model_sessions`` gives 0, and a brom of
weight 3 under March C- does not refuse a budget of 1.
``cmb_model_tested`` gives the expected TESTED of an enabled memory.

Signature prediction
~~~~~~~~~~~~~~~~~~~~

A launched ROM runs its op stream on a private copy of its storage with its
fault list. The signature register starts at W ones, and every word that a
read returns is compressed in op order with the step of the specification,
``S' = (S << 1 mod 2^W) xor (S[W-1] ? P : 0) xor d``. Every read of every
signature element of the launch goes into the same register, and retention
delays change nothing. ``cmb_model_signature`` gives S, and
``cmb_model_col_fail`` gives the same value for a ROM, since RESULT_COLFAIL
shows the signature there. Reads that return another word than the content
are kept as failing reads for information (``cmb_model_fail_read_count``),
but only the verdict sets FAIL.

The verdict is taken only under select 10. Its golden is the one that the
testbench hands over from the build's ``rom_golden`` with
``cmb_model_set_rom_golden``, or else the model's own, which is the
signature of the fault-free content under the ROM program (every word read
up, then down, in fast-column order). ``cmb_model_rom_golden`` gives the
model's own value. ``cmb_model_rom_verdict`` is 0 for no verdict (another
program, or not launched), 1 for a match and 2 for a mismatch. A mismatch
sets FAIL and, in first-fail and full-log modes, adds one signature record:
element 63, iteration 0, op index 0, the address field D[12:0] and the
syndrome fields D[20:13], D[28:21] and D[31:29] of ``D = S xor golden``.
Its op number is the ROM's op count, since the record is made when the pass
ends. In repair mode a failing ROM is UNREPAIRABLE after its one pass.

The model does not see ABORT, so the testbench drops the verdict and the
record of an aborted launch itself.

For example, a ra holding word ``0x10203 a + 0x5a5a5`` at address a, with
bit 3 of word 5 stuck at the other value, returns a wrong word on two reads
(one per element), and gives verdict 2 and one record under select 10
(``make model-test``).

ROM faults
~~~~~~~~~~

The specification leaves ROM fault models to the model. A ROM fault acts
when a read returns data, so it is the same whether or not the word has
been read before, except for the previous-address fault.

.. list-table:: ROM fault kinds
   :header-rows: 1

   * - kind
     - name
     - addr, bit, aggr_addr
     - value
     - behaviour
   * - 13
     - stuck bit
     - word, data bit
     - stuck value
     - that bit of that word always reads value
   * - 14
     - stuck column
     - column select (0 to mux-1), data bit
     - stuck value
     - the bit reads value on every word whose physical column select is
       addr, in every row
   * - 15
     - address decoder
     - address a, unused, word b
     - 0 word b, 1 AND, 2 OR
     - a read of a returns word b, or the AND or the OR of words a and b
   * - 16
     - previous address
     - address a, unused, address p
     - unused
     - a read of a directly after a read of p returns word p

Stuck bits and stuck columns act on the words that a decoder or
previous-address fault brings. The first previous-address fault that matches
decides a read, then the first decoder fault on its address. "Directly
after" means the memory's previous read since its storage was cleared,
whatever the cycles between them. The ROM program reads a word after
another only along its walk, so a previous-address fault is sensitized only
where p comes just before or just after a in the walk.

ROM fault simulator
~~~~~~~~~~~~~~~~~~~

``dv/model/test/rom_sim.c`` fills ra (24 bits, narrower than 32) and rb (40
bits, wider) from a fixed seed and runs every ROM fault alone under
select 10: every word, bit and value for stuck bits, every column select,
IO and value for stuck columns, every ordered pair and mode for decoder
faults, and every ordered pair for previous-address faults. It counts the
faults that change at least one read word and checks that each of them
changes the signature and gives verdict 2. ``make model-test`` prints:

.. list-table:: ROM faults under select 10
   :header-rows: 1

   * - type
     - kind
     - faults
     - change a read
     - change the signature
   * - ra
     - stuck bit
     - 2,304
     - 1,152
     - 1,152
   * - ra
     - stuck column
     - 96
     - 96
     - 96
   * - ra
     - address decoder
     - 6,768
     - 6,762
     - 6,762
   * - ra
     - previous address
     - 2,256
     - 94
     - 94
   * - rb
     - stuck bit
     - 3,840
     - 1,920
     - 1,920
   * - rb
     - stuck column
     - 320
     - 320
     - 320
   * - rb
     - address decoder
     - 6,768
     - 6,768
     - 6,768
   * - rb
     - previous address
     - 2,256
     - 94
     - 94

Half of the stuck bits hold the value the content has already. The six
decoder faults of ra that change nothing are AND or OR modes on word pairs
whose bits nest, and the 94 previous-address faults are the 47 neighbours in
the walk, in each direction. A single wrong word cannot alias, because its
two reads inject the same error 96 steps apart at most and the polynomials
are maximal-length, so all the stuck-bit results follow from the step. The
other kinds could alias in principle and none does on this content.

The same program then reads ``rtl/cfg/tb_rom/cmb_cfg_pkg.sv``, takes the
type of each memory from ``GROUP_TYPES`` and each ``N: golden =
DATA_W'(W'hX);`` line, loads ``mem<N>.hex`` and checks that the model's own
golden and its predicted signature both equal the generated one, with a
passing verdict. ``dv/bin/gen_rom`` and the model are written apart, so this
checks the polynomials, the walk and the scramble of every ROM type on both
sides. A missing file, an unparsed line or a ROM without a golden fails the
check.

Fuse images
~~~~~~~~~~~

The fuse part keeps its own copy of the 256-word eFuse array, which only
``cmb_fuse_clear`` empties, so it outlives ``cmb_model_reset`` the way the
array outlives a reset. It follows "Repair registers and fuses" in the
interface specification and takes the repairable memories, their spares and
address widths from the declared memories. A spare is numbered with the spare
rows first (0 to R-1) and the spare columns after them (R to R+C-1), and its
value is passed as one integer, ``address | enable << 16 | retired << 17``.

A test plans an image spare by spare with ``cmb_fuse_plan`` (keep, load with
an address, retire) and writes it at a chosen word with ``cmb_fuse_encode``,
which ORs the words into the array, as programming does. ``cmb_fuse_load``
runs the power-up search and decode over the array. ``cmb_fuse_burn`` takes
the present values given by ``cmb_fuse_set_present``, decodes the array as
the burn does, forms the delta image and writes it at the next free word. It
returns the BURN_RESULT it predicts, GOOD, NOTHING or NO_ROOM. VERIFY and
NOT_FOUND depend on the eFuse macro's behaviour, which the testbench injects,
so the test predicts those itself.

For example, the specification's image for ``tb_one`` that loads spare row 1
of memory 1 with row 19 comes out as ``0xC3A5_5A3C``, ``0xFFF1_000E``,
``0x0000_04D2`` and ``0x0E88_93C3``.

The scheduling bound for a budget is max(longest memory, ceil(sum of weight x
ops / budget)) over every declared memory that ``cmb_model_set_enable`` leaves
enabled. It is -1 where such a memory's weight exceeds the budget, since START would then be
refused with BUDGET_ERR. Ops here are issue cycles, so paired reads add
nothing, and the weight is the charged one (see "Two-port memories"). For
the chip table under March C- the bound is 300,374 cycles at budget 120 and
4,505,600 at budget 8.

Two-port memories
-----------------

A paired element makes a two-port memory read its read port in the cycle of
each write, at the written cell's physical neighbour. The pass keeps the
relation and the pair source, and for each step of its walk the count of
paired reads before it, so the op stream stays a binary search: first over
the passes by listed op number, then over the steps of the pass. Issue
cycles do not move, since a paired read takes the cycle of its write, so the
retention clock, the scheduler's cycle counts and ``cmb_model_ops_per_memory``
count the ops without the paired reads. A single-port type and a ROM get no
paired reads.

The prediction runs a paired cycle as the macro model does: the read first,
then the write. A failing paired read counts as any failing read: it sets the
fail flag and the column-fail vector, goes to the RA at the neighbour's
physical row, and is kept as a fail read and a log record.

Charged weight
~~~~~~~~~~~~~~

A two-port type is flagged when it takes part (loop counts left out) in a
march element with a pair other than 0 and a write among its first ``op
count`` ops. Under select 11 every two-port type is flagged. A flagged type is
charged its paired weight in the budget check, in the batch weights of the
sessions and in the scheduling bound, and every other type its weight. So
under select 11 a te (weight 1, paired weight 2) with a ta (weight 2) refuses
a budget of 1, and the bound at budget 2 is 34 x 48 + 34 x 64 = 3,808 cycles.

Macro model
~~~~~~~~~~~

The inter-port faults need both accesses of a cycle. Before the read and the
write of a cycle with both ports busy, ``cmb_tb_sram`` calls ``cmb_mem_pair``
with both addresses, the write data, the write mask and the cycle, and the
storage keeps them for that cycle only. A read or write of another cycle, or
at another address, does not see them. The macro model also flags a read and
a write of one address in one cycle on a two-port macro in test mode, from
its ``test_mode`` input (the collar's ``mem_test``). The testbench's random
functional traffic can read and write one address in a cycle, so the check is
off while ``test_mode`` is low or left open.

Inter-port fault simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~

``pair_sim`` first checks select 11 on every type of the table: 34 issue ops
per word on every SRAM type and none on a ROM, no fail on a fault-free
memory, and on two-port types one paired read per write where the neighbour
exists, counted per written word. That is 16 for a word away from the edges
and 4 fewer for each missing neighbour. Then it places every inter-port fault
on tc, te and ld: every victim cell and bit for which the relation has a
neighbour, kinds 17 and 18 with the four values and kind 19 with both, and
runs select 11 and March C- (select 2) on each. The faults of one word and
one kind, value and relation touch disjoint bits and each fires on its own
bit only, so they run together and the column-fail vector tells which ones a
program detected. On te every fault also runs alone, and the two outcomes
must agree.

The run fails unless select 11 detects every fault and March C- none. The
counts below are from ``make model-test``, which takes about 13 seconds of
CPU for this part.

.. list-table:: Inter-port faults detected (select 11 / March C-)
   :header-rows: 1

   * - type
     - relation
     - paired read
     - paired read and flip
     - paired write
   * - tc (32 x 12, mux 2)
     - column + 1 or - 1, each
     - 768 / 0 of 768
     - 768 / 0 of 768
     - 384 / 0 of 384
   * - tc
     - row + 1 or - 1, each
     - 1,440 / 0 of 1,440
     - 1,440 / 0 of 1,440
     - 720 / 0 of 720
   * - te (48 x 10, mux 4)
     - column + 1 or - 1, each
     - 1,440 / 0 of 1,440
     - 1,440 / 0 of 1,440
     - 720 / 0 of 720
   * - te
     - row + 1 or - 1, each
     - 1,760 / 0 of 1,760
     - 1,760 / 0 of 1,760
     - 880 / 0 of 880
   * - ld (128 x 64, mux 2)
     - column + 1 or - 1, each
     - 16,384 / 0 of 16,384
     - 16,384 / 0 of 16,384
     - 8,192 / 0 of 8,192
   * - ld
     - row + 1 or - 1, each
     - 32,256 / 0 of 32,256
     - 32,256 / 0 of 32,256
     - 16,128 / 0 of 16,128

March C- never reads and writes in one cycle, so none of these faults can
fire under it. Select 11 catches a disturbed read at the paired read itself,
and a write that did not take at the next element's read of the written word.

Paired reads per memory under select 11 are 368 on tc, 640 on te, 1,520 on ld
and 28,640 on fifo.

Transparent in-field test
-------------------------

``cmb_model_set_transparent`` sets MODE.TRANSPARENT for the next check and
prediction, and ``cmb_model_set_infield`` sets MODE.INFIELD. The model has no
request and grant handshake, so INFIELD only takes part in the mode rules.
With TRANSPARENT set the program check adds the rules of the specification's
"Transparent programs" (see "Transparent check" below), and
``cmb_model_start_error`` gives the ERROR bits that START would set:
PROG_ERR (bit 0), BUDGET_ERR (bit 1) and MODE_ERR (bit 6), together where
several apply. Selects 12 to 14 with TRANSPARENT clear give MODE_ERR. For a
refused program the budget counts the types of the march elements ahead of
the first refused element, which ``cmb_model_refused_element`` returns. A
START refused for its program or its mode runs nothing, so every memory
predicts no ops, no fail and no session. A budget error leaves the
predictions as they were before this chapter existed: the sessions are 0,
but each memory still runs.

In transparent mode a signature element runs on the ROMs and on the
transparent-capable SRAMs (spad, cache, buf, fifo, tf, tg and th), and every
other march element on the SRAMs by the take-part rule, its intra-word class
included. The type table carries the flag and the signature taps of each
transparent-capable type, and the write gap G is the type's read latency plus
one.

Transparent check
~~~~~~~~~~~~~~~~~

The check follows one pattern for each organization (adjacent, interleaved
and sub-array) through the program. A pattern is a set, a level and an
inverse flag, and the level is either fixed or counted from the loop's open
iteration i (level o + i for an element in loop index mode with index o
inside the loop). Patterns are normalized before they are compared: set 8
becomes set 4, sets 1 to 3 drop their level, and every pattern that is zero
for any width (set 0, a fixed level 0 of sets 4 to 9, a fixed level beyond
the range of sets 5, 6 and 9) becomes set 0, keeping its inverse flag. Solid
D is set 0 without the flag. Two patterns are equal when all four fields
are, so a loop level never equals a fixed one.

Each march element that is not a signature element is checked for each
organization that takes part in it: its op 0 must be a read whose pattern
equals the organization's kept pattern, and the organization then keeps the
pattern of the element's last write op. In a loop the first body element of
an organization is compared at i = 0 (a P level o - 1 then reads as
max(o - 1, 0)), and its op 0 is remembered. At the loop end that read, one
iteration on (a loop level raised by 1), must equal the kept pattern. An
organization that wrote in the body then takes what the last iteration left:

- under count mode 0 a loop level o becomes the fixed level o + count - 1 (at
  least 0) and is normalized;
- under count mode 1 a loop level of set 4, and under count mode 2 one of
  set 7, becomes solid when o + count is 2 or more;
- every other loop level refuses the program at the loop end, and so does any
  pattern other than set 0 left under count mode 1 or 2.

END is refused unless all three kept patterns are solid D. Sets 1 to 3 can
never be entered, since their P is the pattern itself and no first read can
then read solid D. For example, select 14's loop element reads P at level 0
(solid) in iteration 0, leaves set 4 at level 1 + i, reads level
1 + (i + 1) - 1 next, and after ``ceil(log2 B) + 1`` iterations leaves
level ``ceil(log2 B) + 1``, which lies beyond the set's range on every width,
so the adjacent and interleaved organizations end at solid D. The sub-array
organization sits the loop out and keeps solid D from element 6.

Content
~~~~~~~

Every memory starts from its start content, all zeros unless the testbench
gives words. ``cmb_model_set_word`` sets one word of it and also loads the
word into the testbench storage behind ``cmb_mem_read``, as if it had been
written before the faults acted. The state conditions are applied again at
once, so a stuck-at cell shows its stuck value from the start.
``cmb_mem_clear`` then returns the storage to the start content. A live
spare's cells start with the start content of the words it serves. After the
prediction ``cmb_model_get_word`` gives the final content, which is the cells
of each logical address as the run left them with the bits under live spares
taken from the spares. A fault-free memory ends at its start content, and a
faulty one differs where its fault changed the cells. Note that a decoder
fault can make the final content differ from what a read returns.

Run
~~~

The model runs a transparent program as the collar does. An op's pattern x
is the background that its source names at the word's row and column select:
D the pass's pattern of the element's set, not D its inverse, P the pattern
one level down (level 0 at level 0) and not P its inverse. At each step of a
pass the first op (op 0, its first repeat under hammer) is the first read.
It captures c = data xor x and is compressed into UP or DOWN in a signature
element (by the element's order, either counting as up) or into E in any
other element. It is not compared. Every later op at that step uses c xor x
for its own source: a write drives it with every byte enabled, and a read
expects it and is compared exactly, with the fail vector, the column-fail
vector, the records and the RA as in any run. After the last step of a march
element that is not a signature element, E is compared with the prediction
of its order. A mismatch sets FAIL (not the column-fail vector), counts in
``cmb_model_signature_fails`` and makes one signature record with the
element index, iteration 0, op index 0, PAIRED 1 and the low 32 bits of
D = E xor prediction (D[12:0] in word 0 bits 30:18, D[31:13] in word 2 bits
18:0). The record follows the element's read records, and its op number is
the element's last op. In first-fail mode the log shows the first failing
read of the run and every signature record. ``cmb_model_fail_read_count``
counts the exact compares only. ``cmb_model_signature_aliases`` counts the
compares that matched although the element's first reads differed from
those of the signature element that made the prediction, which is aliasing.

The op stream at the pins follows the run: ``cmb_model_get_op`` gives c xor x
as the data of every SRAM op, with the c that the step's first read captured,
so a faulty memory's writes carry what it returned. The model keeps only the
captures that differ from the start content. ``cmb_model_op_lead`` gives the
op word's lead bit (the first issue at its address, in any mode, and never
on a paired read), and ``cmb_model_op_gap`` the idle cycles that the context
leaves before the op. That is G before the first issue of the first write op
at each step of a pass with a write in transparent mode, and 0 everywhere
else. ``cmb_model_op_cycle`` gives the op's issue cycle counted from the
memory's first op, which is one cycle after the op before it plus its gap,
with retention delays in between (a paired read has its write's cycle). For
example, tf (G = 2) under select 12 starts element 2 at op 64, a lead read of
address 0 with data c0 in cycle 64. Op 65 writes not c0 in cycle 67, op 66
reads not c0 in 68 and op 67 is the lead read of address 1 in 69. The last
op, 415, issues in cycle 671, so the memory's 416 ops take 672 = 21 x 32
cycles.

Under select 14 on tg (B = 8, G = 3) the loop starts at op 312 in cycle
600. In iteration i the step at address a reads c xor pattern i of set 4
(pattern 0 being zero), writes and reads c xor the inverse of pattern i + 1,
then writes and reads c xor pattern i + 1, and pattern 4 is zero again. The
memory's 792 ops take 1,368 = 57 x 24 cycles.

``cmb_model_ops_per_memory`` still counts ops per memory, which on a
transparent-capable type are 13 per word under select 12, 15 under select 13
and 18 + 5 ceil(log2 B) under select 14 (13 on a sub-array type), and 2 per
word on a ROM. ``cmb_model_cycles_per_memory`` adds the write gaps and the
retention delays, as the START pass and the batch ends count them, and
``cmb_model_schedule_bound`` counts the ops and the gaps. The self-test
checks both against the specification's table of cycles per word for every
transparent-capable type (select 14: 97 on spad, 92 on cache, 89 on buf, 21
on fifo, 56 on tf, 57 on tg and 29 on th). An ordinary run has no gap.

The model does not model ABORT, so neither the restore pass nor its compare
is predicted, and tests check the restored content against the start
content directly. ``cmb_model_held_pattern`` gives what a restore needs: the
pattern x that a word holds (as c xor x) once a number of the memory's ops
have been issued, which is the pattern of the last write issued at that word
and 0 before any. Taken at the end of the step where the context stops, it
is the P1 of the specification below the stop step and the memory's resting
pattern from there on. For the specification's example (select 14 on tg,
ABORT at step 10 of iteration 2) it gives pattern 3 of set 4 at steps 0 to 9
and pattern 2 at steps 10 to 23. The request and grant handshake and the
period timer are not modelled.

.. list-table:: Transparent calls
   :header-rows: 1

   * - function (SystemVerilog view)
     - result
   * - ``void cmb_model_set_transparent(int enable)``, ``void cmb_model_set_infield(int enable)``
     - MODE.TRANSPARENT and MODE.INFIELD for the next check and prediction
   * - ``int cmb_model_start_error()``
     - the ERROR bits of START: 0x01 PROG_ERR, 0x02 BUDGET_ERR, 0x40
       MODE_ERR
   * - ``int cmb_model_refused_element()``
     - the index of the element that the program check refuses (END's own
       index when it is refused at END, the program's length when it has no
       END), or -1 for an accepted program
   * - ``int cmb_model_set_word(int mem, int addr, input bit [255:0] data)``
     - one word of the start content, also loaded into the storage (a ROM's
       content word on a ROM); 0, or -1
   * - ``int cmb_model_get_word(int mem, int addr, output bit [255:0] data)``
     - the final content after the prediction (the start content of a memory
       that did not run); 0, or -1
   * - ``int cmb_model_op_lead(int mem, int index)``, ``int cmb_model_op_gap(int mem, int index)``
     - the op's lead bit and the idle cycles before it
   * - ``longint cmb_model_op_cycle(int mem, int index)``
     - the op's issue cycle from the memory's first op, or -1 beyond the
       stream
   * - ``longint cmb_model_cycles_per_memory(int mem_type)``
     - ops, write gaps and retention delays of one memory of the type
   * - ``int cmb_model_signature_fails(int mem)``, ``int cmb_model_signature_aliases(int mem)``
     - element compares that failed, and compares that matched over a
       different first-read stream; -1 for a memory not declared
   * - ``int cmb_model_held_pattern(int mem, int ops, int addr, output bit [255:0] pattern)``
     - the pattern that the word holds once the memory's first ``ops`` ops
       have been issued; 0, or -1 for an undeclared memory, a ROM or an
       address past the depth

Transparent fault simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/test/tran_sim.c`` runs each transparent program against the
program it is derived from, on tf (interleaved), tg (adjacent) and th
(sub-array): select 12 against March C- (select 2), select 13 against March
LR (select 3) and select 14 against the word-oriented March C- for uCFst
(select 5). The originals run non-transparently from the all-zero start, so
their first write gives the background, and the transparent programs run
from three random start contents. A case is one fault under one start
content, and it is lost when the original detects the fault and the
transparent program does not. The full fault list holds, one fault at a
time:

- stuck-at and transition faults of every cell, both values, and read
  disturbs of every cell with the three sensitizing states, plain and
  deceptive;
- every address decoder fault: no cell with both read values, and two cells
  (AND and OR) and wrong cell for every ordered pair of addresses;
- state, idempotent and disturb couplings (every aggressor state or
  transition, every forced, inverting or flipping effect and the six disturb
  conditions) between every ordered pair of bits of the first and of the last
  word, and from every word to the words one to three addresses and half the
  depth away in both directions, at one bit pair per word pair that moves
  with the two addresses.

The uCFst list holds every fault of the uCFst class (see "Intra-word fault
simulator") in every word, which includes the rCFst faults. Retention faults
are left out because these programs have no delay. Each program is held to
its rule, and the run fails when a case breaks it:

.. list-table:: Rules of the transparent fault simulation
   :header-rows: 1

   * - program
     - list
     - rule
   * - 12, 13, 14
     - full
     - no lost case except couplings within one word, which are counted
   * - 14
     - uCFst
     - no lost case on adjacent and interleaved types (tf, tg); counted only
       on th, which sits out the loop of both programs

Every lost fault is printed on a ``LOST`` line with its seeds, marked where a
compare was aliased and where the case breaks the rule. A model error fails
the run too: a listed fault refused, a START refused, or a fault-free memory
that fails or does not end at its start content. The figures below are from
``make model-test``, which takes about 47 seconds of CPU for this part, run
as three processes.

.. list-table:: Transparent fault simulation (cases over three start contents)
   :header-rows: 1

   * - type
     - program, list
     - faults
     - detected by the original
     - detected by compare
     - by signature only
     - lost
   * - tf
     - 12, full
     - 27,536
     - 18,800 (56,400 cases)
     - 27,328
     - 24,192
     - 4,880 (2,570 faults)
   * - tf
     - 13, full
     - 27,536
     - 18,800 (56,400 cases)
     - 25,072
     - 26,448
     - 4,880 (2,570 faults)
   * - tf
     - 14, full
     - 27,536
     - 21,604 (64,812 cases)
     - 40,424
     - 24,192
     - 196 (164 faults)
   * - tf
     - 14, uCFst
     - 30,720
     - 30,720 (92,160 cases)
     - 92,160
     - 0
     - 0
   * - tg
     - 12, full
     - 11,128
     - 8,872 (26,616 cases)
     - 9,230
     - 16,200
     - 1,186 (600 faults)
   * - tg
     - 13, full
     - 11,128
     - 8,872 (26,616 cases)
     - 8,732
     - 16,698
     - 1,186 (600 faults)
   * - tg
     - 14, full
     - 11,128
     - 9,518 (28,554 cases)
     - 12,291
     - 16,200
     - 63 (54 faults)
   * - tg
     - 14, uCFst
     - 5,376
     - 5,376 (16,128 cases)
     - 16,128
     - 0
     - 0
   * - th
     - 12, full
     - 12,864
     - 8,328 (24,984 cases)
     - 12,962
     - 9,360
     - 2,662 (1,450 faults)
   * - th
     - 13, full
     - 12,864
     - 8,328 (24,984 cases)
     - 11,708
     - 10,614
     - 2,662 (1,450 faults)
   * - th
     - 14, full
     - 12,864
     - 8,328 (24,984 cases)
     - 12,962
     - 9,360
     - 2,662 (1,450 faults)
   * - th
     - 14, uCFst
     - 8,448
     - 4,224 (12,672 cases)
     - 3,140
     - 0
     - 9,532 (4,170 faults)

No case is lost to aliasing, and no stuck-at, transition, decoder, read
disturb or inter-word coupling fault is lost, so no rule is broken. Every
lost case is a coupling within one word. The march flips both cells of such
a coupling together, so the two cells keep the relation that the content
gives them. The solid originals see equal cells, and a content with unequal
cells sensitizes other couplings instead, so the transparent programs also
catch cases that the originals miss (18,128 on tf under select 12). The set
4 loop of select 14 gives every pair of bits both relations whatever the
content, so it loses no uCFst on tf and tg, and only 196 idempotent
couplings on tf and 63 on tg of the full list, which select 5 does not
target. On th both programs skip the loop, so select 14 runs as select 12
there and loses uCFst cases against select 5 with the content.

Select 12 reads the aggressor word of an inter-word coupling a second time
in each element with a verify read. A disturb coupling that flips its victim
on every read of the aggressor is then flipped back before the victim is
read, when the verify reads sit in elements that leave every count of
aggressor reads between two victim reads even. With the verify reads in the
first and the last writing element, select 12 loses 106 such cases on tf, 78
on tg and 50 on th. The verify reads therefore sit in the two up elements,
which lose none.

The summary lines also count the cases that only the transparent program
catches and the undetected cases that leave the content changed (1,440 on tf
under select 12, and 6,336 on th under select 14 on the uCFst list, where a
fault that the start content already sensitizes corrupts the word before the
first read).

ECC-aware testing
-----------------

Types spad, fifo, lb, ea and eb carry a SECDED code, and their rows in the
type table hold the organization: E codewords of n bits with k data bits
each (spad 2 x (72, 64), fifo 1 x (72, 64), lb 1 x (39, 32), ea 2 x (13, 8)
and eb 1 x (22, 16)). ``cmb_ecc.c`` builds H for each of them from the
specification's construction. Check bit j gets the unit column of row j, and
data bit i gets value i of the list of r-bit values with three ones followed
by those with five ones, each in increasing order. ``cmb_model_reset``, or
an ECC call made before it, checks that every column is nonzero, odd in
weight and distinct, and that the codewords fit in the word. A code that
fails this stops the model with a message, because none of its classes
could be trusted. The fault
simulator below compares every column with the specification's list.

Classes and counters
~~~~~~~~~~~~~~~~~~~~

For a failing read the model takes the fail vector e = read data xor
expected data and, for each codeword w, the syndrome s = H e_w and the
weight of e_w. The class follows the specification's table: 0 clean, 1 CE
(weight 1), 2 DUE (weight 2, or 3 and more with s neither 0 nor a column),
3 silent (weight 3 and more with s = 0 or a column). A silent codeword
counts as MISCORRECTED when s is nonzero and as UNDETECTED when s is 0.

Each memory has the four counters, cleared by every prediction (a START).
Every compared read that fails adds one to the counter of each failing
codeword's class, saturating at 65,535. That covers ordinary reads, paired
reads, the verify reads of a transparent run and every pass of a repair run,
in every diagnosis mode and whatever ECC_LOG says. The first reads of a
transparent run and ROM reads are not compared, so they never count, and a
type without a code keeps its counters at 0.

The model does not model ABORT (see "Transparent in-field test"), so it
predicts no reads of a restore pass. A test that aborts a transparent run
cannot take the counters from the model and has to work them out from the
reads it saw.

Records
~~~~~~~

Each read record of a type with a code keeps its 20-bit ECC field next to
the compressed syndrome. Bits 7:0 hold the syndrome of codeword 0 and bits
9:8 its class, and bits 19:10 hold the same for codeword 1 (0 on a type with
one codeword). ``cmb_model_set_ecc_log`` takes MODE.ECC_LOG and decides which
of the two word 2 shows. Signature records and the records of types without
a code always show their own fields. Like the diagnosis mode, ECC_LOG can be
set before or after the prediction.

For example, ea under March C- with bit 3 of address 5 stuck at 1 fails the
three r0 reads. Word 2 of each record is ``0x10303`` with ECC_LOG clear and
``0x0010e`` with it set (column 0e of data bit 3, class 1), and CE reads 3.
Stuck bits 0 and 72 of a spad word give two CE codewords per read, so CE
reads 6 and word 2 is ``0x41d07``. On ea, data bits 0, 1 and 2 stuck together
give s = 07 xor 0b xor 0d = 01, the column of check bit 0, so each read is
miscorrected (``0x00301``), and adding check bit 0 makes the error a
codeword, which is undetected (``0x00300``).

.. list-table:: ECC calls
   :header-rows: 1

   * - function (SystemVerilog view)
     - result
   * - ``void cmb_model_set_ecc_log(int enable)``
     - MODE.ECC_LOG for the predicted records, clear after
       ``cmb_model_reset``
   * - ``int cmb_model_ecc_count(int mem, int counter)``
     - counter 0 CE, 1 DUE, 2 MISCORRECTED or 3 UNDETECTED of the last
       prediction; -1 for a memory not declared or another counter
   * - ``int cmb_model_ecc_field(int mem_type, input bit [255:0] error)``
     - the 20-bit ECC field of a fail vector, 0 for a type without a code,
       -1 for a type number outside the build's types
   * - ``int cmb_model_ecc_class(int mem_type, int word, input bit [255:0] error)``
     - the class code (0 to 3) of codeword ``word``, or -1 when the type
       has no such codeword
   * - ``int cmb_model_ecc_syndrome(int mem_type, int word, input bit [255:0] error)``
     - the syndrome of codeword ``word``, or -1 as for the class
   * - ``int cmb_model_ecc_words(int mem_type)``
     - E, 0 for a type without a code, -1 outside the build's types
   * - ``int cmb_model_ecc_code(int mem_type, output int n, output int k)``
     - E as its value, with n and k (0 and 0 without a code)

``cmb_model_dpi_pkg`` names the classes (``ECC_CLEAN``, ``ECC_CE``,
``ECC_DUE``, ``ECC_SILENT``) and the counters (``ECC_COUNT_CE`` to
``ECC_COUNT_UNDETECTED``).

ECC fault simulator
~~~~~~~~~~~~~~~~~~~

``dv/model/test/ecc_sim.c`` checks the classes against a SECDED decoder that
is written from the code's definition and not from the classification rule.
It types in the data columns of the specification's list, checks the model's
H against them, and runs each error pattern through both. The decoder writes
random data with its check bits, adds the error, computes the syndrome,
passes the word when the syndrome is 0, flips the bit whose column equals it
or else flags the word as uncorrectable, and then compares the decoded data
bits with the data written. A correction with the right data is CE, a flag
is DUE, a correction with wrong data is miscorrected, and no flag with wrong
data is undetected. The model's class, its syndrome (nonzero exactly for the
miscorrected patterns) and the other codewords (clean) must all agree, or the
run fails with a ``MISMATCH`` line.

Every pattern of weight 1 to 3 runs in each codeword of ea and eb, and of
weight 4 on ea's (13, 8) code. On the (72, 64) codewords of spad and fifo and
on lb's (39, 32) code every pattern of weight 1 and 2 runs, and 20,000 random
patterns of weight 3. A further 20,000 random errors of weight 0 to 4 in
every codeword of ea and spad check the record field of the whole word. The
run takes half a second of CPU, and ``make model-test`` prints for each
codeword:

.. list-table:: Error patterns per codeword and the decoder's outcome
   :header-rows: 1

   * - code
     - weight
     - patterns
     - CE
     - DUE
     - miscorrected
     - undetected
   * - (13, 8)
     - 1
     - 13
     - 13
     - 0
     - 0
     - 0
   * - (13, 8)
     - 2
     - 78
     - 0
     - 78
     - 0
     - 0
   * - (13, 8)
     - 3
     - 286
     - 0
     - 66
     - 220
     - 0
   * - (13, 8)
     - 4
     - 715
     - 0
     - 660
     - 0
     - 55
   * - (22, 16)
     - 1
     - 22
     - 22
     - 0
     - 0
     - 0
   * - (22, 16)
     - 2
     - 231
     - 0
     - 231
     - 0
     - 0
   * - (22, 16)
     - 3
     - 1,540
     - 0
     - 504
     - 1,036
     - 0
   * - (39, 32)
     - 1, 2
     - 39, 741
     - 39
     - 741
     - 0
     - 0
   * - (72, 64)
     - 1, 2
     - 72, 2,556
     - 72
     - 2,556
     - 0
     - 0

Both ea codewords give the same counts. No weight-3 pattern is undetected,
because the code's distance is 4, and the 55 undetected weight-4 patterns
of (13, 8) are its codewords of weight 4. The sampled weight-3 patterns of
the larger codes split roughly 40 to 60 between DUE and miscorrected.

API
---

.. list-table::
   :header-rows: 1

   * - function (SystemVerilog view)
     - result
   * - ``void cmb_model_reset()``
     - forgets memories, program RAM, selection (back to March C-), faults
       and predictions
   * - ``void cmb_model_add_memory(int mem, int mem_type)``
     - declares memory mem (0 to 255) of a type number, with empty storage
       and no faults
   * - ``void cmb_model_set_program_word(int elem, int word, int value)``
     - writes program RAM word 0 to 3 of element 0 to 31
   * - ``void cmb_model_select_program(int sel)``
     - 0 program RAM, 1 to 13 the built-in programs
   * - ``int cmb_model_check_program()``
     - 0 when the program passes the check, 1 when START would be refused
       with PROG_ERR
   * - ``int cmb_model_add_fault(int mem, int kind, int addr, int bit_index, int aggr_addr, int aggr_bit, int value, int param)``
     - fault id, or -1
   * - ``void cmb_model_random_faults(int mem, int kind, int count, int seed)``
     - adds count faults of one kind
   * - ``void cmb_model_predict()``
     - runs the prediction
   * - ``int cmb_model_op_count(int mem)``
     - number of ops of the memory, paired reads included
   * - ``void cmb_model_get_op(int mem, int index, output int write, output int addr, output bit [255:0] data, output bit [31:0] mask)``
     - op number index, as in the table above. An index out of range gives
       address -1
   * - ``int cmb_model_op_paired(int mem, int index)``
     - 1 when op index is a paired read, in the cycle of op index - 1
   * - ``longint cmb_model_paired_reads(int mem_type)``
     - paired reads of one memory of the type under the selected program
   * - ``int cmb_model_charged_weight(int mem_type)``
     - the weight the scheduler charges for the type under the selected
       program (its paired weight when flagged)
   * - ``int cmb_model_fail(int mem)``
     - 1 when a read of the memory fails
   * - ``void cmb_model_col_fail(int mem, output bit [255:0] vector)``
     - bit i set when data bit i failed on any read
   * - ``int cmb_model_fail_read_count(int mem)``
     - number of failing reads
   * - ``void cmb_model_get_fail_read(int mem, int number, output int op_index, output int addr, output bit [255:0] expected, output bit [255:0] actual)``
     - one of the first 16 failing reads, or op_index -1
   * - ``int cmb_model_load_rom(int mem, string path)``
     - loads a ROM's content from a hex file; the word count, or -1
   * - ``int cmb_model_set_rom_word(int mem, int addr, input bit [255:0] data)``, ``void cmb_model_get_rom_word(int mem, int addr, output bit [255:0] data)``
     - one content word (set returns -1 for no ROM or a bad address)
   * - ``void cmb_model_set_rom_golden(int mem, input bit [255:0] golden)``
     - the golden of the verdict, from ``rom_golden``
   * - ``int cmb_model_rom_golden(int mem, output bit [255:0] golden)``
     - the model's own golden; -1 for no ROM
   * - ``int cmb_model_signature(int mem, output bit [255:0] signature)``
     - the predicted signature; 1 launched, 0 not, -1 for no ROM
   * - ``int cmb_model_rom_verdict(int mem)``
     - 0 no verdict, 1 pass, 2 fail, -1 for no ROM
   * - ``int cmb_model_tested(int mem)``
     - 1 when the memory is enabled and launched
   * - ``int cmb_model_type_launched(int mem_type)``
     - 1 when the type takes part in a march element of the program
   * - ``longint cmb_model_ops_per_memory(int mem_type)``
     - issue cycles of one memory of the type under the selected program
       (its ops without the paired reads)
   * - ``longint cmb_model_schedule_bound(int budget)``
     - the scheduling bound, or -1
   * - ``void cmb_model_set_diag_mode(int mode)``
     - 0 go/no-go, 1 first fail, 2 full log; others log nothing
   * - ``void cmb_model_set_session(int mem, int session)``
     - the session written into the memory's records
   * - ``int cmb_model_log_count(int mem)``
     - number of records the log must show for the memory, or -1 for a
       memory not declared
   * - ``int cmb_model_get_log(int mem, int number, output bit [95:0] record)``
     - record number (0 first) as the three words of LOG_DATA0 to LOG_DATA2
       (word 0 in bits 31:0, VALID set); returns its op number, or -1 and a zero record
       beyond the count
   * - ``int cmb_model_log_well_formed(input bit [95:0] record)``
     - 1 when VALID is set and the bits that no record field uses are 0
   * - ``void cmb_model_set_repair_mode(int enable, int max_passes)``
     - MODE.REPAIR_MODE and MAX_PASSES for the next prediction
   * - ``void cmb_model_set_repair(int mem, input bit [67:0] live)``
     - the repair register at START, as in the RA model below
   * - ``int cmb_model_add_spare_fault(int mem, int column_spare, int spare, int position, int column, int io, int value)``
     - a spare cell that reads value (position for a spare column, IO for a
       spare row); its number, or -1
   * - ``int cmb_model_passes(int mem)``, ``int cmb_model_pass_fail_count(int mem, int pass)``
     - passes of the memory, and the failing reads of one pass (-1 beyond)
   * - ``int cmb_model_repair_result(int mem, output bit [67:0] repair)``
     - bit 0 REPAIRED, bit 1 UNREPAIRABLE, and the register at the end
   * - ``void cmb_model_set_pass_session(int mem, int pass, int session)``, ``int cmb_model_pass_session(int mem, int pass)``
     - one pass's session
   * - ``void cmb_model_set_collars(int collars)``
     - collars per group of the build, for the launches (every memory in one
       group by default)
   * - ``void cmb_model_set_enable(int mem, int enable)``, ``void cmb_model_set_budget(int budget)``
     - MEM_EN and BUDGET of the START, for the launches
   * - ``int cmb_model_sessions()``
     - launches of the last prediction (SESSIONS), 0 when the program check,
       the mode rules or the budget refuse START
   * - ``int cmb_model_log_pass(int mem, int number)``
     - the pass of a record, or -1
   * - ``void cmb_fuse_clear()``
     - empties the array, the fused values and the plan
   * - ``void cmb_fuse_set_word(int index, int value)``, ``int cmb_fuse_get_word(int index)``
     - one word of the model's array
   * - ``int cmb_fuse_plan(int mem, int spare, int action, int address)``
     - action 0 keep, 1 load, 2 retire for one spare of the next image; -1 for
       a spare or address that does not exist
   * - ``int cmb_fuse_encode(int at)``
     - writes the planned image at word ``at`` and clears the plan; returns
       its word count, or -1 when it does not fit
   * - ``int cmb_fuse_load()``
     - power-up decode of the array; returns the valid images
   * - ``int cmb_fuse_bad_images()``, ``int cmb_fuse_next_word()``
     - the invalid images skipped and the next free word of the last load or
       burn
   * - ``int cmb_fuse_burn_word()``
     - the next free word that the last ``cmb_fuse_burn`` found before it
       wrote, which is where its image starts
   * - ``int cmb_fuse_spare(int mem, int spare)``
     - the fused value of a spare after ``cmb_fuse_load``, or -1
   * - ``int cmb_fuse_set_present(int mem, int spare, int value)``
     - the repair register's value of a spare at BURN
   * - ``int cmb_fuse_burn()``
     - the burn's outcome (1 GOOD, 2 NOTHING, 3 NO_ROOM), with the new image
       in the array for GOOD
   * - ``int cmb_model_word_fault_count(int mem_type, int fault_class)``
     - size of the intra-word fault list of a class on a type, or -1
   * - ``int cmb_model_word_fault(int mem_type, int fault_class, int number, int addr, output int kind, output int bit_index, output int aggr_addr, output int aggr_bit, output int value, output int param)``
     - fault number of the list, placed in the word at addr, in the fields of
       ``cmb_model_add_fault``. Returns 0, or -1 with kind -1
   * - ``void cmb_mem_clear(int mem)``
     - storage back to its start content (zeros unless given), fault list
       kept
   * - ``void cmb_mem_write(int mem, int addr, input bit [255:0] data, input bit [31:0] mask, input longint cycle)``
     - a macro write at a cycle
   * - ``void cmb_mem_read(int mem, int addr, output bit [255:0] data, input longint cycle)``
     - a macro read at a cycle, bits above B are 0
   * - ``void cmb_mem_peek(int mem, int addr, output bit [255:0] data)``
     - the cells of a word as they stand, with no access made, so no decoder
       fault, disturb or decay acts
   * - ``void cmb_mem_write_bits(int mem, int addr, input bit [255:0] data, input bit [255:0] enables, input longint cycle)``
     - a macro write of the enabled bits only
   * - ``void cmb_mem_read_bits(int mem, int addr, output bit [255:0] data, input bit [255:0] enables, input longint cycle)``
     - a macro read of the enabled bits only, the others read 0
   * - ``void cmb_mem_pair(int mem, int rd_addr, int wr_addr, input bit [255:0] data, input bit [31:0] mask, input longint cycle)``
     - a two-port cycle with both ports busy, given before its read and write

Note that a DPI import needs ``input`` written before ``longint cycle`` in
``cmb_mem_read``, because an argument without a direction takes the one before
it. The SystemVerilog keywords ``type`` and ``bit`` cannot name an argument,
hence ``mem_type`` and ``bit_index`` (``bit`` in the C header and in the
fault table). The import lines are in the header.

Redundancy analysis
-------------------

The RA model follows the analysis chapter (doc/ra.rst) step by step, so that
it gives the same solution bit for bit when it is fed the same fails in the
same order from the same starting register. The caller owns a slot (0 to
255, one per memory or testbench instance) and calls ``cmb_ra_begin`` with
the repair register at the start of the pass, ``cmb_ra_fail`` once per
failing read with its physical row and fail vector, and ``cmb_ra_end``, which
returns the solution, ``new_alloc`` and ``unrepairable``, and, as its value,
the number of the winning sub-analyzer (the number of sub-analyzers when none
survived). At the end of the pass the model builds the solution of every live
sub-analyzer, counts the spares whose enable or retired bit differs from
``live`` and keeps the first one with the lowest count. Timing is not
modelled. The register is passed as the 68 bits of
``repair_t``: spare column k in bits 10k+9 to 10k (IO, enable, retired from
the bottom), spare row k in bits 20+12k+11 to 20+12k (row, enable, retired).

Two searches decide repairability, and neither looks at how the RA orders
its choices.

``cmb_ra_pass_repairable``
   Takes the fails of the open pass and the free spares of its starting
   register. It answers whether some set of free rows and free columns covers
   every failing bit, a bit under a live spare included, since such a bit
   needs a new spare on its row or IO just like any other. It branches on
   the first uncovered bit (its row or its IO), so it visits at most
   2\ :sup:`R+C` leaves.

``cmb_ra_map_repairable``
   Takes a whole fault map, faulty spares included, with its starting
   register. It answers whether some sequence of allocations, each giving a
   free spare to a row or IO and retiring the live spare of the same kind
   there, leaves no failing cell under the macro rules of the interface
   specification. It branches on the first failing cell over every free
   spare index of either kind, so it knows which spares are faulty before
   using them, which the RA cannot. Retired spares are never used.

Fault maps
~~~~~~~~~~

``cmb_ra_map_new`` draws a fault map for a type from a seed and an index.
Cells are addressed as (physical row, column select, IO) in the main array,
(spare row, column select, IO) in a spare row, and (position, column select)
in a spare column, whose positions are the main rows followed by one per spare
row. A map holds:

- in a quarter of the maps, spares already live or retired at the start, each
  live one over a word line or bit line that it repairs;
- up to R+C+1 defects: single cells (34%), two bits of one word (10%),
  clusters of up to 3 by 3 neighbouring cells (18%), word lines (16%), bit
  lines of one column select (19%) and whole IOs (3%);
- in 12% of the maps, one or two faulty cells in spare rows or columns,
  live or free.

Each defect fails on reads of even parity, odd parity or both, and the map
has one or two read passes, alternately of even and odd parity, in
ascending or descending address order, with one read per address or, in an
eighth of the passes, two. ``cmb_ra_map_pass`` builds the stream of one
march run under a repair register: every failing read of every read pass in
address order, each with its physical row and failing IOs as the macro
rules give them (a spare column covers the spare rows too, and the
higher-numbered of two enabled spares wins). ``cmb_ra_map_get`` returns one
entry, ``cmb_ra_map_predict`` runs the RA model over the whole stream,
``cmb_ra_map_check`` tells whether a register leaves the map clean and
``cmb_ra_map_print`` prints the map.

``cmb_ra_map_lean``, called after ``cmb_ra_map_pass`` with the same register,
thins the stream and returns its new length. It runs the RA model over the
stream and drops a fail that leaves every sub-analyzer as it was (alive flag
and counts of new rows and columns), except the first 8 such fails after
each change and every 32nd one after those. A dropped fail changes nothing,
so the thinned stream gives exactly the solution of the whole one, and most
of a bit line's or an IO's fails go. The self-test checks on its random maps
that both streams give the same solution.

Self-test
---------

``dv/model/test/run.sh`` builds every source with ``-Wall -Wextra -Werror``,
then builds and runs a self-test that prints ``TEST PASSED``. Its expected
values are worked by hand from the specification and from the known
detection properties of MATS+ and March C-:

- the complement walk on N = 1,536 in both orders, an odd depth, and one visit
  per address in every walk mode;
- the scramble of buf, spad and cache, and the round trip on every type;
- the uCFst, rCFst, crCFst and cCFst patterns for B = 4, 8 and 16, and the
  physical checkerboard with and without odd mirror;
- every program-check rule;
- the ROM op counts of every type, the MATS+ stream on td, descending
  complement on buf, loops over levels, hammer ops, masked ops and the
  take-part rules;
- detection: stuck-at, both transitions, all three decoder faults, plain and
  deceptive read disturb under both programs, every inter-word state,
  idempotent and disturb coupling on td under March C-, intra-word couplings
  under solid backgrounds (caught exactly when value differs from param), and
  every intra-word state coupling for B = 4, 8 and 16 under March C- run over
  the uCFst levels;
- retention with and without a long enough delay, results, write masks in the
  storage, random-fault repeatability and the scheduling bound;
- the fail log in each mode: the three records of a stuck-at cell under
  March C- with their op numbers and words, a saturated syndrome on rf, and
  the iterations of a fixed loop;
- repair passes: the three passes of the faulty spare column above, with
  their records, sessions and final register, the same case stopped by
  MAX_PASSES = 2, and one pass outside repair mode;
- live spares: an idempotent coupling and a wrong-cell decoder fault from
  under a spare row and a write disturb coupling from under the spare column,
  each silent with the spare and caught without it;
- sessions: the three memories of tb_mix in repair passes given above, two td
  of one group in one launch at budget 2 and in two at budget 1, two groups,
  a budget below a weight, and two tb of one group re-tested in one batch;
- fuse images: the specification's worked example word for word, the largest
  ``tb_one`` image (58 bits), the later of two images winning, an image whose
  LENGTH lost a bit skipped with the one after it loaded, burn deltas
  (nothing, a retire and a load, a load over a fused retire) and a burn with
  no room;
- the patterns of sets 8 and 9, every ROM program accepted by the program
  check and its ops per word on spad, cache, buf, fifo, rf and B = 4, 8 and
  16 against the specification's table;
- the RA on the three examples of the analysis chapter, the cache with IO 10
  failing everywhere and IO 20 in rows 100 to 105, two live rows on one
  address (each retirement counts as a new spare), a faulty live spare row
  repaired by a column, a live row retired and replaced, retired spares,
  must-repair rows, exhausted spares, a clean pass and the register layout;
- 400 random maps of each repairable type through up to three passes, where
  every pass's RA verdict must equal the pass search's, every solution must
  cover its pass, a clean pass must leave the map clean, and no map that the
  map search refuses may end clean.

The fault simulator's own checks come first: the new fault kinds on short
hand-worked op lists, and each class's list size against the document's
counts, with no repeated, illegal or non-restricted entry.

- two-port memories: the te row and the paired weights, the pair decode and
  every pair refusal of the program check, the elements of select 11, the te
  stream around element 1 by hand, a stuck-at cell first seen by a paired
  read with its record, column-fail vector and fail read, the charged weight
  in the sessions and the bound, the flag rule (a paired element without a
  write, and one that te takes no part in), and each inter-port kind by hand
  on te under select 11 and March C-, with its refusals;
- ROMs: the signature element's program check, the launch rule under a
  delays-only program, a signature program and March C-, the budget and the
  scheduling bound, one register step of ra and rb by hand, the verdict,
  record, go/no-go, first-fail and repair results of a stuck bit, a given
  golden, and each ROM fault kind at the macro storage.

A second self-test, ``tran_test.c``, checks the transparent runs the same
way:

- the program check: every refusal of "Transparent programs" at the element
  where it must come, each accepted with TRANSPARENT clear, and accepted
  forms that name one pattern in two ways (not P on the solid set, any index
  of set 0, set 5 beyond its range, set 8 read as set 4);
- the kept pattern per organization under classes 1 and 2 and class invert,
  END with one organization left at not D, and the loop rules: select 14's
  loop alone and on every organization, a set 4 loop that ends inside the
  range, a first body read that does not match, a body that leaves the
  inverse, set 7 under count modes 2 and 1, set 6 loops of count 3 and 4, a
  fixed level kept by a fixed count and refused under count mode 1, and a
  two-element body;
- selects 12 to 14 accepted, March C- and select 5 refused at element 0,
  each mode error and the errors reported together (a budget counted only
  ahead of the refused element);
- the rows of tf, tg and th, the flags and taps, and the ops and cycles per
  word of selects 12 to 14 on every transparent-capable type against the
  specification's sums, and against its table except for ea and eb, which
  the table does not list;
- the select 12 stream of a fault-free tf from random content op by op (data
  c xor x, mask, lead bit and gap), its issue cycles around element 2 and at
  the end and its final content, a stuck-at cell at its own content value,
  whose two failing verify reads and two signature records come in order,
  with D worked from the register step, and the first-fail log, and a
  stuck-at cell against the content, which leaves the bit changed;
- select 14 on tf, tg and th from random content (no fail, content kept, op
  count and last cycle), its loop on tg op by op, the held patterns of the
  specification's ABORT example, and a uCFst between two bits of unequal
  content that select 12 misses and select 14 catches.

A third self-test, ``ecc_test.c``, checks the ECC part of the prediction:

- the rows of ea and eb, the code of every type through the DPI-C calls, and
  the calls' answers for codewords and types that do not exist;
- under March C- in full-log mode, stuck-at cells that give each class on
  ea (one bit in either codeword, two bits, and the miscorrected and the
  undetected pattern above), the miscorrected pattern on eb, two failing
  codewords in one spad read, and two bits on tb, which has no code. The
  counters and word 2 of the records are checked with ECC_LOG set and clear,
  the other words must not change, and the counters must read the same in
  first-fail and go/no-go mode and after a second prediction;
- saturation at 65,535 after 80,000 counted reads;
- random faults on ea, eb, spad and fifo under selects 2, 3, 5 and 11, with
  and without repair mode, where the counters must equal the classes of the
  full log and every record's field must equal the field of its fail vector;
- the three repair passes of ea with IO 3 stuck in three rows and a stuck
  cell in the spare column, where the counters take the re-test's fails too;
- select 12 on ea and eb from a fixed content with a stuck-at cell at its
  own content value: the two failing verify reads count as CE, the read records
  carry the class, and the two signature records keep their format.

``run.sh`` then builds and runs the intra-word fault simulator (below), which
prints a coverage line per program and type and ``TEST PASSED`` when nothing
targeted is missed, the inter-port fault simulator (see "Two-port
memories"), the ROM fault simulator and golden check (above), the ECC fault
simulator (see "ECC-aware testing") and the transparent fault simulator
(see "Transparent in-field test"), whose three types run side by side.
``make model-test`` runs all eight in about 70 seconds of CPU.

Intra-word fault simulator
--------------------------

The classes are those of Converting March Tests for Bit-Oriented Memories
into Tests for Word-Oriented Memories (Section 2), taken within one word. An
ordered pair (a, v) is an aggressor bit and a victim bit of the word. A
restricted pair has ``|a - v| = 1``, and a concurrent restricted victim v has
the aggressors v-1 and v+1, so the bit index stands for the physical position,
which is true on adjacent types. Every coupling acts after the op, so it
dominates a write to its own word, as the document assumes.

.. list-table:: Intra-word fault classes
   :header-rows: 1

   * - class
     - number
     - faults
     - count
   * - SAF
     - 0
     - kind 0, each bit stuck at 0 and 1
     - 2B
   * - TF
     - 1
     - kind 1, each bit, both transitions
     - 2B
   * - CFin
     - 2
     - kind 6 with value 2, each pair, both aggressor transitions
     - 2B(B-1)
   * - uCFst
     - 3
     - kind 5, each pair, aggressor state and forced value
     - 4B(B-1)
   * - uCFid
     - 4
     - kind 6, each pair, aggressor transition and forced value
     - 4B(B-1)
   * - uCFdst
     - 5
     - kind 7 with param 2 to 5, each pair, r0, r1, w0, w1 on the aggressor
       and the victim forced up or down
     - 8B(B-1)
   * - rCFst, rCFid, rCFdst
     - 6, 7, 8
     - as 3, 4 and 5 on restricted pairs
     - 8(B-1), 8(B-1), 16(B-1)
   * - crCFst
     - 9
     - kind 10, each victim from 1 to B-2, the four neighbour states and the
       forced value
     - 8(B-2)
   * - crCFdst
     - 10
     - kind 11, each victim, read or write with the four neighbour values and
       the victim forced up or down
     - 16(B-2)
   * - cCFst
     - 11
     - kind 12, each victim, the other bits all 0 or all 1, forced value
     - 4B

For each ROM program and each type, the simulator collects the ops that the
program issues at one address, in stream order, and runs them on a fresh
memory that holds one fault in that word. An intra-word fault touches no other
word, so the ops at the other addresses cannot change the outcome and are left
out. A fault is detected when a read returns a word other than the expected
one. Every fault is placed in the first and in the last word, and it counts as
detected only when both runs detect it. The self-test checks the shortcut
against the whole-memory prediction on every fault of every class on td and
tb under selects 2, 4 and 9, placed in a middle word.

It runs on td (B = 4) and tb (B = 8), on ``w16``, a 16 x 16 adjacent type that
exists only in the model and cannot be declared over DPI, on ta (B = 16,
interleaved) and on tc (B = 12, sub-array). A program must catch in full the
classes of its bit-oriented part on every type (SAF for MATS+, SAF, TF and
CFin for March C- and March LR) and the classes of its intra-word part on the
types that run it:

.. list-table:: Classes each program must catch
   :header-rows: 1

   * - select
     - intra-word part
     - runs on
   * - 4 (March LR, uCFdst)
     - uCFdst, uCFid, uCFst, rCFdst, rCFid, rCFst
     - adjacent and interleaved types
   * - 5 (March C-, uCFst)
     - uCFst, rCFst
     - adjacent and interleaved types
   * - 6 (March C-, rCFst)
     - rCFst
     - adjacent types
   * - 7 (March C-, crCFst)
     - crCFst, rCFst
     - adjacent types
   * - 8 (March C-, cCFst)
     - cCFst
     - adjacent and interleaved types
   * - 9 (March LR, crCFdst)
     - crCFdst, crCFst
     - adjacent types

The row for select 4 is the document's coverage hierarchy (Section 6): the
uCFdst test also catches every uCFid, uCFst, CFin, TF and SAF. A miss prints
the fault with ``MISS`` and fails the run. Every other class is simulated too
and printed for information, so the lines also show, for example, that March
C- catches half of the uCFst faults and that select 9 misses 56 of the 448
uCFdst faults at B = 8.

All targeted faults are detected at B = 4, 8 and 16 (``make model-test``).
The whole simulation, the shortcut check included, takes about a second of
CPU.
