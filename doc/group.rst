Group sequencer
===============

A group holds up to 24 collars and one sequencer with four contexts. The
scheduler launches a batch (a set of collars of the group) on a free context,
and that context runs the selected program over the batch, one op per cycle.
Every collar follows exactly one context at a time. It takes that context's op
word and descriptors through a 4:1 mux in ``cmb_group``, selected by a register
written at launch, and registers them at its own input.

The modules are:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``cmb_group``
     - the sequencer, one collar per memory, the per-collar select, session and
       test-enable registers, the readback mux and the group fail flag
   * - ``cmb_group_seq``
     - four contexts, the program-port arbiter and the input registers for
       hold, abort and the collars' busy, test-mode and restore flags
   * - ``cmb_seq_context``
     - one context: the pass queue, the op issuer and the context state
   * - ``cmb_seq_walker``
     - the element walker of a context: fetch, loops, take-part and barrier,
       and the planned pass it offers to the queue
   * - ``cmb_seq_grant``
     - the grant wait of a context in INFIELD mode and its grant deadline
   * - ``cmb_seq_restore``
     - the ABORT of a transparent run in a context: the end of the current
       step, the decision from the collars' restore flags and the restore pass
   * - ``cmb_seq_pkg``
     - the planned pass (``pass_t``) and its field widths, shared by the
       context and its walker

Context states
--------------

.. list-table::
   :header-rows: 1

   * - state
     - what happens
     - leaves when
   * - IDLE
     - nothing; ``ctx_busy`` is low
     - ``launch`` names this context
   * - RUN
     - the walker fetches and plans passes, the issuer sends ops and
       descriptors
     - the END record reaches the head of the queue, or abort
   * - DRAIN
     - no issue; ``test_active`` is low, so the batch's ``test_en`` drops and
       the collars run their repair analysis once their last ops are done;
       we wait for every op to leave the batch's collars
     - four cycles after the last op, five after ``test_active`` fell, no
       collar of the batch busy or in test mode, and no element fetch
       outstanding

``ctx_busy`` rises in the cycle after ``launch``. In the cycle in which the
context goes back to IDLE, ``ctx_done`` pulses and ``ctx_busy`` is already
low. The scheduler may launch the context and its collars again from that
cycle on, because a launch overrides the release of a collar.

In the cycle in which ``ctx_done`` pulses, ``retest`` on the launch interface
marks the collars of that batch whose own ``retest`` is set, that is the
memories that took a soft repair and go back on the pending list. The group
registers ABORT, REPAIR_MODE and MAX_PASSES once and passes them to every
collar.

``test_active`` falls in the cycle after the last op leaves the context, so
that op still meets ``test_en`` high at the collar's input. The collar keeps
its macro in test mode until its own ops have completed, and it ends its
repair pass only then, so draining and releasing overlap and the analysis
sees every fail of the pass. The context does not report held once
``test_active`` has fallen. The settle counts assume two things of the
collar: its ``busy`` is high from the cycle after its input register takes an
op until that op has completed, and its test mode follows ``test_en`` within
two cycles once it is not busy.

Walking the program
-------------------

The walker follows the program in order from element 0. It has one fetch in
flight at a time and registers the element it gets back in the context. For
each element it works out the pass (element index, iteration, descriptor
fields, which types take part, the barrier) and pushes it into a three-slot
pass queue. The issuer works on the head slot, so while one pass issues, up to
two more are planned and the walker may already be fetching the element after
them. That is the "current and next element" of the plan, with room to spare.
A march pass in which no collar of the batch takes part and a delay of zero
cycles are dropped by the walker and never reach the queue.

The walker is a module of its own, ``cmb_seq_walker``, inside the context.
The context tells it of the launch, of its own state (idle or running), of an
abort and of room in the queue. The walker offers the planned pass
with ``push``, and it reports ``stopped`` from END or an abort until the next
START or launch, so that the drain can wait for a fetch still in flight.

