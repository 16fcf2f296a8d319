Redundancy analysis and repair register
=======================================

Every repairable collar has one redundancy analyzer (``cmb_ra``) and one
repair register (``cmb_repair_reg``). The repair register holds the collar's
spare allocation and drives the macro's repair port in functional and test
mode. During a test pass the analyzer takes one failing read per cycle, with
its physical row and fail vector, and at the end of the pass it offers a
solution: the repair register it started from, with new spares enabled and
faulty ones retired. The scheduler's repair passes load that solution into
the repair register (soft repair) and test the memory again.

A type without spares (rf, td) has neither unit. This chapter gives the
analysis exactly, so that a model fed the same fails in the same cycle order
and the same starting register predicts the solution bit for bit.

Spares and the macro
--------------------

The type table in ``cmb_pkg`` gives each type R spare rows and C spare
columns:

.. list-table::
   :header-rows: 1

   * - type
     - R
     - C
     - width
     - rows
     - sub-analyzers
   * - spad
     - 2
     - 2
     - 144
     - 1,024
     - 6
   * - cache
     - 4
     - 2
     - 64
     - 1,024
     - 15
   * - buf, fifo
     - 2
     - 1
     - 128, 72
     - 384, 512
     - 3
   * - ta
     - 2
     - 2
     - 16
     - 16
     - 6
   * - tb
     - 2
     - 1
     - 8
     - 20
     - 3
   * - tc
     - 1
     - 1
     - 12
     - 16
     - 2

A spare row replaces one physical row, that is every column select of it. A
spare column replaces one data bit (IO) in every row, spare rows included, so
a spare column holds one cell for every main row and one for every spare row,
and a cell that lies under both a spare row and a spare column is read from
the spare column. When two enabled spares of one kind name the same row or
IO, the higher-numbered spare wins. The analyzer never produces such a pair
among the spares it enables, but it can inherit one from the fuses.

Repair register
---------------

``repair_t`` holds for every spare row an enable, a retired bit and a
physical row, and for every spare column an enable, a retired bit and an IO.
Spares beyond the type's R and C are always 0.

.. list-table:: Spare states
   :header-rows: 1

   * - enable
     - retired
     - state
     - meaning
   * - 0
     - 0
     - free
     - can be allocated
   * - 1
     - 0
     - live
     - in use; the macro applies it
   * - 0
     - 1
     - retired
     - spent, found faulty; never allocated again, never applied
   * - 1
     - 1
     - (not stored)
     - the register stores such a spare as retired, enable 0

.. list-table:: ``cmb_repair_reg`` ports
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous reset; reset clears every spare to free
   * - ``soft_load``, ``soft_value``
     - in
     - pulse: take ``soft_value`` whole (soft repair from the analyzer)
   * - ``chain_update``, ``chain_value``
     - in
     - pulse: merge ``chain_value``; a spare whose enable or retired bit is
       set there is loaded, every other spare keeps its value
   * - ``value``
     - out
     - the register, to the repair port and the analyzer

When ``soft_load`` and ``chain_update`` meet in one cycle, the merge is
applied on top of ``soft_value``. Both writes store a spare with enable and
retired both set as retired with enable 0, so ``value.rows[i].enable`` and
``value.cols[j].enable`` can drive the repair port's enables directly. The new
value is seen on ``value`` in the cycle after the write.

Analyzer ports and timing
-------------------------

.. list-table:: ``cmb_ra`` ports
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous reset
   * - ``start``
     - in
     - pulse: a pass begins; ``live`` is taken in this cycle
   * - ``live``
     - in
     - the repair register at the start of the pass
   * - ``fail_valid``, ``fail_row``, ``fail_vector``
     - in
     - one failing read: its physical row and fail vector (bit i set: IO i
       failed)
   * - ``finish``
     - in
     - pulse: every fail of the pass has been presented
   * - ``done``
     - out
     - pulse: the outputs below hold the result of the pass
   * - ``new_alloc``
     - out
     - the solution enables or retires a spare that ``live`` did not
   * - ``unrepairable``
     - out
     - no sub-analyzer survived the pass
   * - ``solution``
     - out
     - the repair register to load for the re-test

