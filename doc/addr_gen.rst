Address and background generators
==================================

Every collar walks its own memory. The address generator (``cmb_addr_gen``)
turns the op stream of its context into the physical row, the column select
and the scrambled logical address of each op, and the background generator
(``cmb_bg_gen``) turns the row, the column select and the pass's background
set, index and data source into the data word. The collar holds one address
generator and two background generators: one makes the write data at issue,
the other the expected data when the read returns.

Both follow the "Address walk" and "Data backgrounds" sections of the
specification. This note explains how they are built, so that the RTL reads
easily.

Address generator
-----------------

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - meaning
   * - ``DEPTH``
     - words N; any value, odd only with ``MUX`` = 1
   * - ``MUX``
     - column mux M, 1, 2, 4 or 8; R = N / M rows
   * - ``ROW_TWIST``
     - the type's row twist; needs a multiple of 4 rows
   * - ``COL_REVERSE``
     - the type's column reverse

.. list-table:: Ports
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``prep``
     - in
     - 1
     - one-cycle pulse: latch the next pass's walk
   * - ``prep_order``, ``prep_walk``, ``prep_complement``
     - in
     - 2, 1, 1
     - walk of the next pass; only ``ORDER_DOWN`` walks down
   * - ``prep_pair``
     - in
     - 3
     - pair relation of the next pass (``pair_e``); ``PAIR_OFF`` and the
       reserved values give no neighbour
   * - ``op_valid``, ``op_first``, ``op_last``
     - in
     - 1
     - the op at the collar's op register
   * - ``active``
     - out
     - 1
     - the op falls on one of this memory's addresses
   * - ``addr``
     - out
     - 13
     - logical address for the macro pins
   * - ``row``, ``col``
     - out
     - 10, 3
     - physical row and column select
   * - ``pair_valid``
     - out
     - 1
     - the current cell has a neighbour at the pass's relation
   * - ``pair_addr``
     - out
     - 13
     - logical address of the neighbour
   * - ``pair_row``, ``pair_col``
     - out
     - 10, 3
     - physical row and column select of the neighbour

The outputs describe the op of the same cycle and are don't-care while
``op_valid`` is low. ``prep`` must come at least two cycles before the first
op of its pass and after the first op of the pass before, which is how the
context sends descriptors.

Walkers
~~~~~~~

We never compute a walk index. The generator keeps physical coordinates
(row, column select) and moves them by one step along the walk order. A step
up in fast-column order adds one to the column select and carries into the
row when the select wraps at M-1. Fast-row order does the same with the roles
swapped, wrapping the row at R-1. A step down borrows the same way. Because R
is a counter limit and not a power of two, a depth such as 1,536 (384 rows of
4) needs no divider.

There are two walkers, A and B, and a current coordinate. Without complement
only A is used. With complement, steps alternate between A and B, so each
walker moves one way through its half of the walk:

.. list-table:: Start points (walk index k of step 0, of A after step 0, and of B)
   :header-rows: 1

   * - order
     - complement
     - step 0
     - A after step 0
     - B
   * - up
     - either
     - 0
     - 1, moving up
     - N-1, moving down
   * - down
     - off
     - N-1
     - N-2, moving down
     - unused
   * - down
     - on, N even
     - N/2
     - N/2+1, moving up
     - N/2-1, moving down
   * - down
     - on, N odd
     - (N-1)/2
     - (N-3)/2, moving down
     - (N+1)/2, moving up

A descending complement pass is the ascending one read backwards, so it
starts in the middle and its walkers move apart. With N = 1,536 it visits
768, 767, 769, 766 and so on, and ends with 1535, 0. For an odd depth the
middle address comes first and is visited once.

The table is turned into coordinates at elaboration for all eight cases of
order, complement and walk. At ``prep`` the generator stores the coordinates of
the prepared case. The running pass keeps its own copy, so a ``prep`` during a
pass does not disturb it.

Timing
~~~~~~

The outputs come from registers through one 2:1 mux (``op_first`` selects the
prepared step 0, otherwise the current coordinate) and the scramble. After an
op with ``op_last``, the walker whose turn it is goes into the current
coordinate and moves on by one, so the adder and the wrap compare sit between
registers. ``op_last`` may come every cycle. A down counter of the steps left
clears ``active`` after the N-th step, and ``active`` stays low until the next
``op_first``. A shallow collar in a batch therefore idles while the context
finishes the deepest walk.