Each dropped pass still costs the walker one fetch, about five cycles. On chip
depths this never shows at the pins. The shortest pass there is 256 cycles (rf
under a one-op element), a built-in program has at most 18 elements, and a loop
stops after its first empty iteration, so the walker has queued the next pass
that runs long before the head pass ends. For example, a fifo batch under
select 4 sits out elements 5 to 7, and element 8 is queued while element 4
(10,240 cycles) still issues. The small test types can still see a gap after
a short pass followed by a run of dropped ones.

The four contexts share the group's program port. A context asks with its
element index; the arbiter picks one request per grant in round-robin order
and holds ``req``, ``index`` and ``tag`` (the context number) in a register
until ``gnt``. A new request can be loaded in the grant cycle itself. The
response comes back tagged and in order, and the context whose tag it carries
registers the element. With the current program store a fetch takes five
cycles from the walker's request to the planned pass, when no other requester
is waiting.

Element 0 is fetched ahead. When START is accepted (the group's ``clear``),
every idle context asks for element 0 and keeps it. At launch the walker takes
the kept element as if it had just arrived, so the first pass is planned in
the cycle after the launch. A context launched before its own early fetch has
come back waits for that fetch instead of asking again. The scheduler's plan
has the store's port first, so the early fetches go out once the plan has read
the program, still well before the first launch.

Loops
~~~~~

When the walker meets a loop-begin element outside a loop it spends one extra
cycle setting the loop up. It keeps a copy of the element and its index, and
computes for every collar type of the group the type's own iteration count
(``cmb_pkg::loop_iterations``) and, for the batch, the largest of them. The
largest count comes from the widest type in the batch, because both count
modes grow with the width. After the loop-end element, the walker goes back
to the stored loop-begin element without a fetch, until the last iteration has
run. The elements after the first are fetched again in every iteration.

A loop also ends early when a whole iteration planned no march pass and no
delay. A type that sits out iteration i sits out every later one too, since
intra-word class and mask do not depend on the iteration, so the remaining
iterations would be empty. This keeps a batch of narrow types from walking the
idle iterations of a wide loop count.

Inside a loop the descriptor carries the loop's count mode and count, taken
from the loop-begin element, so that each collar can work out its own last
level. Outside a loop it carries the element's own fields and iteration 0.

Take-part and barrier
~~~~~~~~~~~~~~~~~~~~~

The planner works per collar type rather than per collar. At launch it notes
which types the batch contains. For a pass, a type takes part when all of
these hold:

- the type is in the batch;
- ``cmb_pkg::elem_takes_part`` accepts the element for the type;
- outside a loop, or the iteration is below the type's own count.

``elem_takes_part`` is the one rule that the collars, the contexts and the
scheduler's pass at START all call, so the three can never disagree. It takes
the element's intra-word class and class invert bit, whether any op has the
byte-mask flag, and the signature flag. A ROM type takes part exactly in the
signature elements. An SRAM type never takes part in a signature element, and
otherwise takes part when the class allows its organization and it has a
write mask or the element has no masked op. For example, under the built-in
ROM program (select 10) a batch of ra ROMs runs both elements at 48 steps
each. An SRAM memory takes part in no element of that program, so the
scheduler does not launch it at all. Under a user program that mixes the two
kinds of element, the walker drops the signature passes of an SRAM batch and
the other passes of a ROM batch, at no issue cycle. The pair field is not an
input of the rule, so under the inter-port program (select 11) every SRAM type
takes part in all 18 elements, single-port types included, and no ROM is
launched.

The take-part flags are registered with the element, so the decisions of the
planning cycle (keep or drop, push, loop again) start from flops. For a
fetched element we compute them from the response as it is registered. The
loop-count condition comes from a per-type flag registered a cycle before,
which is safe because ``in_loop`` and the iteration settle at least two cycles
before a response can arrive. The loop set-up cycle adds the count check of
iteration 0, and when the walker goes back to the loop-begin element it
computes the flags of the next iteration in the same cycle. None of this adds
a cycle to the walk. The signature flag is one more input to the same per-type
flags, so the issuer and its pop path see no new logic.

The barrier is the depth of the deepest type that takes part. Because the
depths are constants, the "deeper than" relation between types is fixed at
elaboration, and the barrier is a one-hot select of a constant, not a
comparator tree. For example, a batch of ta (64 words), tb (40) and td (16)
under an element of class 2 (adjacent types only) gives the types tb and td,
so the barrier is 40 steps. Collar ta sees the ops but sits the pass out, and
td goes idle after its 16 steps.

Issuing ops
-----------

The head slot of a march pass is issued with three counters: step (up to the
barrier minus one), op index (up to the op count minus one) and repeat (up to
the hammer count minus one, for ops with the hammer flag). Each cycle the
issuer sends the op at the current index, with ``first`` on the first op of
the pass and ``last`` on the last op of each step. When the last op of the
last step goes out the slot is popped, and the next slot's first op can go out
in the next cycle. A retention delay at the head counts ``delay_count``
units of ``2^delay_shift`` cycles and is then popped, so the gap between the
ops on either side is exactly the delay.

Queue and pop timing
~~~~~~~~~~~~~~~~~~~~

The pop decides in one cycle whether the head pass ends, so it has to be
close to a flop. The issuer therefore keeps the end of each counter in a
register of its own instead of comparing in the pop cycle:

.. list-table::
   :header-rows: 1

   * - flag
     - equals
   * - ``last_op``
     - op index equal to the head's ``op_last``
   * - ``last_repeat``
     - current op without the hammer flag, or repeat equal to ``repeat_last``
   * - ``last_step``
     - step equal to ``step_last``
   * - ``last_unit``, ``last_tick``
     - delay units and ticks equal to ``delay_last`` and ``tick_last``

Each flag is worked out a cycle ahead from the head and the counter's next
value. A head that is loaded starts from zero counts, so its flags are the
compares of its own limits with zero. The pop is then the AND of ``issue``
and three flags, or of the delay condition and two flags.

The queue is a head register (slot 0) with a pair of slots behind it.
``behind_first`` names the older of the pair. A pop loads the head from the
older slot, or from the walker's plan when the pair is empty, and flips
``behind_first`` when it took a slot. A push writes the plan into the first
free slot behind the head, or into the head when the queue is empty. The pop
thus drives only the head's load enable, the valid and described bits and the
flags. The slots behind the head take a plan on push alone. When a pop empties
the queue in the cycle of a push, the plan goes to the head and is also
written into a slot behind it that stays invalid. The walker's ``room`` comes
from a registered full flag.

On group 7 alone (``make synth-unit UNIT=cmb_group PARAMS=GROUP=7
SYN_UNIT_SDC=syn/group.sdc SYN_LIST=rtl/chip.f``) the worst of the four
contexts went from 261.3 ps to 659.1 ps. On a context alone (``make synth-unit
SYN_LIST=rtl/chip.f UNIT=cmb_seq_context PARAMS=GROUP=7``) it went from
-97.0 ps to 312.6 ps. There every port has 30% of the period outside, so the
worst path starts at ``abort_req`` and runs through ``issue`` and the pop to
the head's load enable. syn/README.rst gives the endpoints.

Descriptors
~~~~~~~~~~~

Each march pass gets one descriptor. It carries the element's signature flag
beside the other element fields, so that a collar can make its own take-part
decision. It also carries the element's pair relation and pair source
(``pair`` and ``pair_src``, element bits 60:58 and 62:61) exactly as the
element holds them. The sequencer does nothing else with them: a two-port
collar issues its paired reads from them beside the writes of the op stream
(doc/collar.rst), and every other collar ignores them. A paired element
therefore has the same take-part rule, the same barrier and the same op count
as the element with ``pair`` off, and its paired reads cost no issue cycle.
A delay element gets no descriptor, so its pair bits never leave the context.
A descriptor may only go out after the
first op of the pass before it, and the pass's own first op may only go out
two or more cycles after its descriptor. The issuer sends the descriptor of
the oldest queued march pass that has none as soon as the earlier pass has
started, so in a pass of three or more cycles the next descriptor is always
in place in time. A shorter pass would leave a gap before the next one
rather than break the rule; with the depths in the type table no pass is
shorter than 16 cycles.

The example below is a pass P of two steps with the ops r0 and w1, followed
by a pass Q of one op per step. The columns show the context's output
registers.

.. list-table::
   :header-rows: 1

   * - cycle
     - desc_valid
     - desc
     - op valid
     - first
     - last
     - op_index
   * - 0
     - 1
     - P
     - 0
     -
     -
     -
   * - 1
     - 0
     -
     - 0
     -
     -
     -
   * - 2
     - 0
     -
     - 1
     - 1
     - 0
     - 0
   * - 3
     - 1
     - Q
     - 1
     - 0
     - 1
     - 1
   * - 4
     - 0
     -
     - 1
     - 0
     - 0
     - 0
   * - 5
     - 0
     -
     - 1
     - 0
     - 1
     - 1
   * - 6
     - 0
     -
     - 1
     - 1
     - 1
     - 0

Gaps between passes
~~~~~~~~~~~~~~~~~~~

Passes that no collar takes part in cost no issue cycle, because the walker
drops them. The walker still needs about five cycles to fetch and look at each
such element. The queue covers this as long as the passes planned ahead last
longer than the run of dropped elements takes to walk. With the test types'
short depths a run of more than four dropped elements right after a single
16-to-32-cycle pass does open a gap (measured at 3 cycles for six dropped
elements after a 32-cycle pass). With the chip's depths (256 words and more)
the queue always covers the walk.

Hold and abort
--------------

``hold`` is registered on its way in, and the context stops issuing at the
next op boundary, so from the second cycle after ``hold`` rises no op leaves
the context. The op counters do not
move while the context holds, so no op is split, dropped or repeated, and the
hammer repeats of an op resume where they stopped. A retention delay keeps
counting under hold, and the context holds at the first op after it.
Descriptors may still go out during a hold.

``cmb_group`` holds a context on the OR of three sources. The scheduler's hold
(PAUSE and ABORT) and the diagnosis log's hold (LOG_FULL, registered once in
the group) go to all four contexts. The threshold flag of a collar's fail
queue (see doc/diag.rst) goes only to the context that the collar follows,
that is the context selected at its launch while the collar is a member of
that batch. A context whose own collars keep their queues low goes on
issuing while another context of the group holds, because its ops cannot add
to the full queue. For example, with batch A (ta, tb) on context 0 and batch
B (tc) on context 1, a threshold of tb holds context 0 alone, and context 1
holds only once tc's own queue rises past its threshold.