A pass is everything between ``start`` and ``finish``. A fail presented in the
cycle of ``start`` belongs to the new pass, and a fail presented in the cycle
of ``finish`` belongs to the ending pass. Fails presented outside a pass are
ignored. A second ``start`` before ``finish`` abandons the open pass and
begins a new one. ``start`` must not be asserted after ``finish`` until
``done`` has been seen, because ``live`` is held in one register.

``done`` is asserted exactly 2C + 5 cycles after the cycle of a ``finish``
that ends a pass (9 for spad, cache and ta, 7 for buf, fifo, tb and tc). A
``finish`` outside a pass is ignored and gives no ``done``. ``solution``,
``new_alloc`` and ``unrepairable`` change only in the cycle of ``done`` and
hold until the next ``done``. After reset they are 0.

Fail vector bits at and above the type's width are ignored. The analyzer
never looks at the address beyond the physical row, so two reads of one word
are two separate fails of the same row.

Sub-analyzers and their order
-----------------------------

A sub-analyzer follows one order of spare kinds: a word of R letters ``R``
and C letters ``C``. There is one sub-analyzer per such word, numbered in
lexicographic order with ``R`` before ``C``. Sub-analyzer 0 is therefore all
rows first and the last one all columns first:

.. list-table::
   :header-rows: 1

   * - R / C
     - sub-analyzers in order
   * - 4 / 2
     - RRRRCC, RRRCRC, RRRCCR, RRCRRC, RRCRCR, RRCCRR, RCRRRC, RCRRCR, RCRCRR,
       RCCRRR, CRRRRC, CRRRCR, CRRCRR, CRCRRR, CCRRRR
   * - 2 / 2
     - RRCC, RCRC, RCCR, CRRC, CRCR, CCRR
   * - 2 / 1
     - RRC, RCR, CRR
   * - 1 / 1
     - RC, CR

At ``start`` the analyzer counts the free spares of ``live``: F\ :sub:`R`
free rows and F\ :sub:`C` free columns. Live and retired spares are counted
as used. Every sub-analyzer begins the pass with no allocation of its own, so
n\ :sub:`R` = n\ :sub:`C` = 0, and alive. It stays alive (live) for the
rest of the pass unless it dies in the must-repair step below.

Next kind
~~~~~~~~~

When a sub-analyzer that has taken n\ :sub:`R` new rows and n\ :sub:`C` new
columns needs a spare by its order, it takes:

- a row if n\ :sub:`R` < F\ :sub:`R` and either n\ :sub:`C` = F\ :sub:`C` or
  the (n\ :sub:`R` + 1)-th ``R`` of its word comes before the
  (n\ :sub:`C` + 1)-th ``C``;
- a column otherwise.

This is the same as walking the word and skipping every letter whose kind
has no free spare left. With every spare free it is simply the word read from
the left. Must-repair rows, below, count as rows taken, so they move the walk
on as well.

Handling one failing read
~~~~~~~~~~~~~~~~~~~~~~~~~

A sub-analyzer covers only with the spares it has taken in this pass. Spares
live at ``start`` cover nothing, because the pass was run with them applied.
A fail seen through a live spare shows that the spare itself is faulty there,
so it is handled as any other new fail. For a read at physical row r with
failing IOs b\ :sub:`0` < b\ :sub:`1` < ..., a sub-analyzer that is alive
does the following. A dead sub-analyzer does nothing until the next
``start``.

1. If one of its new rows is r, the read is covered and nothing changes.
2. The uncovered bits are the failing IOs that none of its new columns names.
   If there are none, nothing changes.
3. Must-repair: if the number of uncovered bits exceeds its free columns
   (F\ :sub:`C` - n\ :sub:`C`), it must take a row on r. If n\ :sub:`R` =
   F\ :sub:`R` it cannot, and it dies. Otherwise it takes the row and the read
   is done.
4. Otherwise it takes the uncovered bits in ascending IO order. For each it
   takes the next kind: a row is a new row on r, which covers the rest of the
   read and ends it; a column is a new column on that IO, and it goes on with
   the next uncovered bit.

