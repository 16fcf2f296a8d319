Session scheduler
=================

The scheduler (``cmb_scheduler``) turns one START into a series of batch
launches on the group sequencers. When START is accepted it reads the
selected program once from the program store, checks it, and works out how
many cycles each memory type of the build needs for that program. It then
launches batches of memories, each of one group and one type, on free group
contexts, while keeping the sum of the running batches' weights within
BUDGET. In repair mode a memory whose batch ends with a soft repair comes
back for a re-test. When every enabled memory has run, every re-test has run
and every batch has come back, it sets DONE.

The unit has three modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``cmb_scheduler``
     - command and status sequence, hold and abort, group port fan-out
   * - ``cmb_sched_plan``
     - program fetch and check, per-type cycle pass, type ranking, budget check
   * - ``cmb_sched_launch``
     - candidate choice, batch forming, power accounting, expected end times

The assertions live in ``dv/checkers/cmb_sched_checker.sv``, which is bound
to ``cmb_scheduler``.

Program check and cycle pass
----------------------------

At START we clear the status and read the program from index 0 upwards,
with up to four reads in flight on the store's read port. Each answer is
decoded into a short record (kind, loop marks, loop count and mode, intra-word
class, whether any used op is masked, the numbers of plain and hammer ops,
the hammer count and the delay) and queued. The reading stops at the first
END, at the first error, or after the 32nd element. Answers still in flight
are drained and dropped before the result is reported, so the port is idle
when a test starts.

The elements are checked in order against the list of the specification's
"Program check". Only march elements are checked for reserved order, index
mode, intra-word class, count mode, background set and op count, because the
other kinds do not use these fields. A fixed-mode count of 0 is an error only
on a loop-begin element, since only that element's count is used. Loop marks
are read from march elements only. Elements after END are never read.

Each element that passes adds its cost to one accumulator per type present
in the build:

- a march element costs ``depth x ops_per_word`` for a type that takes part
  in it (intra-word class against the type's organization, masked ops against
  its write mask), and 0 otherwise. ``ops_per_word`` counts a hammer op as
  max(1, hammer count). The depth is a constant, so this is a constant
  multiplier;
- a delay element costs ``delay_count << delay_shift`` for every type.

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
gives 81,920 for cache and 2,560 for rf.

Next, the types are ranked. A type's rank is the number of types with more
cycles, or with equal cycles and a lower type number. Types absent from the
build have 0 cycles and rank last. Every pair of types is compared in one
cycle into a registered matrix, and the next cycle counts each row and writes
the type of every rank. The store grants the scheduler's reads in the request
cycle, so the pass reads one element per cycle, and the whole pass takes
about 17 cycles for March C-.

The budget check runs beside the pass. It raises BUDGET_ERR when an enabled
memory's type weight exceeds BUDGET. Program and budget errors are reported
together in the same cycle when both apply.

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
3. If the top's type weight fits the free budget, the top is chosen.
4. Otherwise the first candidate in the same order is chosen whose weight
   fits the free budget and whose T is no more than the time left to the
   earliest expected end of a running batch (backfill). This way a shorter
   batch never holds budget past the point where the top could have started.
   With no batch running there is no limit.
5. The batch takes the chosen pair's pending memories in memory-number order,
   as many as fit the free budget (k memories where k x weight <= free
   budget), and goes on the lowest-numbered free context of the group.

The expected end of a batch is its launch cycle plus T of its type. Backfill
is not used during the six cycles after a launch, while the earliest-end
pipeline catches up. The same rule covers the repair passes: a memory that
comes back for a re-test joins its group's pending set and is picked up by
the same choice (see "Repair passes" below).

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

The earliest end of the running batches is a minimum over every context, one
or two compares per stage: per group, per block of four groups, overall, and
then a copy aligned with ``now``. A context not running counts as never
ending. The backfill test T <= earliest end - now is made as
now + T <= earliest end, with now + T of each type added in two halves over
two cycles. The expected end of a launch is added the same way during
``LS_SELECT`` and ``LS_WEIGH`` from the ``now`` of ``LS_SELECT`` plus two.

Largest-cycles-first keeps the longest memories off the end of the
schedule. Before the RTL was written we compared three variants of step 4 in
a small scheduling model (not kept in the project) on the chip table and on
300 random tables: no backfill at all, this backfill rule, and launching any
candidate that fits. No backfill was clearly worse at small budgets, and the
other two gave the same figures. We kept the backfill rule because it cannot
delay the top candidate.

Power accounting
----------------

The free budget is loaded with BUDGET when the launches begin. A launch takes
the batch's weight (memory count times type weight) off the free budget in
the same cycle. When a context pulses ``ctx_done``, its batch's weight comes
back three cycles later (per group, then in total), and the context is free
again in the next cycle. Returning power late is always safe, so the running
batches' weights never exceed BUDGET. Every launch is expected to end with
exactly one ``ctx_done`` on its context, aborted batches included.

Proofs
------