A context counts as held when it is idle, or when hold is high, four cycles
have passed since its last op and the head of its queue is a march pass, so
that it is stopped in front of an op. A context whose head is a retention
delay is not held, because the delay is still counting, and neither is one
whose queue is empty, because the walker may still plan a delay there. For
example, a PAUSE written while every context counts a delay of 20,000 cycles
leaves ``held`` low until the last of those delays has run out and its
context has reached the pass after it. ``held`` is the registered AND of this
over the four contexts, with no collar of the group busy, and it goes to the
scheduler for PAUSED.

The group also forms ``stopped`` in the same way, but there a context under
hold counts once four cycles have passed since its last op, whatever is at
the head of its queue. A context that counts a delay under hold cannot issue
before the hold drops, so no new fail can come from it. The diagnosis log
uses ``stopped`` for LOG_STATUS.DRAINED, and the host can therefore write
CONTINUE while a delay is still counting.

``abort`` stops issue in the same way and also stops the walker; a fetch
already granted is allowed to return. The context then drains and releases
its collars as at END and pulses ``ctx_done``. An abort while the context is
idle has no effect.

Transparent runs
----------------

The group registers TRANSPARENT, INFIELD and GRANT_TIMEOUT from the launch
interface once, like REPAIR_MODE, and passes them to the contexts and, on
``cmb_op_if``, to every collar. In a transparent run the walker calls
``elem_takes_part`` with the transparent argument, so the signature elements
also run on the transparent-capable SRAMs, and it adds three fields to each
planned pass: whether the element has a write among its first ``op count``
ops (never in a signature element), the index of its first write, and the
source of its last write. Every op word carries ``lead`` on the first issue
at each address (op 0, its first repeat), in every mode.