A sub-analyzer can only die in step 3. In step 4 the uncovered bits never
outnumber the free columns, so a column is always there when the order asks
for one. The must-repair rule works per read (one word), not per row summed
over several reads, and no column must-repair rule exists, because some
order in the list already tries every choice.

End of the pass
~~~~~~~~~~~~~~~

At ``finish`` (once its last fail has been handled) the sub-analyzers that
are still alive are compared by the number of new spares they need. The new
spares of a sub-analyzer are the spares that its solution enables or retires
and that ``live`` did not hold in that state. These are the n\ :sub:`R` +
n\ :sub:`C` free spares it takes, plus every live spare that its solution
retires (below), so the count is at most R + C. The live sub-analyzer with the
fewest new spares gives the solution. Where several share the fewest, the
first of them in the order above wins. If none is alive, ``unrepairable`` is
1, ``new_alloc`` is 0 and ``solution`` equals ``live``.

Otherwise ``unrepairable`` is 0 and ``solution`` starts as a copy of ``live``,
to which the winning sub-analyzer's allocations are applied:

- Its k-th new row (k = 0, 1, ... in the order taken) goes to the k-th free
  spare row of ``live``, counting free spares from index 0 upwards. That
  spare gets enable 1, retired 0 and the row. Columns go the same way to the
  free spare columns.
- Every spare row live at ``start`` whose row equals one of the new rows is
  retired: enable 0, retired 1, row kept. Likewise every live spare column
  whose IO equals one of the new columns.
- Free spares that were not taken, and spares retired before, are copied
  unchanged.

``new_alloc`` is 1 when the winner took at least one spare. Every
retirement comes with a new spare on the same address, so a solution that
retires anything also has ``new_alloc`` set. A pass without fails ends with
``new_alloc`` 0 and ``unrepairable`` 0, and only such a pass lets the
scheduler report the memory repaired.

Because the live spares cover nothing and the solution takes every new row
and column of a sub-analyzer that kept all fails covered, every fail of a pass
that ends with ``unrepairable`` 0 lies on a spare enabled in ``solution`` and
free in ``live``. When such a spare shares its address with a live spare of
the same kind, the live one is retired, so the new spare is the one the macro
uses.

We take the fewest new spares because every spare left free is one more
chance in the re-test, where a new spare can itself turn out faulty.

Faulty spares
~~~~~~~~~~~~~

Consider a spad whose two spare rows are live and whose spare row 1 has a
stuck cell at IO 9. The re-test fails at that row on IO 9. F\ :sub:`R` = 0, so
every sub-analyzer's next kind is a column, and each takes a spare column on
IO 9. Spare row 1 stays live and the column covers its bad cell, because a
spare column covers spare rows too. When a faulty spare row fails in more bits
than there are free columns, must-repair takes a fresh row on the same
address and the old one is retired. A fail in a live spare column is handled
in the same way: a new column on that IO retires it, or a new row on the
failing row moves the read to a spare-row cell of the same spare column.

Reset
-----

``rst_n`` resets every flag, count and output of the analyzer, and nothing
in it relies on initial values. Fail data and spare addresses have no reset,
because they are read only under a valid flag or below a taken count. After
reset no pass is open, and up to and including the cycle of the first
``start`` the analyzer is in the state a pass begins from. Every
sub-analyzer is alive with n\ :sub:`R` = n\ :sub:`C` = 0, and ``done`` is
low. ``solution``, ``new_alloc`` and ``unrepairable`` stay 0 until the first
``done``.

Inside, a fail is registered once and then passes through 2C pick stages
(stage k = 0 to 2C - 1), each of which takes out the lowest failing IO left,
before it reaches the sub-analyzers. The stages form a plain delay line.
Stage k holds the ``fail_valid``, ``start`` and ``finish`` flags that were
presented k + 2 cycles earlier, for fails inside and outside a pass alike,
and reset empties every stage. Fails outside a pass are dropped only where
the last stage meets the sub-analyzers.

