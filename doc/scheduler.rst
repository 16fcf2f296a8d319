Session scheduler
=================

The scheduler (``cmb_scheduler``) turns one START into a series of batch
launches on the group sequencers. When START is accepted it reads the
selected program once from the program store, checks it, and works out how
many cycles each memory type of the build needs for that program and whether
the type takes part in it at all. It then launches batches of memories, each
of one group and one type, on free group contexts, while keeping the sum of
the running batches' weights within BUDGET. In repair mode a memory whose
batch ends with a soft repair comes back for a re-test. When every enabled
memory of a taking-part type has run, every re-test has run and every batch
has come back, it sets DONE.

The unit has five modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``cmb_scheduler``
     - command and status sequence, hold and abort, group port fan-out
   * - ``cmb_sched_plan``
     - program fetch, per-type cycle pass, take-part and paired flags, type
       ranking, budget check
   * - ``cmb_prog_check``
     - element decode and refusal rules (the transparent ones included), fetch
       queue, loop structure check, error and END flags (placed in
       ``cmb_sched_plan``)
   * - ``cmb_prog_pattern``
     - patterns that each organization holds under a transparent program
       (placed in ``cmb_prog_check``)
   * - ``cmb_sched_launch``
     - candidate choice, batch forming, power accounting, expected end times

The assertions live in ``dv/checkers/cmb_sched_checker.sv``, which is bound
to ``cmb_scheduler``.

Program check and cycle pass
----------------------------

At START we clear the status and read the program from index 0 upwards,
with up to four reads in flight on the store's read port. Each answer is
decoded into a short record (kind, loop marks, loop count and mode, intra-word
class, whether any used op is masked, the signature flag, the numbers of
plain and hammer ops, the hammer count and the delay) and queued. The reading stops at the first
END, at the first error, or after the 32nd element. Answers still in flight
are drained and dropped before the result is reported, so the port is idle
when a test starts.

The elements are checked in order against the list of the specification's
"Program check". Only march elements are checked for reserved order, index
mode, intra-word class, count mode, background set and op count, because the
other kinds do not use these fields. A fixed-mode count of 0 is an error only
on a loop-begin element, since only that element's count is used. A
signature element is refused when any of its first ``op_count`` ops has the
write, hammer or byte-mask bit, and ops past the count are not looked at.
A march element with a pair field other than off is refused when the field
holds a reserved value (5 to 7), when the element has address complement or
the signature flag, or when one of its first ``op_count`` ops has both the
write bit and the byte-mask bit. A masked read in a paired element is legal,
and so is a masked write past the op count. A delay element's pair field is
not read. Loop marks are read from march elements only. Elements after END are never
read.

With MODE.TRANSPARENT set at START, the check also applies the rules of the
specification's "Transparent programs". The rules on one element's own fields
are decoded on arrival like the others: no byte-mask op, no complement, no
pair, no last-level index mode, and a signature element without loop marks,
on set 0 and with D sources only. The rules on an element's place are checked
at the queue head against a small state carried from element to element: the
walk of the first march element, whether a signature element of each order
has been seen (either counts as up), and whether a march element that is not
a signature element has been seen. With TRANSPARENT clear the decode and the
state are the same, and none of these rules refuses anything.

Transparent patterns
~~~~~~~~~~~~~~~~~~~~

The rest of the transparent rules follow the pattern that every word holds
on top of its content. The intra-word class decides which organizations take
part in an element, so ``cmb_prog_pattern`` keeps one pattern for each of
adjacent, interleaved and sub-array, all three at solid D after START. A
pattern (``cmb_pkg::pattern_t``, 17 bits) holds a set, a level, a relative
flag and an inverse flag, and is kept in a form in which two equal patterns
have equal bits:

- set 8 is stored as set 4;
- sets 1 to 3 carry level 0, because their patterns do not depend on it;
- every pattern that is zero at any width is set 0 with level 0 (set 0,
  level 0 of sets 4 to 9, a fixed level above 1 for set 5 and above 3 for
  sets 6 and 9). Only the inverse flag is left, so solid D is all zeros;
- a relative level stands for level + i in iteration i of the loop. It is
  the element's index for D and the index minus one for P, so it can be -1,
  and it is 11 bits wide with its sign.

Each element's record carries five patterns, decoded on arrival from the
background set, index mode and index: its first op's source at loop index 0
(with P at index 0 read as level 0), the same source with the loop index left
open, that open form one iteration on (the level plus one), and its last
write's source at loop index 0 and left open. Fixed-index elements give the
same pattern in every form. The record also carries the three organizations
that take part and, for a loop-begin element, three thresholds of its count
for the loop-end rule below.

At the queue head each organization that takes part in a march element that
is not a signature element checks the element's first op. It must be a read,
and its pattern must equal the kept one. We use the loop-index-0 form outside
loops and in the first body element that the organization takes part in,
which is what the elements before the loop left, and the open form elsewhere
in the body. When the element has a write, the organization then keeps the
last write's pattern, open inside a loop and at index 0 outside. For the
first body element the organization also keeps the next-iteration form of
its first read. Delays and signature elements change nothing.

At the loop-end element, each organization that took part in the body must
have kept exactly that next-iteration read. For each organization that also
wrote in the body, the kept pattern is then turned into what the last
iteration leaves, and an organization that only read in the body keeps its
pattern as it was (a flag per organization, ``body_wrote``, tells them apart):