Write gap
~~~~~~~~~

At launch the walker takes the batch's gap G as the largest ``write_gap`` of
its types, and 0 outside transparent mode, so an ordinary run sees no change.
When the issuer moves on to an element's first write op at a step, it loads a
down-counter with G and does not issue while it is non-zero. The counter
counts every idle cycle, held ones included, so the gap is exactly G without a
hold and at least G under one. The block is a flop of its own in the issue
decision, set a cycle ahead like the end flags.

The example shows a tf word (G = 2) under (rD, w¬D, r¬D), with the context's
output registers.

.. list-table::
   :header-rows: 1

   * - cycle
     - op valid
     - lead
     - write
     - src
     - last
   * - 0
     - 1
     - 1
     - 0
     - D
     - 0
   * - 1
     - 0
     -
     -
     -
     -
   * - 2
     - 0
     -
     -
     -
     -
   * - 3
     - 1
     - 0
     - 1
     - ¬D
     - 0
   * - 4
     - 1
     - 0
     - 0
     - ¬D
     - 1
   * - 5
     - 1
     - 1
     - 0
     - D
     - 0

Grant wait
~~~~~~~~~~

In INFIELD mode ``cmb_seq_grant`` keeps the first op of the batch back. The
collars' ``grant_wait`` flags reach the context through the sequencer's input
register, and the context ORs those of its batch. A collar is expected to
raise ``grant_wait`` no later than the cycle after it first sees ``test_en``,
so the context reads the OR only from the fifth cycle after its start on. The
wait ends when no collar of the batch waits. ``grant_expire`` is a register
that rises T cycles after the context's start cycle, where T is GRANT_TIMEOUT
and 0 counts as 1, and stays high until the context is done. The group
routes it to the collars that follow the context, and their own timeout
follows from it. When the wait ends after the deadline and no collar of the
batch has taken its macro, every collar timed out, so the context drains and
reports done without an op. Outside INFIELD mode the gate is open from the
start, as before.