Scramble
~~~~~~~~

The logical address is the row above the column select
(``a = row * M + select``). With row twist, bit 0 of the row is inverted when
bit 1 is set, so rows 2 and 3 swap, 6 and 7 swap, and so on. With column
reverse, the column select bits are reversed over log2 M bits. Both maps are
their own inverse, so the same logic takes a physical coordinate to the
logical address.

Neighbour
~~~~~~~~~

A two-port collar in a paired pass reads a neighbour of every cell it writes
(doc/collar.rst). The generator gives that neighbour beside the walk's own
cell. The relation is taken at ``prep`` with the rest of the plan and held
with the running pass, so a ``prep`` during a pass does not change the
neighbour of the pass in flight. The neighbour is found in physical
coordinates and then goes through a second copy of the scramble. We do not run
a second walk.

.. list-table:: Neighbour of the cell at row r, column select c
   :header-rows: 1

   * - relation
     - neighbour
     - ``pair_valid`` low where
   * - ``PAIR_COL_NEXT``
     - (r, c + 1)
     - c = M - 1
   * - ``PAIR_COL_PREV``
     - (r, c - 1)
     - c = 0
   * - ``PAIR_ROW_NEXT``
     - (r + 1, c)
     - r = R - 1
   * - ``PAIR_ROW_PREV``
     - (r - 1, c)
     - r = 0
   * - ``PAIR_OFF``, 5 to 7
     - none
     - always

``pair_valid`` is also low whenever ``active`` is low. Since N = R x M, every
(r, c) with r < R and c < M is a word of the memory, so the two edge compares
are all it takes for a row count that is not a power of two. The compares are
against the constants R - 1 and M - 1, not against a power of two. For
example, the test type te (48 x 10, M = 4, R = 12, row twist and column
reverse) has no ``PAIR_ROW_NEXT`` neighbour in row 11, and the cell at
physical (5, 1) has its ``PAIR_COL_NEXT`` neighbour at physical (5, 2), which
is logical row 5, select 1 after the column reverse, so ``pair_addr`` is 21.
With M = 1 the column relations never have a neighbour. ``pair_row`` and
``pair_col`` are don't-care while ``pair_valid`` is low.

The neighbour is computed from the same registered coordinate as ``row`` and
``col``, after the ``op_first`` mux. The path adds one 10-bit increment or
decrement, chosen by the registered relation, in front of the scramble, which
is a wire permutation and one XOR. The collar registers ``pair_addr`` into
``rd_addr`` at the macro input register, so the path is well inside one
cycle of 2.353 ns.

Example
~~~~~~~

A memory of N = 6 words with M = 2 has R = 3 rows. Each step is shown as
row.select, and the logical address is the same as k in fast-column order
because this example has no scramble.

.. list-table:: N = 6, M = 2
   :header-rows: 1

   * - walk
     - complement
     - order
     - k by step
     - row.select by step
   * - fast column
     - off
     - up
     - 0 1 2 3 4 5
     - 0.0 0.1 1.0 1.1 2.0 2.1
   * - fast column
     - off
     - down
     - 5 4 3 2 1 0
     - 2.1 2.0 1.1 1.0 0.1 0.0
   * - fast column
     - on
     - up
     - 0 5 1 4 2 3
     - 0.0 2.1 0.1 2.0 1.0 1.1
   * - fast column
     - on
     - down
     - 3 2 4 1 5 0
     - 1.1 1.0 2.0 0.1 2.1 0.0
   * - fast row
     - off
     - up
     - 0 1 2 3 4 5
     - 0.0 1.0 2.0 0.1 1.1 2.1
   * - fast row
     - off
     - down
     - 5 4 3 2 1 0
     - 2.1 1.1 0.1 2.0 1.0 0.0
   * - fast row
     - on
     - up
     - 0 5 1 4 2 3
     - 0.0 2.1 1.0 1.1 2.0 0.1
   * - fast row
     - on
     - down
     - 3 2 4 1 5 0
     - 0.1 2.0 1.1 1.0 2.1 0.0