Note that none of this can be seen at the ports before the first pass,
because a ``start`` makes every sub-analyzer alive and empty when it reaches
them, and the pass window masks whatever the stages hold. We still fix these
values, so that the analyzer leaves reset in one known state whatever the
flops held before.

Clock timing
------------

The end of a pass takes three cycles after the last read reaches the
sub-analyzers. In the first, each sub-analyzer's ranking key (a dead flag
above its count of new spares) is registered. In the second, the winner is
picked and its spare counts and addresses are registered. In the third, they
are merged into ``live`` and the result registers are loaded, so ``done`` is
seen in the cycle after.

The pick compares every pair of keys at once. Sub-analyzer s wins when its key
is lower than that of every sub-analyzer before it and not higher than that
of any after it, which gives the rule above (fewest new spares, first in the
order on a tie) as a one-hot select. The winner's spares are then an AND-OR
over the sub-analyzers. For cache this is 105 four-bit compares, a 14-input
AND for each select and a 15-input OR for each bit of the winner. An earlier
form of the pick reduced the keys in a binary tree and decoded the winner's
index into a multiplexer. It gave the same winner, but in ``make synth
BUILD=chip`` its path of 36 cells missed the clock by 44.2 ps.

.. list-table:: Analyzer alone (``make synth-unit SYN_LIST=rtl/chip.f UNIT=cmb_ra PARAMS=TYPE=...``)
   :header-rows: 1

   * - type
     - cells
     - worst setup slack
     - worst endpoint
   * - ``TYPE=0`` (spad)
     - 6,269
     - 488.3 ps
     - a sub-analyzer's spare column address
   * - ``TYPE=1`` (cache)
     - 13,030
     - 623.3 ps
     - a sub-analyzer's row count
   * - ``TYPE=3`` (fifo)
     - 1,979
     - 1,008.6 ps
     - the solution register

In ``make synth-unit UNIT=cmb_group PARAMS=GROUP=6 SYN_UNIT_SDC=syn/group.sdc
SYN_LIST=rtl/chip.f`` the worst analyzer endpoint has 353.9 ps and lies in a
sub-analyzer. The winner's registers are no longer among the worst paths
there. Note that the sub-analyzer paths start at the pass start flag of the
last pick stage, which fans out to every sub-analyzer's counts.

Examples
--------

The examples use type ta (R = 2, C = 2, 16 bits), whose sub-analyzers are
0 RRCC, 1 RCRC, 2 RCCR, 3 CRRC, 4 CRCR and 5 CCRR. A fail is written as
(row: failing IOs), in the order presented.

Fresh memory
~~~~~~~~~~~~

``live`` is all free (F\ :sub:`R` = F\ :sub:`C` = 2). The fails are
(3: 5), (9: 5) and (12: 1, 2, 3).

.. list-table::
   :header-rows: 1

   * - sub-analyzer
     - (3: 5)
     - (9: 5)
     - (12: 1, 2, 3)
     - new spares
   * - 0 RRCC
     - row 3
     - row 9
     - 3 uncovered > 2 free columns, no row left
     - dead
   * - 1 RCRC
     - row 3
     - column 5
     - 3 uncovered > 1 free column: row 12
     - 3
   * - 2 RCCR
     - row 3
     - column 5
     - row 12 by must-repair
     - 3
   * - 3 CRRC
     - column 5
     - covered
     - 3 > 1: row 12
     - 2
   * - 4 CRCR
     - column 5
     - covered
     - 3 > 1: row 12
     - 2
   * - 5 CCRR
     - column 5
     - covered
     - 3 > 1: row 12
     - 2

Sub-analyzers 3, 4 and 5 need two new spares each, and sub-analyzer 3 comes
first, so it wins. The solution has spare row 0 on row 12 and spare column 0
on IO 5, both enabled, spare row 1 and spare column 1 free, ``new_alloc`` 1
and ``unrepairable`` 0. Sub-analyzers 1 and 2 cover the same fails, but they
also spend a row on row 3, which column 5 covers anyway.

Faulty live spares
~~~~~~~~~~~~~~~~~~