ABORT and restore
~~~~~~~~~~~~~~~~~

In a transparent run ``cmb_group_seq`` clears every hold of the contexts (the
scheduler's, the log's and the thresholds) while ABORT is high, and gives the
contexts a restore request instead of the abort, both through its input
registers. The request reaches ``cmb_seq_restore`` one cycle later than an
ordinary abort reaches the issuer, so the op issued in the first cycle of the
request still goes out. From then on the context issues only while it is
inside a step of a started pass with a write, so it finishes that step and
then stops at a step boundary. In any other pass, in a delay or between
passes it stops at once.

The context does not follow the patterns of the words. Each transparent-capable
collar keeps its own (see doc/collar.rst) and reports ``restore_need``, a
register that is high while any of its words is left under a pattern other
than solid D. ``cmb_group_seq`` registers the flags with the busy flags, and
the context ORs those of its batch. Once it has stopped, the context waits
until its last op has settled in the collars (the same four quiet cycles that
the drain uses) and then decides:

.. list-table::
   :header-rows: 1

   * - stopped
     - restore pass
   * - before the batch's first op
     - none
   * - at step p of a pass with a write
     - in the pass's order, with the reads of steps 0 to p - 1 marked
       ``written``
   * - after the last step of such a pass
     - in the pass's order, no read marked
   * - elsewhere
     - in up order, no read marked