.. list-table:: Pattern after the loop (level L, loop count C)
   :header-rows: 1

   * - kept pattern
     - count mode 0
     - count mode 1 or 2
   * - set 0
     - kept
     - kept
   * - relative level
     - fixed level L + C - 1, brought to its form (set 0 where it lies past
       the set's range or past 1,023)
     - set 0 (inverse kept) for set 4 under mode 1 or set 7 under mode 2 with
       L + C at least 2, otherwise refused
   * - fixed level, sets 1 to 3
     - kept
     - refused

The compares against L + C are done as L against a threshold (2, 3 or 5
minus C, at least -1) that the decode works out from the loop-begin element's
count, so the verdict needs no adder. The decode also works out C - 1, so the
adder for L + C - 1 has two operands, and it feeds only the kept pattern. END
is refused unless all three organizations hold solid D.

The pattern after the loop is worked out for three cases side by side, and the
case is picked at the end:

.. list-table::
   :header-rows: 1

   * - case
     - pattern L
     - count C and mode
   * - loop end writes the organization, single-element loop
     - the element's open write pattern
     - the element's own
   * - loop end writes the organization, loop begun earlier
     - the element's open write pattern
     - the open loop's registers
   * - loop end does not write the organization
     - the kept pattern
     - the open loop's registers

A single-element loop that does not write an organization has not written it
in the body either, so that organization keeps its pattern and no fourth case
is needed. This keeps the head's selects out of the way of the adder and the
compares behind it.

Take select 14 on its loop element ⇕(rP, w¬D, r¬D, wD, rD), set 4, loop index
1, class 1, count mode 1 and count 1. After element 6 every organization
holds solid D. The element is the first in the body for adjacent and
interleaved, so its first read is taken at index 0, where P is level 0, which
is solid D, so it passes. They then keep (4, level 1 relative, D) and the
next-iteration read (4, level 0 + 1 relative, D), which is the same pattern,
so the loop end passes. L + C is 2, so both go back to solid D. Sub-array
types take no part and stay at solid D, and END passes. With ⇕(rD, w¬D, r¬D)
as the body, the kept pattern would be the inverse of level 1 relative
against a next read of level 2 relative, and the loop end would refuse it.

The state is 131 flops: per organization the kept pattern, the
next-iteration read and flags for having taken part in and written in the
current body, and the loop count less one, count mode and thresholds of the
open loop. START clears only the kept patterns, since the rest is read inside
a loop after its begin element has loaded it. The queue holds about 110 more
bits per entry.

The record at the queue head is held in a register of its own
(``head``). Each cycle it is loaded with the entry that will be at the head
next, taken from the queue or, when the push lands there, straight from the
decode. So the checks at the head start from a flop and not from the queue's
read mux, whose select fans out to every bit of the record. A flush or START
empties the queue, and the load then ignores them, because nothing reads the
head of an empty queue and the first push after them loads it again.

The pattern verdict does not fit in the same cycle as the rules on the
element's place. When the head was still read through the queue's mux, the
record went on to pick its form and through the 17-bit equalities and the
small compares, and with the enables of the state behind them this path
missed the 2,353 ps clock by 25.5 ps in synthesis of ``cmb_scheduler`` alone
(``make synth-unit SYN_LIST=rtl/chip.f UNIT=cmb_scheduler``). We therefore
register the verdict, but we do not make
the head wait for it. An element is taken as soon as the other rules pass,
it moves the carried state, and its pattern verdict (``pattern_err``) comes
out in the next cycle, while the element sits in stage A of the pass. On a
refusal the plan takes no element in that cycle, sets the program error,
stops reading and drops the element from stage A, so it flags no type and
adds no cost. The result is the same as for an element refused at the head.
PROG_ERR is set, nothing is launched, and BUDGET_ERR counts only the
elements ahead of the refused one. END is the case to watch, because it
stops the reading before its own verdict is known. Its verdict (an
organization not at solid D) comes out in the cycle after END is taken, and
the error is set in the same edge at which the plan enters its drain, so
the drain and the report already see it. The pass reads one element per
cycle in both modes, and with TRANSPARENT clear the verdict is ignored.
Every sum that needs an adder is decoded on arrival or feeds only a
register.

The kept-pattern update carries the level adder and its compares into the
kept patterns, so it is kept short in three ways: the head register, the three
after-loop cases side by side, and C - 1 decoded on arrival. The decode also
forms the next-iteration read level straight from the element's index
(index + 1, less one for a P or ¬P source) beside the open pattern, and not
as one plus the open level. The plan's worst setup
slack is 254.3 ps in the chip build (``make synth BUILD=chip``, at a type's
cost accumulator) and 221.5 ps in synthesis of the scheduler alone (``make
synth-unit SYN_LIST=rtl/chip.f UNIT=cmb_scheduler``, at the head register).

Each element that passes adds its cost to one accumulator per type present
in the build:

- a march element costs ``depth x ops_per_word`` for a type that takes part
  in it, and 0 otherwise. Whether it takes part is decided by
  ``cmb_pkg::elem_takes_part``, the same function the collars and contexts
  call: an SRAM type by the intra-word class against its organization and by
  masked ops against its write mask, and never in a signature element, and a
  ROM type in signature elements only. ``ops_per_word`` counts a hammer op as
  max(1, hammer count). The depth is a constant, so this is a constant
  multiplier;
- a delay element costs ``delay_count << delay_shift`` for every type.

In transparent mode two things change. A signature element also counts for
the transparent-capable SRAM types, which take part in it
(``elem_takes_part`` with its transparent argument), so they get its cost,
their take-part flag and a place in the budget check. And a march element
with a write op costs ``depth x (ops_per_word + G)`` on each type, where
G = ``cmb_pkg::write_gap`` (the type's read latency plus one) is the idle gap
the context leaves at each word before the element's first write. G is a
constant of the type, so each type's accumulator adds its own G, and T[t]
and the ranking see every type at its own gap. A batch holds memories of one
type, so it has one G. Select 12 then gives 2,048 x (13 + 4 x 2) = 43,008
cycles on fifo and 1,536 x (13 + 4 x 3) = 38,400 on buf. Under select 14 the
loop element adds 5 ops and one G per word in each iteration on the types
that take part, so buf (B = 128, eight iterations) gets 1,536 x (53 + 12 x 3)
= 136,704 cycles, while fifo, a sub-array type, sits the loop out and keeps
the 43,008 of select 12. A non-transparent run adds no gap.

Inside a loop the costs go into a second accumulator (the body). When the
loop-end element has been added, the body is multiplied by the type's own
iteration count (``cmb_pkg::loop_iterations`` of the loop-begin element) with
a shift-and-add, two bits per cycle (the body and twice the body are both
added to the total in one cycle), and added to the total. The next element
waits for the multiply, which takes at most 5 cycles after one closing
cycle. Every sum saturates at 2^40-1.

A 40-bit add does not fit in one cycle, so each accumulator is kept as two
20-bit halves. The carry out of the low half (up to 2 with three addends) is
registered and goes into the high half in the next cycle, and saturation is a sticky overflow bit that
forces the result to 2^40-1. A sum is therefore whole one cycle after its last
add. The closing cycle after a loop end lets the body settle before the
multiply shifts it, and the pass waits one more cycle at the end before the
ranking reads the totals.

The result is each type's test cycles T[t]. A worked example is March C- on
the spad type: 4,096 words times 10 ops gives 40,960 cycles. The same program
gives 81,920 for cache and 2,560 for rf, and 0 for brom, which reads nothing
under it. The ROM program (select 10) gives brom 2 x 8,192 = 16,384 cycles
and every SRAM type 0.

Beside the cycles, each present type has a take-part flag. It is cleared at
START and set by the first march element that the type takes part in, in any
iteration, since loop counts are left out here. A delay element sets no flag.
The flag, not T[t], decides whether the type's memories are launched, because
T[t] also holds the delays: under a program of delays alone every type has
cycles but no type has its flag.

A two-port type also has a paired flag. It is set by the first march element
with a pair field other than off and at least one write among its first
``op_count`` ops that the type takes part in, again in any iteration. A
single-port type or a ROM never has it. The paired flag is set in the same
stage as the take-part flag, so it adds no cycle to the pass. Its use is
described under "Paired weights" below.

Next, the types are ranked. A type's rank is the number of types with more
cycles, or with equal cycles and a lower type number. Types absent from the
build have 0 cycles and rank last. Every pair of types is compared in one
cycle into a registered matrix, and the next cycle counts each row and writes
the type of every rank. The store grants the scheduler's reads in the request
cycle, so the pass reads one element per cycle, and the whole pass takes
about 17 cycles for March C-.

The budget check runs beside the pass. It raises BUDGET_ERR when an enabled
memory of a flagged type has a charged weight above BUDGET. The charged
weight is the type's ``pair_weight`` when it has the paired flag and its
``weight`` otherwise. An enabled brom
(weight 3) therefore never refuses March C-, even at BUDGET 1, while the ROM
program at BUDGET 2 is refused. The flags settle two cycles before the pass
drains, so the check is whole when the result is reported. Program and budget
errors are reported together in the same cycle when both apply. After a
program error the flags hold only the march elements ahead of the failing
one, so BUDGET_ERR then counts the types of those elements.

Mode error
----------

At START we also register whether the mode settings conflict: REPAIR_MODE
with TRANSPARENT or INFIELD, PROG_SEL 12, 13 or 14 without TRANSPARENT, or
TRANSPARENT with an enabled SRAM whose type is not transparent-capable. The
last test is MEM_ENABLE against a constant mask of those memories, built from
the type table. The check still runs, and when it ends ``mode_err`` is
reported in the same cycle as ``prog_err`` and ``budget_err``, together with
them when they also apply. BUSY clears and nothing is launched, exactly as
for a program error. An ABORT during the check still wins, as it does over
the other errors.

Launch set and golden bit
-------------------------

When the check ends without an error, ``cmb_scheduler`` keeps the flags for
the run. The launch set is MEM_ENABLE, taken at START, masked to the memories
of flagged types, and only this set goes on the launcher's pending list. A
memory outside it is never launched, so its group never reports it tested and
it is in no session. When the set is empty (a program of delays alone, or
one whose march elements no enabled type takes part in), the launcher finds
nothing pending, and DONE is set a few cycles after the check with SESSIONS
at 0 and no fail. Delay elements count in T[t] of every type as before, so
every launched batch runs them.

The golden-applies bit (``golden`` on every launch port) is PROG_SEL equal to
10, the ROM signature program, taken at START and held until the next START.
PROG_SEL cannot change while BUSY is set, but the bit is registered anyway so
that it is stable for every batch of the run, ABORT included. The groups pass
it to the ROM collars, which compare their signature with the golden value
only when it is set.

TRANSPARENT, INFIELD and GRANT_TIMEOUT go to every launch port
(``transparent``, ``infield``, ``grant_timeout``) straight from the control
side, like REPAIR_MODE, because the register block holds them while BUSY is
set. Each group reports a count of its grant events in every cycle
(``grant_events``), and the scheduler gives the register block their sum one
cycle later.

Paired weights
--------------

In a paired element a two-port memory reads on its read port in the same
cycle as each write, so it draws about twice the power that its weight
stands for. Each two-port type therefore has a second weight in the type
table, ``pair_weight``, and a type with the paired flag is charged that
weight for the whole run: in the budget check at START, in every batch weight
at launch, and so in the running weight that the budget holds. We charge it
for the whole run and not per element, because a batch's weight is fixed at
its launch and the launcher does not follow the elements. The types without
the flag keep ``weight``.

The paired weights of the two-port types are listed in the specification
(doc/interface.rst, "Paired weights"). Single-port types and ROMs have
``pair_weight`` equal to ``weight``.

For example, on the tb_pair build (fifo, te, tc, ta and tb in one group)
under the two-port program (select 11), fifo, te and tc are flagged. A fifo alone
needs BUDGET 8 (BUDGET 7 gives BUDGET_ERR), and at BUDGET 9 the fifo and a te
(8 + 2) do not run side by side, though their plain weights (4 + 1) would
fit. A program whose paired elements hold only reads, or whose paired
elements no two-port type takes part in (an element of the restricted class
takes adjacent types only), flags nothing and is charged plain weights.

The launcher keeps two constant tables of batch weights, ``MULTIPLE`` (k
memories of a type at ``weight``) and ``PAIR_MULTIPLE`` (at
``pair_weight``). The chosen type's paired flag selects between them in the
cycles that set the fit flags and the batch weight, and the candidates' fit
to the free budget uses the same choice per type. The flags are registered
by ``cmb_scheduler`` at the end of the check and do not change until the next
START, so the selection is a mux of constants beside the existing table
lookup and adds no stage.

Batch forming
-------------

A batch is a set of pending memories of one group and one type that start
together on one context of their group. The rule, applied whenever the
launcher is ready (at most one launch every six cycles), is:

1. A pair (group g, type t) is a candidate when group g has pending memories
   of type t and at least one context that is neither busy nor waiting for
   its ``ctx_done``.
2. Candidates are ordered by the rank of t (more cycles first, then lower
   type number), then by lower g. The first candidate is the top.
3. If the top's charged weight fits the free budget, the top is chosen.
4. Otherwise the first candidate in the same order is chosen whose weight
   fits the free budget and whose batch would end by the backfill limit
   (backfill). The limit is the earliest expected end of a running batch plus
   a quarter of the top's T. With no batch running there is no limit.
5. The batch takes the chosen pair's pending memories in memory-number order,
   as many as fit the free budget (k memories where k x charged weight <=
   free budget), and goes on the lowest-numbered free context of the group.

The expected end of a batch is its launch cycle plus T of its type. The same
rule covers the repair passes: a memory that comes back for a re-test joins
its group's pending set and is picked up by the same choice (see "Repair
passes" below).

Here is an example from table rand_c at BUDGET 128 under March C-
(``sched_rand_c_share``). The 15 caches (81,920 cycles, weight 90 in all) and
three spad batches start first, a fifo batch takes 4 of what is left, and 6
stay free. The top is then the last spad (T = 40,960, weight 8), which waits
for the first spads to end at cycle 41,034. Its share is 10,240 cycles, so the
limit is 51,274. When the first fifo batch ends, a second one (20,480 cycles,
weight 4) is launched at cycle 20,596 and ends at 41,076. That is 42 cycles
after the earliest end, so without the share this budget would have stayed
idle until the spads ended.

The launcher takes six cycles per launch, one per state:

.. list-table::
   :header-rows: 1

   * - state
     - work
   * - ``LS_WAIT``
     - waits while idle or held
   * - ``LS_CHOOSE``
     - picks the pair from the candidate, fit and backfill flags, which are
       registered in rank order
   * - ``LS_FORM``
     - takes the pair's pending memories, and registers for every k whether
       k memories fit the free budget of the next cycle
   * - ``LS_SELECT``
     - keeps a pending memory when the count of pending memories up to and
       including it fits (the count is a log-depth prefix sum)
   * - ``LS_WEIGH``
     - looks up the batch weight from its type and size
   * - ``LS_LAUNCH``
     - launches, takes the weight off the free budget and records the end

The fit flags of ``LS_FORM`` (``count_fits``) take no reset and no clear,
because ``LS_SELECT`` reads them only in the cycle after ``LS_FORM`` has
loaded them. With a reset, ``rst_n`` reached their wide load enable and was
the worst path of the scheduler synthesized alone.

The earliest end of the running batches is a minimum over every context in
four stages: per pair of contexts, per group, per block of four groups, and
overall. Within a group each stage holds one compare, because a 40-bit select
that feeds the next compare in the same cycle was the chip's longest path. A context not running counts as never
ending. The top's T is picked from the registered candidate rows and shifted
right by two, and the limit adds it to the earliest end in two halves over
two cycles, saturating at 2^40-1, so it lags the earliest end by two cycles.
The backfill test T <= limit - now is made as now + T <= limit, with now + T
of each type added in two halves over two cycles. The expected end of a
launch is added the same way during ``LS_SELECT`` and ``LS_WEIGH`` from the
``now`` of ``LS_SELECT`` plus two.

Backfill is not used during the eight cycles after a launch or after any
``ctx_done``, while the earliest-end pipeline and the limit catch up. The
wait after ``ctx_done`` matters because a batch's power comes back three
cycles after its end, sooner than the end leaves the limit. Without it the
launcher would see the new free budget beside the old limit and could give
that budget to a short batch in place of one that now fits the limit. The top
candidate is never held by the wait.

How the rule was chosen
-----------------------

Largest-cycles-first keeps the longest memories off the end of the schedule,
and step 4 decides how the budget that the top cannot use is filled. We
compared three forms of step 4 in the event model ``dv/unit/sched/rule_model.py``,
which replays the rule with the launcher's six cycles per launch and the four
cycles before power comes back:

- ``early``: the limit is the earliest end alone. Shorter batches never
  delay the top, but the budget beside long batches stays idle near their
  end, because every shorter batch would run past it. This was the rule
  before, and it took 1.160 of the bound on rand_c at BUDGET 128.
- ``any``: every candidate that fits may go. Shorter batches can then hold
  budget that the top needs for a long time, and on the chip table at
  BUDGET 160 the top starts late (1.091 against 1.046).
- ``share``: the limit is the earliest end plus a quarter of the top's T, so
  the top waits at most a quarter of its own length for the shorter batches.

Shares of one half and one eighth (``--rules share1,share3``) were also run
and lost to one quarter on the random tables. The RTL follows ``share``. The
model leaves out the eight-cycle wait before a backfill after a batch ends
(see above), so at some budgets its figures differ from the testbench's by a
few percent: on the chip table at 160 the model gives 1.046 and the testbench
measures 1.001, and on rand_a at 128 the model gives 1.074 against 1.047. On
rand_c at 128 the testbench measures 92,320 cycles and the model 92,266.

A sweep runs each form over every budget from the heaviest type's weight to
the total weight of the table, on every table of the tests. Where a form
misses 1.15, the sweep asks ``dv/unit/sched/best_bound.py`` for a proved lower
bound on any schedule (see "Scheduling results"), and a miss is excused only
when that bound is itself above 1.15. ``dv/unit/sched/rule_model.py TABLE
--sweep`` prints the count of misses and every miss that is not excused:

.. list-table::
   :header-rows: 1

   * - table
     - program
     - budgets swept
     - ``share``
     - ``early``
     - ``any``
   * - chip
     - March C-
     - 8 to 992
     - 74 (9)
     - 75 (10)
     - 74 (9)
   * - chip
     - MATS+
     - 8 to 992
     - 74 (9)
     - 75 (10)
     - 74 (9)
   * - rand_a
     - March C-
     - 8 to 608
     - 63 (28)
     - 61 (26)
     - 73 (38)
   * - rand_b
     - March C-
     - 8 to 334
     - 25 (13)
     - 24 (12)
     - 27 (15)
   * - rand_c
     - March C-
     - 8 to 253
     - 38 (8)
     - 40 (10)
     - 38 (8)
   * - rand_d
     - MATS+
     - 8 to 154
     - 25 (3)
     - 28 (6)
     - 26 (4)
   * - tb_one
     - March C-
     - 2 to 5
     - 0 (0)
     - 0 (0)
     - 0 (0)
   * - tb_mix
     - March C-
     - 6 to 17
     - 4 (0)
     - 4 (0)
     - 4 (0)

Each cell gives the budgets that miss 1.15 and, in brackets, those of them
that the lower bound does not excuse.

Every form misses at some budgets that the lower bound does not excuse, and
mostly at the same budgets. At rand_b 118 and 120 and rand_c 110 and 112, for
example, no order of the types under any of the three forms comes under 1.15
in the model either (``dv/unit/sched/rule_model.py rand_b --budgets 118,120
--orders``), so the lower bound may be weak there, since it leaves out groups,
contexts and the way batches are formed. These misses are listed in
doc/known_issues.rst. Over the four random tables ``share`` leaves 52 misses
unexcused, against 54 for ``early`` and 65 for ``any``, although ``early`` has
two fewer on rand_a and one fewer on rand_b. ``share`` meets the target at
every budget of the tests where the best possible figure is within 1.15.

Power accounting
----------------

The free budget is loaded with BUDGET when the launches begin. A launch takes
the batch's weight (memory count times charged weight) off the free budget in
the same cycle. When a context pulses ``ctx_done``, its batch's weight comes
back three cycles later (per group, then in total), and the context is free
again in the next cycle. Returning power late is always safe, so the running
batches' weights never exceed BUDGET. Every launch is expected to end with
exactly one ``ctx_done`` on its context, aborted batches included.

The launcher registers each group's ``ctx_busy`` before it picks a context,
because the groups sit across the floorplan from it and the pick feeds the
batch's bookkeeping in the same cycle. The register moves no launch. The
launcher counts a context as its own from the cycle after the launch through
the cycle of its ``ctx_done``, and a group raises ``ctx_busy`` only after it
has taken the launch and drops it by ``ctx_done``. The registered copy is
therefore high only in cycles in which the context is already taken.

Proofs
------

The power budget and the launch rules are proved in SymbiYosys on two small
builds, one group of four collars and two groups of two, with repair passes
in. The program check, the take-part flags and the backfill choice are free
values there, which only adds behaviour, and the launch rules are stated
against the enabled memories of flagged types. ``dv/formal/sched/README.rst`` lists the properties and
tasks. Every property of the design, the facts that support the unbounded
proofs included, is also a concurrent assertion in ``cmb_sched_checker``.
The checker also works out the take-part and paired flags on its own, from
the elements the store returns up to END, and asserts that the scheduler's
flags match them when the launches begin (``a_part_flags``,
``a_paired_flags``), that no memory of an
unflagged type is launched (``a_launch_takes_part``) and that ``golden``
follows PROG_SEL at START (``a_golden``). It also works out the mode error from
the settings at START and asserts that ``mode_err`` matches it whenever the
check reports (``a_mode_err``), that no run starts with one
(``a_mode_no_run``), and that a transparent run launches no SRAM that is not
transparent-capable (``a_transparent_launch``). The
proof states the power account over registers of its harness, one sum for
each release stage and group, and the checker states it as one sum over the
launcher's stages (``a_account``).

.. list-table::
   :header-rows: 1

   * - properties
     - strength
     - make target
   * - launch rules and bookkeeping (one launch per cycle, free contexts,
       each memory once per START or re-test, enabled memories of flagged
       types only, no launch while held or idle, DONE only when nothing is
       owed)
     - unbounded (abc pdr), and 24 cycles from reset (abc bmc3)
     - ``make formal``, and ``make formal-full`` for the bounded check
   * - power budget (``a_budget``, ``a_launch_fits``) and the launcher's
       power account
     - unbounded (k-induction at k = 1, the account with the launch rules
       assumed and the budget with the account assumed), and 24 cycles from
       reset (abc bmc3)
     - ``make formal``, and ``make formal-full`` for the bounded check
   * - all of the first table with the real program check and backfill
       limit
     - 32 cycles from reset (abc bmc3), taken from a run set to 40 cycles
       that found no counterexample to 33 before its 30 minute limit
     - ``make formal-full``

Commands and timing
-------------------

.. list-table::
   :header-rows: 1

   * - input
     - effect
   * - ``start``
     - Taken only while idle. BUSY is set and DONE, ABORTED, PAUSED,
       GROUP_FAIL, the cycle count and the session count clear in the next
       cycle, and ``test_start`` pulses on every group port. The first launch
       comes after the check, about 25 cycles later for a ROM program.
   * - ``abort``
     - While busy, ``hold`` and ``abort`` go high on every group in the next
       cycle and no batch launches. DONE and ABORTED set once no batch is
       outstanding and every ``ctx_busy`` is low. An ABORT during the check
       takes effect once the check has finished.
   * - ``abort_early``
     - High in the cycle in which the register block accepts an ABORT, a
       cycle ahead of ``abort``. It is used only where the check or the run
       ends in that cycle: the scheduler then goes to its abort state rather
       than to idle, because BUSY still read 1 when the ABORT was accepted and
       the pulse a cycle later would find the scheduler idle.
   * - ``pause``
     - While busy, ``hold`` goes high on every group in the next cycle and no
       batch launches. PAUSED sets once every group reports ``held``.
   * - ``resume``
     - Drops ``hold`` and PAUSED; launching goes on.
   * - ``cont``
     - No effect here. CONTINUE is handled by the diagnosis log
       (doc/diag.rst).

A launch never leaves in a cycle in which PAUSE or ABORT arrives. The status
outputs behave as follows:

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``busy``
     - from the cycle after START until DONE sets or an error is reported
   * - ``done``, ``done_pulse``
     - DONE stays set until the next START, and ``done_pulse`` is high in
       its first cycle. An error does not set DONE.
   * - ``prog_err``, ``budget_err``, ``mode_err``
     - one-cycle pulses in the cycle in which BUSY clears
   * - ``grant_events``
     - the sum of the groups' ``grant_events``, registered
   * - ``cycles``
     - the number of cycles in which BUSY was high
   * - ``sessions``
     - batches launched since START, re-test batches included; each launch
       carries the count before it as ``launch_session``
   * - ``group_fail``, ``any_fail``
     - ``any_fail`` of each group, taken from the first launch on, and their
       OR; a group's ``any_fail`` leaves out memories that a re-test has
       repaired

Repair passes
-------------

Passes are counted per memory, not per round. In repair mode the collar
decides at the end of each of its passes whether the memory needs a re-test
(a soft repair was loaded and fewer than MAX_PASSES passes have run), and
keeps the answer on its ``retest`` output. In the cycle in which a context
pulses ``ctx_done``, the group forwards ``retest`` for the collars of that
batch, and ``cmb_sched_launch`` ORs it into the pending set in the next
cycle. From then on the memory is an ordinary candidate: it forms a batch with
whatever pending memories of its group and type fit, under a new session
number, on any free context. Its power was given back with its batch, and its
re-test takes power again at its own launch, so the budget invariant needs
nothing new.

With budget for everything, a spad that needs repair is re-tested as soon as
its own batch has ended and a context of its group is free, so on the chip
table under March C- its re-test ends near 2 x 40,960 cycles, inside the
81,920 cycles of the cache batches, rather than after them.

The scheduler itself keeps no pass counts. Its checker counts the launches of
each memory and asserts that no memory is launched more than
max(MAX_PASSES, 1) times in one START, and none more than once outside repair
mode. ``finished`` needs the pending set empty, and a re-test lands in the
pending set in the same cycle in which its context leaves the running set,
so DONE can never come between the end of a pass and its re-test. Under
ABORT the re-tests still join the pending set but nothing launches, and the
next START clears it. PAUSE stops launches, so re-tests wait on the pending
set until RESUME.

Scheduling results
------------------

The unit testbench (``dv/unit/sched``) replaces the groups with a model in
which each launched batch runs for its type's test cycles as the
specification defines them (computed by the testbench from the program), plus
a random delay of up to ``+extra`` cycles, and then pulses ``ctx_done``. The
testbench prints, for each START, the measured cycle count against the
bound max(longest memory, sum of weight times cycles divided by BUDGET).
The requirement is a ratio of at most 1.15. The testbench also checks every
launch below the top against the backfill limit, from its own view of the
candidates and of the expected ends. Because the launcher decides a few
cycles before the launch, the check treats a context freed or a re-test owed
in the last 16 cycles as both there and not there, and allows 16 cycles of
slack, so it catches a share that is too large but not one that is too
small.

The testbench decides which memories must launch from the specification's
take-part rule, over the program its own store holds, and fails a launch of
any other memory. On the tb_rom build (``dv/unit/sched/tb_tb_rom.f``),
``sched_rom_rom`` runs March C-, the ROM program, a user program with both
kinds of element, a program of delays alone and a loop of signature elements
with the ROMs disabled, and checks the budget below and at the heaviest ROM's
weight under March C- and the ROM program. ``sched_rom_all`` adds random
programs with signature elements, and the error cases include a signature
element with a write, a hammer op or a masked op.

On the tb_pair build (``dv/unit/sched/tb_tb_pair.f``), ``sched_pair_weights``
runs a march with paired writes at several budgets and checks the paired
flags of every type, the launcher's weight of every batch against the
charged weights, and the running weight against BUDGET in every cycle. It
fills a budget exactly with the paired weights of two two-port types, checks
that one unit less keeps them apart, and checks BUDGET_ERR one below the
heaviest paired weight and none at it. It also runs paired elements without
a write and a paired element that only single-port types take part in, both
at plain weights, and the program check's refusals of paired elements with
a reserved relation, complement, a masked write or the signature flag.
``sched_pair_all`` adds random programs with paired elements, and
``sched_pair_sweep`` runs the two-port program over a budget sweep. The
random programs of every build hold paired elements as well, and every
launch in every test is checked against the charged weight.

``sched_one_transparent``, ``sched_mix_transparent``,
``sched_pair_transparent`` and ``sched_tran_transparent`` run selects 12 to
14 and a RAM copy of select 12 with a hammer op and a delay in transparent
mode, on the ROMs and transparent-capable SRAMs of the build, and check every
type's T[t] against the testbench's own count with G, and that count against
the specification's table of cycles per word for the types it lists
(``sched_chip_word_cycles`` does the same for the chip types, aborting each
run once the pass is done). They
check each mode error alone and together with a program or budget error, and
check that signature elements alone launch the transparent-capable SRAMs and
count in the budget check in transparent mode only. Two programs refused by
the pattern of a march element run at budget 0 with only the SRAMs that are
not transparent-capable enabled, which the predictions do not flag. They
must end with PROG_ERR and the mode error but no BUDGET_ERR, so neither the
refused element nor the next one, already queued behind two loops in which
no type takes part, may flag a type. The tb_one build has no
transparent-capable type, so there its transparent runs enable nothing and
check the cycles and the refusals alone. In every test the testbench's groups
report random grant-event counts, and it checks the registered sum and the
mode bits on every launch port.

The ``sched_*_pattern`` tests run 41 programs, 13 that the specification
accepts (among them select 14, a fixed-index pair on set 4, loops of count
mode 0 over sets 4, 5 and 6, and a two-element loop of count 3 on set 6 whose
loop end only reads) and one or more for each refusal of "Transparent
programs", then random one-field changes to the accepted ones. Each program
runs with TRANSPARENT set and clear. The expected verdict comes from the
testbench's own reference of the rules (``ref_refused`` in
``tb_sched_transparent.svh``), and for the listed programs the reference must
also agree with the verdict written beside the case.

The testbench also checks that the scheduler keeps going. After every event
that can change what the launcher sees (a launch, a ``ctx_done`` with its
re-tests, a command, or the latest end of the program check), it works out
from its own state what the rule owes, and it stops the test with an error
when that does not come within the bound below. A launch is owed when a
pending memory has a context in its group that is not running, its type
weight fits the free budget, no PAUSE or ABORT is in force, and it is either
the top, or nothing runs, or its batch would still end 16 cycles inside the
backfill limit when the bound runs out.

.. list-table::
   :header-rows: 1

   * - owed
     - bound after the event
     - longest seen
   * - a launch of the top, or with nothing running
     - 15 cycles
     - 11
   * - a backfill launch
     - 15 cycles
     - 15
   * - the first launch, or BUSY clear with an error or DONE
     - 15 cycles after the check's latest end
     - 7
   * - DONE, once nothing is pending or running
     - 5 cycles
     - 5
   * - DONE and ABORTED after ABORT, once every context is free
     - 5 cycles
     - 5

The specification gives none of these bounds, so we take them from the
pipeline above. The slowest launch is a backfill just after a ``ctx_done``.
Backfill is not used in the eight cycles after it, the flags are registered
from the ninth cycle and seen in the tenth, ``LS_WAIT`` moves to
``LS_CHOOSE`` in the eleventh, and ``LS_LAUNCH`` comes four states later, in
cycle 15. The top is not held by that wait, but the text does not give every
stage from the returned power to the fit flags, so the top is held to the
same bound. DONE, after the last batch or after ABORT, needs every batch
back, which is when its power is back (three cycles after its
``ctx_done``), and we count one register stage for the end and one for the
status, as for BUSY after START. The check's latest end is counted for the
testbench's store, which grants a read at most every four cycles (two by the
store's protocol and up to two of random wait). It is two cycles after
START, plus four cycles for every element up to END and for the three reads
that may be in flight behind it, the last answer (one cycle after its grant
plus the store's latency), six cycles per loop end for the multiply and its
closing cycle, and four cycles for the last sum, the wait and the ranking.

Each run must also end within a bound that the testbench works out from the
table at START, as if every pass ran alone: the check and one launch bound,
and, for every pass that may run (MAX_PASSES per memory in repair mode), its
type's test cycles, the model's largest end delay and one launch bound.
Cycles under PAUSE are not counted. ``+watchdog=N`` can still set a smaller
limit. Every test prints the longest waits it saw in a ``SCHED progress``
line, and the figures in the table are the largest over
``dv/bin/run_tests sched_``.

The figures below are from ``dv/bin/run_tests sched_chip_marchc`` (chip
table, March C-, no extra delay, the seeds of ``dv/unit/sched/tests.list``).
The random grant delay of the program store model moves them by a few cycles
from seed to seed.

.. list-table::
   :header-rows: 1

   * - BUDGET
     - launches
     - measured cycles
     - bound
     - ratio
   * - 65535
     - 32
     - 81,988
     - 81,920
     - 1.001
   * - 1000
     - 32
     - 81,991
     - 81,920
     - 1.001
   * - 600
     - 33
     - 81,981
     - 81,920
     - 1.001
   * - 400
     - 33
     - 102,475
     - 90,112
     - 1.137
   * - 300
     - 50
     - 122,964
     - 120,149
     - 1.023
   * - 256
     - 40
     - 143,471
     - 140,800
     - 1.019
   * - 200
     - 45
     - 184,418
     - 180,224
     - 1.023
   * - 160
     - 54
     - 225,527
     - 225,280
     - 1.001
   * - 128
     - 105
     - 297,098
     - 281,600
     - 1.055
   * - 120
     - 69
     - 302,231
     - 300,373
     - 1.006
   * - 96
     - 57
     - 379,043
     - 375,467
     - 1.010
   * - 64
     - 137
     - 578,769
     - 563,200
     - 1.028
   * - 48
     - 84
     - 752,910
     - 750,933
     - 1.003
   * - 32
     - 153
     - 1,172,823
     - 1,126,400
     - 1.041
   * - 24
     - 138
     - 1,505,746
     - 1,501,867
     - 1.003
   * - 16
     - 144
     - 2,417,253
     - 2,252,800
     - 1.073
   * - 12
     - 168
     - 3,400,578
     - 3,003,733
     - 1.132
   * - 8
     - 144
     - 5,244,640
     - 4,505,600
     - 1.164

Budget 8 misses the target, and no schedule can meet it there. Nothing fits
beside a spad (weight 8), a cache or a buf (weight 6), so each of them runs
alone, and fifo and rf memories can only run in pairs. That gives a best
possible total of 5,242,880 cycles (ratio 1.164), and the measured schedule
is within 0.04% of it. The test ``sched_chip_marchc_b8`` keeps this case and
fails on it, because the target is not met. Budget 400 comes close to the
target for a similar reason: the best possible schedule takes at least
102,401 cycles (1.136), as shown below.

The random tables are generated by ``dv/unit/sched/gen_tables.py`` into
``dv/tests/cases/sched_tables``. Tables a to c hold chip types only and table
d holds every type. The worst ratio of each ``sched_rand_*_target`` test is
given below, with the budgets that miss the target.

.. list-table::
   :header-rows: 1

   * - table
     - groups x collars
     - program
     - budgets
     - worst ratio
     - misses
   * - rand_a
     - 5 x 22
     - March C-
     - 65535 to 16
     - 1.102 (256)
     - none
   * - rand_b
     - 4 x 16
     - March C-
     - 65535 to 16
     - 1.106 (128)
     - none
   * - rand_c
     - 6 x 8
     - March C-
     - 65535 to 16
     - 1.190 (16)
     - 16
   * - rand_d
     - 3 x 15
     - MATS+
     - 65535 to 8
     - 1.272 (8)
     - 16, 8

To tell a miss of the rule from a miss that no schedule can avoid, we
compute a proved lower bound on any schedule with
``dv/unit/sched/best_bound.py``. It takes the largest of three arguments:

- Area. At every instant a schedule runs some set of memories that fits the
  budget, so the time it spends in each set solves a linear program (cover
  every type's memory-cycles with sets that fit, in the least total time).
- Windows. Memories of at least T cycles that start in one window of T
  cycles are all running at the window's end, so they fit the budget
  together. The number of windows needed, times T, bounds the test.
- Points. In a test of M cycles, k evenly spaced points are each covered by
  every memory long enough, and what runs at one point fits the budget. This
  rules out M when long memories cannot be stacked in time, as on the chip
  table at BUDGET 400, where the 32 caches (81,920 cycles) and the 48 spads
  (40,960 cycles) need 102,401 cycles or more against a bound of 90,112.

The linear programs are solved through their duals, and each dual solution is
checked exactly in rationals over every set that fits, so every figure is a
lower bound whatever the rounding. Group and context limits are left out,
which only makes the bound weaker. For example,
``dv/unit/sched/best_bound.py rand_d --prog 1 --budgets 16,8`` prints the
rand_d rows of this table:

.. list-table::
   :header-rows: 1

   * - table
     - BUDGET
     - best possible, at least
     - ratio to the bound
     - measured ratio
   * - chip
     - 8
     - 5,242,880
     - 1.164
     - 1.164
   * - chip
     - 400
     - 102,401
     - 1.136
     - 1.137
   * - rand_c
     - 16
     - 793,600
     - 1.182
     - 1.190
   * - rand_d
     - 16
     - 199,680
     - 1.191
     - 1.192
   * - rand_d
     - 8
     - 425,600
     - 1.270
     - 1.272
   * - tb_mix
     - 8
     - 35,840
     - 1.562
     - see doc/known_issues.rst
   * - tb_mix
     - 6
     - 38,400
     - 1.255
     - see doc/known_issues.rst

So every budget of the tests that misses the target misses because the
weights cannot fill the budget, and the rule is within 1% of the best
possible there.