The power budget and the launch rules are proved in SymbiYosys on two small
builds, one group of four collars and two groups of two, with repair passes
in. The program check and the backfill choice are free values there, which
only adds behaviour. ``dv/formal/sched/README.rst`` lists the properties and
tasks. Every property, the facts that support the unbounded proofs included,
is also a concurrent assertion in ``cmb_sched_checker``.

.. list-table::
   :header-rows: 1

   * - properties
     - strength
     - make target
   * - launch rules and bookkeeping (one launch per cycle, free contexts,
       each memory once per START or re-test, enabled memories only, no
       launch while held or idle, DONE only when nothing is owed)
     - unbounded (abc pdr), and 24 cycles from reset (abc bmc3)
     - ``make formal``
   * - power budget (``a_budget``, ``a_launch_fits``) and the launcher's
       power account
     - 24 cycles from reset (abc bmc3), which covers a launch that waits for
       a batch end to fit the budget; the unbounded k-induction has no result
     - ``make formal``, ``make formal-full``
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
   * - ``prog_err``, ``budget_err``
     - one-cycle pulses in the cycle in which BUSY clears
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
The requirement is a ratio of at most 1.15.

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
     - 81,998
     - 81,920
     - 1.001
   * - 600
     - 33
     - 81,991
     - 81,920
     - 1.001
   * - 400
     - 33
     - 102,485
     - 90,112
     - 1.137
   * - 300
     - 67
     - 122,974
     - 120,149
     - 1.024
   * - 200
     - 45
     - 184,428
     - 180,224
     - 1.023
   * - 160
     - 66
     - 235,657
     - 225,280
     - 1.046
   * - 120
     - 65
     - 302,241
     - 300,373
     - 1.006
   * - 64
     - 102
     - 568,503
     - 563,200
     - 1.009
   * - 32
     - 122
     - 1,165,219
     - 1,126,400
     - 1.034
   * - 16
     - 144
     - 2,417,263
     - 2,252,800
     - 1.073
   * - 12
     - 168
     - 3,400,588
     - 3,003,733
     - 1.132
   * - 8
     - 144
     - 5,244,650
     - 4,505,600
     - 1.164

Budget 8 misses the target, and no schedule can meet it there. Nothing fits
beside a spad (weight 8), a cache or a buf (weight 6), so each of them runs
alone, and fifo and rf memories can only run in pairs. That gives a best
possible total of 5,242,880 cycles (ratio 1.164), and the measured schedule
is within 0.04% of it. The test ``sched_chip_marchc_b8`` keeps this case and
fails on it, because the target is not met.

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
     - 128, 16
   * - rand_d
     - 3 x 15
     - MATS+
     - 65535 to 8
     - 1.273 (8)
     - 16, 8

To tell a miss of the rule from a miss that no schedule can avoid, we
compute a proved lower bound with ``dv/unit/sched/best_bound.py``. At every
instant a schedule runs some set of memories that fits the budget, so the
time it spends in each set solves a linear program (cover every type's
memory-cycles with sets that fit, in the least total time). The script
solves that program's dual and checks the dual solution exactly over every
set, so the figure is a lower bound for any schedule. It leaves out the group
and context limits, which only makes it weaker. For example,
``dv/unit/sched/best_bound.py rand_d --prog 1 --budgets 16,8`` prints:

.. list-table::
   :header-rows: 1

   * - table
     - budget
     - best possible, at least
     - ratio to the bound
     - measured ratio
   * - rand_c
     - 16
     - 793,600
     - 1.182
     - 1.190
   * - rand_c
     - 128
     - 83,900
     - 1.000
     - 1.160
   * - rand_d
     - 16
     - 199,680
     - 1.191
     - 1.192
   * - rand_d
     - 8
     - 425,600
     - 1.270
     - 1.273

So rand_c at 16 and rand_d at 16 and 8 miss because the weights cannot fill
the budget, and the batch rule is within 1% of the best possible there.

At rand_c and budget 128 the miss is the rule's. ``dv/unit/sched/rule_model.py``
replays the batch rule as events (six cycles per launch, power back four
cycles after a batch ends) and gives 97,300 cycles there, the figure the
testbench measures. The same model with step 4 replaced by "launch the first
candidate in rank order that fits" gives 92,266 cycles (1.100), so a schedule
that meets the target exists, and the best possible lies between 83,900 and
92,266 cycles. Here is why the rule loses time. The 15 caches (weight 90)
run for 81,920 cycles and leave 38 of the budget free. Near their end the
top candidate does not fit and the shorter fifo and buf batches would run
past the earliest end, so the budget stays idle, and the last buf batches
start after the caches and end about 15,000 cycles later.

We did not change the rule, because the variant is worse on other tables,
although still within the target: rand_a at 128 goes from 1.047 to 1.101,
chip at 160 from 1.046 to 1.091 and rand_b at 64 from 1.078 to 1.106.
``dv/unit/sched/rule_model.py rand_c --budgets 128`` prints both rules for one
table.