In every case the restore pass runs only when the OR of the batch's flags is
high, and otherwise the context stops at once. Four quiet cycles are enough
because the op word reaches the collar's op register in two cycles, the
collar's pattern registers in the third and its flag in the fourth, and
``cmb_group_seq`` adds its input register. The restore pass therefore starts
a few cycles later than it did when the context kept a polarity of its own,
with the same ops.

The restore pass is a planned pass of two ops per step, a read and a write of
D, over the depth of the batch, with the write gap before the write. Its
descriptor carries ``restore`` set and ``signature`` clear and the other
fields of the last pass that issued, so a collar reloads the same background
set and index at its start. A collar takes part in it when its own flag is
set, whatever the element's class or iteration. The context empties the queue
in the cycle it decides, loads the restore pass as its head in the next, and
paces its descriptor as for any pass. Both ops carry source D. The op word's
``written`` bit is set on the reads of the steps below p, and each collar
picks the pattern of its read from it: the pass's last write pattern where
the bit is set and the collar has written in the aborted pass, its resting
pattern otherwise. When the restore pass pops, or when no restore is needed,
the context stops and drains as after an ordinary abort.

For example, take select 14 on a tg batch with an ABORT during step 9 of the
loop's iteration 2. The context finishes step 9, so p = 10, waits for the
flags and sends the restore pass up(rD, wD) with ``written`` set on the reads
of steps 0 to 9. The collars read those words under pattern 3 of set 4 and
the others under pattern 2, their resting pattern, and write c everywhere.

Reset
-----

The sequencer takes its reset through one register in ``cmb_group``, so the
group's reset port drives a single flop. The sequencer therefore enters and
leaves reset one cycle after the collars and the rest of the group. This
cannot be seen outside the group. While reset is asserted the collars, the
scheduler and the program store are in reset themselves, so an op or request
that the sequencer sends in its extra cycle is not taken, and after reset no
launch can come before the power-up repair load has ended, because START is
refused until then.

Every control register of a context is reset, and the pass queue's slots,
which are read only under their valid flags, are not. From reset until its
first launch a context holds this state:

.. list-table::
   :header-rows: 1

   * - part
     - state until the first launch
   * - context
     - IDLE, ``ctx_busy`` and ``ctx_done`` low, ``test_active`` low, no batch,
       no abort seen, counts as held
   * - outputs
     - op word and descriptor all zero, ``desc_valid`` low
   * - walker
     - outside any loop, iteration 0, no collar type present
   * - pass queue
     - empty, with nothing described
   * - issuer
     - step, op index, repeat and delay counters at 0, no pass started, and
       no descriptor allowed

The walker itself is not idle over this whole time. It stays stopped until
the first START, then fetches element 0 and keeps it for the launch (see
"Walking the program"). The launch sets the descriptor flag before the
context can read it, so a wrong reset value there could not be seen at the
ports. The bound checker holds the context to the table above instead.

Group outputs
-------------

.. list-table::
   :header-rows: 1

   * - signal
     - timing
   * - ``ctx_busy[k]``
     - high from the cycle after ``launch`` until the ``ctx_done[k]`` pulse
   * - ``held``, ``stopped``
     - registered, see above; high after reset
   * - ``any_fail``
     - OR of the collars' fail flags, one register
   * - ``op_bus[c].clear``
     - a one-cycle pulse in the cycle after ``test_start``
   * - ``op_bus[c].test_en``
     - high from the second cycle after ``launch`` until RELEASE
   * - ``readback.rsp_valid``
     - two cycles after ``readback.req``, with the result of the collar that
       the request named; a collar number beyond the group reads as 0
   * - ``launch.grant_events``
     - the number of collars that pulsed ``grant_event`` in a cycle, one
       register
   * - ``op_bus[c].grant_expire``
     - the deadline of the context that collar c follows, while it is a member
       of that context's batch
   * - ``mem_req[c]``
     - the collar's request (see "Request and grant" in doc/interface.rst);
       ``mem_grant[c]`` goes to the collar unregistered

