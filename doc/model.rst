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
     - the memory-type table, typed in from the specification, and data-word
       helpers
   * - ``cmb_prog.c``
     - program RAM, the MATS+ and March C- ROM programs, element decode and
       the START program check
   * - ``cmb_walk.c``
     - the address walk, the scramble and each type's pass list
   * - ``cmb_bg.c``
     - the background sets on physical rows and columns
   * - ``cmb_fault.c``
     - the faulty memory and the random fault generator
   * - ``cmb_predict.c``
     - declared memories, fault lists, the prediction, the scheduling bound
       and the storage behind the testbench's macro models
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
- A program select other than 0, 1 or 2 holds no program, so the check
  refuses it for the missing END.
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
     - idempotent coupling
     - as 5
     - forced victim value
     - aggressor transition target
     - a write that takes the aggressor from not param to param sets the
       victim to value
   * - 7
     - disturb coupling
     - as 5
     - 0 or 1 forces, 2 flips
     - 0 read, 1 write
     - a read of the aggressor's word, or a write that enables the
       aggressor's byte, forces or flips the victim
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

Random faults
~~~~~~~~~~~~~

``cmb_model_random_faults`` draws its faults from a SplitMix64 generator
seeded from the seed, memory number and kind, so a seed always gives the same
list. Half of the couplings are intra-word. The retention threshold is drawn
from 1 to 64 times the depth, so a march element without a delay never reaches
it but a delay of the right length does.

Prediction
----------

``cmb_model_predict`` runs the selected program on every declared memory, each
on a private faulty memory that starts at all zeros with the fault list
applied. A read fails when any of its B bits differs from the expected data.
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

The scheduling bound for a budget is max(longest memory, ceil(sum of weight x
ops / budget)) over every declared memory, each memory counted as enabled. It
is -1 where a memory's weight exceeds the budget, since START would then be
refused with BUDGET_ERR. For the chip table under March C- the bound is
300,374 cycles at budget 120 and 4,505,600 at budget 8.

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
     - 0 program RAM, 1 MATS+, 2 March C-
   * - ``int cmb_model_check_program()``
     - 0 when START would run, 1 when it would be refused with PROG_ERR
   * - ``int cmb_model_add_fault(int mem, int kind, int addr, int bit_index, int aggr_addr, int aggr_bit, int value, int param)``
     - fault id, or -1
   * - ``void cmb_model_random_faults(int mem, int kind, int count, int seed)``
     - adds count faults of one kind
   * - ``void cmb_model_predict()``
     - runs the prediction
   * - ``int cmb_model_op_count(int mem)``
     - number of ops of the memory
   * - ``void cmb_model_get_op(int mem, int index, output int write, output int addr, output bit [255:0] data, output bit [31:0] mask)``
     - op number index, as in the table above. An index out of range gives
       address -1
   * - ``int cmb_model_fail(int mem)``
     - 1 when a read of the memory fails
   * - ``void cmb_model_col_fail(int mem, output bit [255:0] vector)``
     - bit i set when data bit i failed on any read
   * - ``int cmb_model_fail_read_count(int mem)``
     - number of failing reads
   * - ``void cmb_model_get_fail_read(int mem, int number, output int op_index, output int addr, output bit [255:0] expected, output bit [255:0] actual)``
     - one of the first 16 failing reads, or op_index -1
   * - ``longint cmb_model_ops_per_memory(int mem_type)``
     - op count of one memory of the type under the selected program
   * - ``longint cmb_model_schedule_bound(int budget)``
     - the scheduling bound, or -1
   * - ``void cmb_mem_clear(int mem)``
     - storage back to zeros, fault list kept
   * - ``void cmb_mem_write(int mem, int addr, input bit [255:0] data, input bit [31:0] mask, input longint cycle)``
     - a macro write at a cycle
   * - ``void cmb_mem_read(int mem, int addr, output bit [255:0] data, input longint cycle)``
     - a macro read at a cycle, bits above B are 0

Note that a DPI import needs ``input`` written before ``longint cycle`` in
``cmb_mem_read``, because an argument without a direction takes the one before
it. The SystemVerilog keywords ``type`` and ``bit`` cannot name an argument,
hence ``mem_type`` and ``bit_index`` (``bit`` in the C header and in the
fault table). The import lines are in the header.

The fail-log prediction and the fuse images are not in the model yet. The
header reserves their names.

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
survived). Timing is not modelled. The register is passed as the 68 bits of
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
  lines of one column select (16%) and whole IOs (6%);
- in 12% of the maps, one or two faulty cells in spare rows or columns,
  live or free.

Each defect fails on reads of even parity, odd parity or both, and the map
has one to three read passes, alternately of even and odd parity, in
ascending or descending address order, with one read per address or, in a
quarter of the passes, two. ``cmb_ra_map_pass`` builds the stream of one
march run under a repair register: every failing read of every read pass in
address order, each with its physical row and failing IOs as the macro
rules give them (a spare column covers the spare rows too, and the
higher-numbered of two enabled spares wins). ``cmb_ra_map_get`` returns one
entry, ``cmb_ra_map_predict`` runs the RA model over the whole stream,
``cmb_ra_map_check`` tells whether a register leaves the map clean and
``cmb_ra_map_print`` prints the map.

Self-test
---------

``dv/model/test/run.sh`` builds every source with ``-Wall -Wextra -Werror``,
then builds and runs a self-test that prints ``TEST PASSED``. Its expected
values are worked by hand from the specification and from the known
detection properties of the two ROM programs:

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
- the RA on both examples of the analysis chapter, the cache with IO 10
  failing everywhere and IO 20 in rows 100 to 105, a faulty live spare row
  repaired by a column, a live row retired and replaced, retired spares,
  must-repair rows, exhausted spares, a clean pass and the register layout;
- 400 random maps of each repairable type through up to three passes, where
  every pass's RA verdict must equal the pass search's, every solution must
  cover its pass, a clean pass must leave the map clean, and no map that the
  map search refuses may end clean.

The enumeration of every intra-word fault class for the converted tests waits
for those programs.