Take the fast-row complement pass going down. Step 0 is k = 3, which is row 0
of select 1. Walker A starts at k = 4 (row 1, select 1) and moves up, and
walker B starts at k = 2 (row 2, select 0) and moves down. The next steps
take B, A, B, A and B in turn, which gives k = 2, 4, 1, 5 and 0.

Background generator
--------------------

.. list-table:: Parameters and ports
   :header-rows: 1

   * - name
     - kind
     - description
   * - ``WIDTH``, ``MUX``, ``ODD_MIRROR``
     - parameters
     - data bits B, column mux M, and the type's odd mirror
   * - ``set``, ``index``
     - in
     - background set and the pass's index j
   * - ``src``
     - in
     - D, not D, P (pattern j-1, or pattern 0 for j = 0), not P
   * - ``row``, ``col``
     - in
     - physical row and column select from the address generator
   * - ``data``
     - out
     - the B-bit word, combinational

The generator is a small AND-OR per data bit. The index is decoded once into
a one-hot vector over 1 to B+1. A P source uses the same vector shifted down
by one, because pattern j-1 is selected exactly when the index is one more,
and for j = 0 nothing is left, which gives the all-zero pattern 0. Every bit
then knows at elaboration which decoded lines set it:

.. list-table:: Bit i of each set
   :header-rows: 1

   * - set
     - bit i
   * - solid
     - 0
   * - checkerboard
     - row bit 0 XOR column parity
   * - row stripe
     - row bit 0
   * - column stripe
     - column parity
   * - uCFst
     - OR of the lines j = 1 to ceil(log2 B) for which bit j-1 of i is set
   * - rCFst
     - line 1, for odd i
   * - crCFst
     - lines 2 and 3 for i mod 3 = 0, none for 1, lines 1 and 3 for 2
   * - cCFst
     - line i+1
   * - uCFdst levels
     - the uCFst value of the same bit
   * - crCFdst
     - none for i mod 3 = 0, lines 2 and 3 for 1, lines 1 and 3 for 2

A decoded line beyond a set's range is never used by that set, so an index
out of range gives the all-zero word. The set is also decoded one-hot and
selects one of ten per-bit values, and the inverting sources flip the result.
Sets above 9 give 0. The uCFdst levels are the uCFst patterns, so that entry
of the per-bit vector is a copy of the uCFst one and costs no gate. The
crCFdst patterns are the crCFst ones with a different assignment of the mod-3
classes to the three lines, so at B = 4 the lines 1, 2 and 3 give 0010, 0100
and 0110 (bit 0 first), the document's order.

The column parity of bit i is fixed per bit. Bit i sits in physical column
``i*M + c``, or ``i*M + M-1-c`` for odd i with odd mirror. For M = 1 that is
i itself, so the parity is i mod 2. For even M it is bit 0 of the column
select, inverted for the mirrored bits. For example, with B = 4, M = 2 and odd
mirror, select 0 holds physical columns 0, 3, 4 and 7, so the checkerboard on
row 0 is 1010 (bit 3 first), and select 1 holds 1, 2, 5 and 6, giving 0101.

Verification
------------

The checker ``cmb_addr_gen_checker`` is bound to every address generator of a
build that compiles it. It keeps its own reference walk
from the specification's formulas and asserts, for each op, that ``active``
is high for exactly N steps of a pass, that the row, select and address match
the reference, that no address is visited twice, that all N are visited when
``active`` falls, and that the steps-left counter stays below N. It also
asserts the caller's side, that ``prep`` comes at least two cycles before the
first op.

For the neighbour it asserts that ``pair_valid`` is only high with ``active``
(``a_pair_needs_active``), that a valid neighbour lies inside the array with
an address below N (``a_pair_in_array``), that its address is the scramble of
its row and select and differs from the cell's own (``a_pair_scramble``), and
that for every op ``pair_valid``, ``pair_row`` and ``pair_col`` agree with the
reference cell and the relation of the pass (``a_pair_exists``,
``a_pair_relation``). The cover ``c_pair_edge`` is hit by a paired op at an
edge, where the neighbour does not exist.