Repair chain
------------

The group places one chain segment (``cmb_chain_seg``) beside each collar
whose type has spares and links them from the last such collar to the first,
which drives ``so`` of the group's ``cmb_chain_if``. Shift, capture, update and
``si`` are registered once at the group's input, because the chain crosses
the floorplan. A group without repairable collars passes ``si`` straight to
``so``. doc/fuse.rst gives the segment format and the timing.

Verification
------------

The bound checker ``cmb_group_checker`` watches the program port handshake,
launches (free context, no collar shared with a running batch), the busy and
done timing, the descriptor rule, the ``first`` and ``last`` marks, the step
count of every pass against a barrier that the checker computes on its own
from the descriptor and the type table (through ``elem_takes_part``), equal
step lengths within a pass, one op per cycle inside a pass unless held or
aborted, no op while held, and only plain reads in a signature pass. The
number of ops per step (with hammer repeats) is not known to the checker and
is checked by the top-level tests against the reference model.

A second checker, ``cmb_seq_context_checker``, is bound inside each context.
It checks that a busy context whose head is a retention delay never reports
held, and that the context keeps the reset state in the table above from the
first cycle after reset up to and including the cycle of its first launch. It
also keeps the pair fields of every element that reaches the context, by
element index, and checks that each descriptor carries those of its own
element. It holds the registered end flags to the compares
that they stand for whenever the head is valid, and it checks that the queue
fills from the head through the older slot to the younger and that no empty
slot is marked described.

A third, ``cmb_group_hold_checker``, is bound to ``cmb_group``. While one
context holds on its own queue threshold, it checks that every other context
whose own hold sources are low issues an op in every cycle of its pass
(``top_one_context_hold``).

A fourth, ``cmb_group_signature_checker``, is also bound to ``cmb_group``. It
checks at the macro pins that an SRAM collar issues no read or write for an op
of a signature pass, two cycles after the op word reaches it (its op register
and its macro input register), and that a ROM collar never drives a write. In
a transparent run a transparent-capable SRAM is exempt, because it reads its
content there.

In transparent runs ``cmb_group_checker`` replaces its bubble rule with these:
exactly G idle cycles before the first write of each step, at least G under a
hold, and no other bubble inside a pass. It also checks that no op goes out
while a collar of the batch waits for its grant, that a restore pass never
stops except in its gap whatever the holds, and that its ops follow the rule
above: a read with ``written`` exactly below the stop step, then a write of
D. A restore pass runs only when a collar of the batch has its flag set, and
every transparent batch ends with no flag set. ``cmb_seq_context_checker`` holds the lead flag to
the op index and repeat count. The directed unit test ``group_seq_transparent``
(dv/unit/group) runs ``cmb_group_seq`` with a program store and collar models:
an ordinary run, transparent March C- with verify reads on tf (G = 2) and th
(G = 4), a grant after six cycles, no grant with GRANT_TIMEOUT 0 and 25, and
ABORT in a signature pass, at 16 points across the writing elements (some
under PAUSE) and in a retention delay. It also runs select 14's uCFst loop on
tf (five iterations) whole and with 12 ABORTs spread over the iterations, the
same loop on th (which sits it out), and a program of P sources and fixed
levels of sets 4 and 6 with 10 ABORTs. Its own monitor keeps the pattern
(set, level, inverse) of every word, checks that every read of a march pass
names its word's pattern, that a restore read carries ``written`` exactly when
its word was written in the aborted pass, and that every word ends at solid D.
Its collar models raise their restore flag from these words, with the delay
of a real collar.