``live`` has spare row 0 live on row 4, spare row 1 free, spare column 0 live
on IO 6 and spare column 1 free (F\ :sub:`R` = F\ :sub:`C` = 1). The re-test
fails at (4: 2, 7, 8), which is spare row 0 failing in three bits, and then at
(10: 6), which is spare column 0 failing in row 10.

Sub-analyzer 0 meets three uncovered bits with one free column and takes a row
on 4 by must-repair. At (10: 6) it has no free row left (n\ :sub:`R` =
F\ :sub:`R` = 1), so its next kind is a column, on IO 6. Every other
sub-analyzer is forced into the same two spares, so all six need four new
spares (two taken, two retired) and sub-analyzer 0 wins the tie. The solution
is:

.. list-table::
   :header-rows: 1

   * - spare
     - enable
     - retired
     - address
   * - row 0
     - 0
     - 1
     - row 4
   * - row 1
     - 1
     - 0
     - row 4
   * - column 0
     - 0
     - 1
     - IO 6
   * - column 1
     - 1
     - 0
     - IO 6

``new_alloc`` is 1. The next re-test runs on spare row 1 and spare column 1.

Retired spares count
~~~~~~~~~~~~~~~~~~~~

``live`` has spare row 0 live on row 4 and every other spare free
(F\ :sub:`R` = 1, F\ :sub:`C` = 2). The re-test fails once, at (4: 2), which
is spare row 0 failing in IO 2. Sub-analyzers 0, 1 and 2 take a row on 4 for
it, and their solutions retire spare row 0, so each needs two new spares.
Sub-analyzers 3, 4 and 5 take a column on IO 2 and need one. Sub-analyzer 3
wins. Its solution enables spare column 0 on IO 2, which also covers the bad
cell of spare row 0, and keeps spare row 0 live on row 4.

Proofs
------

Two harnesses in ``dv/formal/ra`` check the analysis with SymbiYosys, and
``dv/formal/ra/README.rst`` lists their properties and tasks.

The first, ``cmb_ra_formal``, drives one analyzer of type ta, tb or tc with
free passes and checks each result against one freely chosen cell: a pass
that is not reported unrepairable leaves no fail of the pass outside the new
spares of its solution. These properties are proved unbounded by
k-induction, with helper invariants in the harness that follow the watched
cell's fail down the pick stages into the sub-analyzers, the ranking and the
winner.

The second, ``cmb_ra_pass_formal``, runs a whole collar of type fa (8 x 4,
one spare row and one spare column, a type that no build uses) from START
through its repair passes, with the read data free on every read. It plays
the group and the scheduler. After a pass, ``busy`` drops and the collar's
own ``retest`` flag puts the memory back on the pending list. Its properties
are that REPAIRED rises only after a clean re-test beyond pass 1, that every
cell that failed since START then lies on a live spare, and that the repair
register is then the one the re-test ran with. It also checks that a soft
repair covers every fail of its pass and that no START runs more than
max(MAX_PASSES, 1) passes. The shortest trace that reaches REPAIRED after a
whole re-test ends in cycle 52 from reset: START, a pass of 8 reads with a
fail, its analysis and soft repair, and a whole clean re-test with its
analysis. The bounded check in ``make formal`` goes to 60 cycles.
``make formal-full`` runs the cover that shows this trace, the check to 80
cycles, which takes in a third pass, and an unbounded attempt (abc pdr) that
has no result after its 30 minutes.

For example, say the watched cell is row 5, IO 2, and it fails in pass 1.
The analyzer gives a solution with the spare row on row 5, the collar loads
it and sets ``retest``, and the memory is launched again. If the re-test has
no failing read, REPAIRED rises with the spare row live on row 5. If the
spare row itself fails at IO 2, the re-test takes the spare column on IO 2,
and REPAIRED can only follow a third, clean pass (MAX_PASSES 3 or more).

The checker ``cmb_ra_repair_checker`` in ``dv/checkers/cmb_ra_checker.sv``
asserts the same properties under the same names on every collar in
simulation, for every failing cell rather than one.