The unit testbench ``tb_addr_gen`` runs several geometries side by side
against a reference walk written from the specification: 1,536 x 4 with row
twist and column reverse, 8,192 x 8, 4,096 x 4, 2,048 x 4, 256 x 1, the test
types (te and ld among them), 16 x 2 with and without scramble, 6 x 2, and odd depths 5, 7 and 9
with M = 1, and a depth of 1. Each run takes every order, walk and complement
case in random order, with random gaps, 1 to 4 ops per address, passes that
run past the depth as in a mixed batch, ``prep`` at a random point of the
previous pass (down to the two-cycle minimum), and one reset in mid-pass
followed by ops in the first cycles after it. The background testbench
``tb_bg_gen`` checks widths 4, 8, 12, 16, 72, 144 and 256 with M = 1, 2, 4
and 8 and odd mirror on and off against the specification's table, over
every index up to 260 for every set and source, and random words besides. At
B = 4 it also compares its own reference for sets 8 and 9 with the patterns
printed in the specification.
The tests with ``+pair_cross`` (``addr_gen_pair``, ``addr_gen_pair_fifo``,
``addr_gen_pair_vl``) run every order, walk and complement case with every
relation and a reserved value, on te, tb, ta, ld, fifo and the small
configurations, and check ``pair_valid``, ``pair_row``, ``pair_col`` and
``pair_addr`` of every op against a neighbour that the testbench computes from
its own walk and scramble. The other tests take a random relation per pass.
The tests are listed in ``dv/unit/addr_gen/tests.list``.

Proofs
~~~~~~

The proof harness ``dv/formal/addr_gen/cmb_addr_gen_formal.sv`` drives three
generators with free inputs under the ``prep`` timing rule, with free resets.
The first takes free orders. For it the harness proves the checker's walk
properties again: ``active`` for exactly N steps, the reference row, select
and address at every step, no second visit and a full visit map at the end.
The other two run the same passes, one always up and one always down, and
the harness proves that the address sequence of the down pass is the up
sequence reversed, which states the property directly, without the
reference formulas. The first generator also takes a free relation, and the
harness proves that ``pair_valid`` is set exactly where the reference cell of
the step has a neighbour, that the neighbour's row and select are the
reference ones, and that a valid neighbour lies inside the array at an address
below N other than the cell's own. The proofs are complete (``abc pdr``), not bounded. A cover
run shows that whole complement passes in both orders are reachable under the
assumptions.

.. list-table:: Proof results (``make formal``, ``make formal-full``)
   :header-rows: 1

   * - task
     - N
     - M
     - scramble
     - engine
     - result
     - time
   * - ``d4_m1``
     - 4
     - 1
     - none
     - abc pdr
     - proved
     - 2 s
   * - ``d4_m2``
     - 4
     - 2
     - none
     - abc pdr
     - proved
     - 3 s
   * - ``d5_m1``
     - 5
     - 1
     - none
     - abc pdr
     - proved
     - 5 s
   * - ``d6_m2``
     - 6
     - 2
     - none
     - abc pdr
     - proved
     - 7 s
   * - ``d7_m1``
     - 7
     - 1
     - none
     - abc pdr
     - proved
     - 6 s
   * - ``d8_m2_twist``
     - 8
     - 2
     - row twist
     - abc pdr
     - proved
     - 20 s
   * - ``d8_m4_reverse``
     - 8
     - 4
     - column reverse
     - abc pdr
     - proved
     - 17 s
   * - ``d9_m1``
     - 9
     - 1
     - none
     - abc pdr
     - proved
     - 17 s
   * - ``d16_m4_scrambled``
     - 16
     - 4
     - row twist, column reverse
     - abc pdr
     - proved
     - 147 s
   * - ``cover_d6_m2``
     - 6
     - 2
     - none
     - smtbmc, cover, 24 steps
     - both covers reached in 9 steps
     - 1 s

``make formal`` runs every task above but ``d16_m4_scrambled``, which is
the longest and runs in ``make formal-full``; ``dv/formal/addr_gen/run.sh``
runs this file's tasks alone. Work goes to ``build/formal/addr_gen`` and the
run exits non-zero unless every task passes. An undecided or failed task
counts as a failure. The times above are from one run of the ``ci`` tasks
with two proofs at a time (47 s of wall clock in all) and one run of
``d16_m4_scrambled`` alone, both with the neighbour properties in the harness.
