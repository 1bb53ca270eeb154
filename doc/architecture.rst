Camelback-TM architecture
=========================

Camelback-TM is built as nine units on one 320 MHz clock with one synchronous
reset. A descriptor is linked into its queue's list in the descriptor store.
The queue state table and its calculators form one entry per queue, with the
eligible time, due date and products of the queue's head packet. The entry
waits in the timing wheel until its eligible time is within the release lead,
passes the group limiter and joins the heap of its class in the scheduler.
Dispatch picks the best root, pops the descriptor, stamps the command, and
returns the departure time to the queue state table, which forms the queue's
next entry. The behaviour at the ports and registers is specified in
``doc/interface.rst``. These notes describe the RTL in ``rtl/`` for the
default build. Cycle counts are taken from the RTL for the unobstructed
case. Measured figures come from ``make test``, and the targets still missed
are listed in ``doc/known_issues.rst``.

::

    s_axis_enq   m_axis_rej                          s_axil_*, irq
        |            ^                                     |
        v            |                                     v
  +-------------------+   act   +-----------------+   +------------+
  | desc_store        |-------->| qstate          |   | regs       |
  +-------------------+         |                 |   +------------+
        ^                  fb   |                 |    cfg to all units
        |     +---------------->|                 |   +------------+
        |     |                 |                 |<->| calc x2    |
        |     |                 +-----------------+   +------------+
        |     |             to_wheel |     | to_group
        |     |                      v     |          +------------+
        |     |              +-----------+ |          | wire       |
        |     |              | wheel     | |          +------------+
        |     |              +-----------+ |   tm to all | ^ wire_link
        |     |             released |     v             v |
        |     |              +-----------------+  grp  +------------+
        | pop |              | group           |<----->| dispatch   |--> m_axis_disp,
        |     |              +-----------------+       |            |    dep_*
        |     |             to_sched |                 |            |
        |     |                      v        picked   |            |
        |     |              +-----------------+------>|            |
        |     |              | sched           |       |            |
        |     |              +-----------------+       +------------+
        |     |                                          |   |
        +-----|------------------------------------------+   |
              +----------------------------------------------+

Units
-----

=====================  =====================================================  ==================================================
Unit                   Modules                                                Holds
=====================  =====================================================  ==================================================
Register block         ``cbtm_regs``, ``_shadow``, ``_contract``, ``_mult``,  AXI4-Lite slave, global registers, shadow configuration, commit checks, derived τ and *L*, interrupt, per-queue counters
                       ``_counters``, ``_counter_bank``
Descriptor store       ``cbtm_desc_store``, ``cbtm_desc_free``                descriptor data and links, per-queue lists, free list, depth and shared limits, rejects
Queue state table      ``cbtm_qstate``, ``_activate``, ``_route``,            per-queue times and active contract (two copies), entry-out, arrival-mark and commit-pending flags, write-path arbiter, scrubber, entry routing
                       ``_entry_fifo``, ``_scrub``, ``_issue``
Calculator             ``cbtm_calc``, ``cbtm_calc_mult``                      the queue recurrence, contract switch, scrub clamp and entry formation, two instances
Timing wheel           ``cbtm_wheel``, ``_scan``, ``_coarse``, ``_drain``,    three levels of 4,096 slots (2,048 in the reduced build), payload RAM, released-list FIFO
                       ``_list_fifo``
Group limiter          ``cbtm_group``, ``_mult``, ``_admit``, ``_return``,    group state and contracts, pick-time lookup, admission with the entry merge, parked lists, class charges, group timers, return pipeline, scheduler insert port, pending commits, status and scrub
                       ``_park``, ``_charge``, ``_project``, ``_timer``,
                       ``_commit``, ``_insert``, ``_scrub``
Scheduler              ``cbtm_sched``, ``cbtm_sched_heap``                    one heap per class, strict priority select, entry payload
Wire-time unit         ``cbtm_wire``                                          ``now``, pause and stop masks, projected wire end, pick gate
Dispatch               ``cbtm_dispatch``, ``_command``, ``_feedback``,        picks, pop, waiting commands, stamp loop with the group recurrence, command output, feedback and its hold
                       ``_stamp``
=====================  =====================================================  ==================================================

Shared primitives are the RAM wrappers (mapped to macros under
``SYNTHESIS``), ``cbtm_fifo`` and ``cbtm_skid``. Assertions sit in bound
checker modules in ``rtl/chk/``.

What passes between units
-------------------------

Every unit-to-unit connection is an interface in ``rtl/if/`` with modports.
The top level (``cbtm_top``) has flat ports and wires them to
``cbtm_axis_if`` and ``cbtm_axil_if`` instances.

=======================  =========================================================  ===================================  ====================
Interface                Instances (from → to)                                      Handshake                            Content
=======================  =========================================================  ===================================  ====================
``cbtm_cfg_if``          ``cfg``: regs → every unit                                 commits valid/ready, rest broadcast  ``global_cfg_t``, ``sys_ready``, queue, group and descriptor commits, queue status request, init-done flags, ``desc_in_use``, reject and late events
``cbtm_time_if``         ``tm``: wire → every unit                                  broadcast                            ``now``, ``class_paused``, ``stop``
``cbtm_act_if``          ``act``: desc_store → qstate                               valid/ready                          ``act_t`` (queue, length, arrival time)
``cbtm_pop_if``          ``pop``: dispatch → desc_store                             request valid/ready, response fixed  request queue, then ``pop_rsp_t`` two cycles later with no backpressure
``cbtm_calc_if``         ``calc``, ``calc_activate``                                fixed latency, no stall              ``calc_op_t`` in, ``calc_res_t`` out ``CALC_LATENCY`` (6) cycles later
``cbtm_feedback_if``     ``fb``: dispatch → qstate                                  valid, credit returned               ``feedback_t``, ``release_credit`` one cycle after each FIFO read
``cbtm_count_if``        ``cnt``: dispatch, qstate, desc_store → regs               events, drop valid/ready             departures with wire length, late departures, drops, for the per-queue counters
``cbtm_entry_if``        ``to_wheel``, ``to_group``, ``released``                   valid/ready                          ``entry_t``
``cbtm_sched_entry_if``  ``to_sched``: group → sched, ``picked``: sched → dispatch  valid/ready                          ``sched_entry_t`` (entry, tie stamp, group charge, carried descriptor)
``cbtm_return_if``       ``returned``: dispatch → group                             valid/ready                          ``return_t``: a paused pick for its heap, or a bounce for the head of its parked list with the exact *E_g*
``cbtm_group_if``        ``grp``: dispatch ↔ group                                  fixed latency                        pick-time lookup answered three cycles later with the pending flag, group state write-back with the class and charge of the departure
``cbtm_wire_if``         ``wire_link``: dispatch ↔ wire                             none                                 ``pick_allowed``, wire reserve at each pick, launch time and length at each handshake
=======================  =========================================================  ===================================  ====================

The payload types are in ``rtl/cbtm_pkg.sv``:

- ``entry_t`` (251 bits) is a queue's entry from formation to pick: queue,
  class, group, queue contract generation, wire length, *E*, *D* and the
  queue products *P_s* = *w* · *I_s* and *P_p* = *w* · *I_p*. Group products
  are not carried. They are formed from the group's active contract at the
  pick.
- ``feedback_t`` carries the departure *a* with the departed entry's *E*,
  products and generation, plus ``last`` and ``next_len`` from the pop.
- ``calc_op_t`` is one calculator operation (``CALC_ACTIVATE``,
  ``CALC_FEEDBACK``, ``CALC_COMMIT``, ``CALC_SCRUB``) with the stored
  ``queue_times_t`` (*S*, *E*\ :sub:`st`, δ\ :sub:`st`), the contract before
  the op and, for a switch, the contract after it. ``calc_res_t`` returns the
  times to write back, an optional entry and the late flag.
- ``queue_commit_t`` and ``group_commit_t`` carry a committed shadow with
  its ``contract_derived_t`` (τ and *L*), computed once in the register block.

Unit pipelines
--------------

Register block
~~~~~~~~~~~~~~

One AXI4-Lite request is served at a time, and reads and writes alternate
when both wait. Shadow configuration sits in two RAMs (queue and group), and a
field write is a read-merge-write. A commit reads the whole shadow, checks it,
and computes τ = ⌊\ *B* · *I_s*\ ⌋ and *L* = ⌈591,104 · *I_s*\ ⌉ with two
shift-add multipliers that retire one bit per cycle (25 cycles). Serial
multipliers are enough because commits are rare and carry no throughput
figure. An accepted queue commit is handed to the descriptor store
(enable and limit) and the queue state table, a group commit to the group
limiter, and the write response returns once every hand-off is taken. The
group limiter records a group commit at once, so its hand-off waits only
while the limiter's init sweep runs or for a cycle or two, and nothing in the
register block waits for dispatch. Sticky interrupt bits are set from the
late, reject and refused-commit events.

``QUEUE_STATUS`` and ``GROUP_STATUS`` are read through the status ports of
the queue state table and the group limiter. The read raises a one-cycle
request for the queue in ``QUEUE_SELECT`` or the group in ``GROUP_SELECT``,
and the read data is sent in the cycle after the answer comes back. Only one
request is open at a time, because the engine serves one AXI4-Lite request
at a time. A write to either register is answered OKAY and changes nothing.

The per-queue counters (``cbtm_regs_counters``) sit in three banks, one per
counter (``cbtm_regs_counter_bank``): bytes (64 bits), drops and late
departures (32 bits each). Each bank runs two lanes side by side. The event
lane counts one event per cycle with a read-modify-write of the count RAM.
The access lane serves a register read or clear from a second copy of that
RAM, which takes every write of the first. Departure and late events are
registered on entry, because ``dep_valid`` follows ``m_axis_disp_tready``.
Drops arrive over valid/ready from the descriptor store and go straight into
stage 0.

=====  ==========================================================  ============================================================
Stage  Event lane                                                  Access lane
=====  ==========================================================  ============================================================
0      the event reads the count RAM and the clear epoch           the access reads the count copy and the epoch copy
1      word returns, replaced by the write of this edge if it hit  the same forwarding, registered
       the same queue, registered
2      replaced by the write of the event ahead if it hit the      the same forwarding, a read returns the count, a clear writes
       same queue, add the amount, write both count RAMs           both epoch RAMs
=====  ==========================================================  ============================================================

Every count word carries an epoch bit, and every queue has a clear epoch in
two small RAMs (one per lane). A word counts only while its epoch equals the
queue's clear epoch, otherwise it reads as zero and the next event starts from
zero. An event writes the clear epoch it read into the word. A clear writes
the inverted epoch of the word as it stands (with the same forwarding as a
read), so it never needs the count RAMs' write port, and a second clear with
no event in between leaves the epoch where it is. Events always own the event
lane and accesses the access lane, so no access waits for an event and no
event waits for an access. ``drop_ready`` is low only during the counter
sweep. The counter sweep clears the count and epoch RAMs in ``NUM_QUEUES``
cycles beside the shadow sweep, and the AXI4-Lite channels stay closed until
both end.

We did not buffer events in a FIFO that gives way to an access, because no
short FIFO can be shown not to overflow. The lookahead gate lets departures
come in every cycle until the wire end has run Λ ahead of ``now``, and each
64-byte departure moves it ahead by 5,376 − 5,000 = 376 ticks. At the reset
Λ that is about 640 cycles, and at the largest Λ (2^32 ticks) about 11.4
million. Drops come from the enqueue stream at up to one per cycle for as
long as rejects last. Accesses come back to back, one about every seven
cycles, so a FIFO would have to hold one event per access over such a
stretch. The second read port is the cost instead: the count RAMs are held
twice (see RAMs below).

The bound therefore holds whatever the traffic and the access rate. An access
starts in the cycle in which the engine takes its request, enters the access
lane a cycle later, and its result or clear is done three cycles after that.
The engine sends the response in the second cycle after. Counted from the
address handshake (for a clear, the later of the two write handshakes), the
response is valid 7 cycles later when the engine is idle, which
``make test-regs`` measures with a departure, a late event and a drop in
every cycle and accesses back to back. The specification allows 16. The
checker asserts that no access stays open for more than five cycles.
``COUNTER_BYTES_LO`` returns the low word of the read and keeps the high word
in a flop for ``COUNTER_BYTES_HI``.

A departure enters stage 0 two cycles after its handshake and a drop two
cycles after its enqueue handshake, since the drop FIFO is never held after
the sweep. A late event enters one cycle after the queue state table reports
it, which is 11 cycles after the handshake when nothing waits. A read cuts
between the events that entered stage 0 before its access lane did, which it
includes, and the rest. Address handshake at cycle *T*, the access lane
starts at *T* + 2, so every departure and drop with its port event before
*T* is included. A clear clears every event that entered stage 0 before its
access lane and counts every event that enters after its epoch write, two
cycles later. An event in between is cleared or counted as a whole. The cut
of a clear therefore lies within a few cycles of its later write handshake,
inside the specification's margin of 64 cycles for bytes and drops. Late
departures are cut where the queue state table reports them, which has no
bound from the handshake: a feedback waits in the queue state table's
feedback FIFO behind commits, status reads and urgent scrubs, and one that
forms an entry also waits for room in the route FIFOs, which drain only as
fast as the wheel and the group limiter take entries.

Descriptor store
~~~~~~~~~~~~~~~~

The per-queue list state is split into an enqueue side (enable, limit,
enqueue count, tail, previous tail, first) and a dequeue side (head, head
valid, pop count).
Each pipeline reads its own side plus a mirror of the fields it needs from the
other side, so every RAM has one reader.

=========  ==========================================================================
Stage      Enqueue
=========  ==========================================================================
0          handshake (or a descriptor commit, which takes the slot), read enqueue side and dequeue-count mirror, capture ``now`` + ``ARRIVAL_OFFSET`` as *A*
1          forward last cycle's writes, depth = enqueue count − pop count, checks in spec order, allocate, write data RAM, old tail's link and, at a depth of two or more, the previous tail's second link, update enqueue side and mirror, push activation (queue was empty) or reject, and a drop for a reject of a queue in range
=========  ==========================================================================

=========  ==========================================================================
Stage      Pop
=========  ==========================================================================
0          request, read dequeue side and enqueue mirror
1          choose head (or ``first`` when the list was empty at the last pop), read data and link RAMs, free the descriptor, write the pop-count mirror
2          response (handle, length, ``last``, next length), write the new head from the link word
=========  ==========================================================================

Descriptor counts run modulo 2\ :sup:`17`, so depth is a subtraction and the
empty test needs no separate flag. The free list hands out never-used
descriptors from a counter first, then recycled ones from a RAM FIFO behind a
two-entry prefetch buffer, so the RAM needs no init.

``ARRIVAL_OFFSET`` is 95,000 ticks (19 cycles), the unobstructed latency from
the enqueue handshake to the presentation of the command, and the sum wraps
modulo 2\ :sup:`48`.

Rejects, activations and drops leave through three FIFOs of four entries. An
enqueue is accepted only while each of them has two free slots, one for the
descriptor in stage 1 and one for the new one. The drop FIFO has its own
handshake with the counters, so a stalled reject stream does not hold drops
back, and a held drop does not hold a reject. The counters take a drop in
every cycle after their sweep, so a good descriptor never waits for a drop.

A descriptor is in use from its enqueue to its departure. The pop frees its
number to the free list at the pick, but the descriptor keeps counting toward
its queue's depth limit, ``SHARED_LIMIT`` and ``DESC_IN_USE`` until dispatch
reports the departure (``cnt.dep_valid``, one cycle after the handshake).
This holds a pick that a pause or a group check sends back, which keeps its
popped descriptor while it waits. Each queue counts its departures modulo
2\ :sup:`17` in a retire RAM, incremented in the cycle after the report, and a
retire mirror written in lockstep serves the enqueue pipeline. The depth
checked against the limit is the enqueue count less the retire count, while
the empty test for activations and linking keeps using the pop count. The
enqueue's stage 1 takes a departure being counted in the same cycle as a
borrow and the one counted a cycle earlier from a register, so an enqueue
handshaken in the cycle of the report, or later, sees the descriptor gone, and
one handshaken earlier still counts it. ``DESC_IN_USE`` falls at the report
in the same way. The free list can hand out a popped number while its
descriptor still counts, so the shared check stays the stricter of the two.

Queue state table and calculators
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table keeps one 354-bit state word per queue (times with the full flag,
active contract, class, group, generation) in two RAM copies that are always
written together. Copy 1 is read by the write path, copy 2 by activations.
The entry-out, arrival-mark and commit-pending flags are flops. The arrival-mark and
commit-pending RAMs are used only while their flag is set, so they need no
init.

Activations have a lane of their own with a second calculator instance
(``u_calc_activate``), so they never wait for the write path. We added the
second instance because a packet that finds its queue empty would otherwise
cost two calculator slots, an activation and a feedback.

``act.ready`` is a flop. It is high while the park (``cbtm_qstate_activate``,
ten entries in flops) has a free slot, so the flag lookups and hazard compares
never reach the port. An activation is decided in its handshake cycle when
nothing older is parked and free. It marks the queue if an entry is out, and
otherwise takes the lane if route credit allows. It waits in the park instead
when a feedback or commit of its queue is in flight or granted in the same
cycle, when a scrub of its queue is in flight, or when it lacks credit. The
oldest parked activation that is no longer held goes first, and later
activations of other queues pass a held one. Each park slot keeps a copy of
its queue's entry-out flag, which only a write-back can clear while it waits.
The park has ten slots, one for each write-path op that can hold an
activation plus one.

=====  ===================================================================================
Cycle  Activation lane
=====  ===================================================================================
0      handshake and take (queue idle, not held, credit available), read copy 2, set entry-out
1      state word returns
2      op register, ``calc_activate.op_valid``
8      entry out of the calculator into the route FIFOs (nothing is written back)
=====  ===================================================================================

=====  ===================================================================================
Cycle  Write path
=====  ===================================================================================
0      arbitrate (urgent scrub, commit, status read, feedback, scrub), read copy 1, mark and pending RAMs
1      state word returns, op formed (frame length from the mark or ``next_len``, contract switch from the pending RAM), ``calc.op_valid``
7      result written back to both copies, entry (if any) into the route FIFOs, entry-out cleared if no entry was formed
=====  ===================================================================================

A feedback that arrives at an empty FIFO is offered to the arbiter in its
arrival cycle, straight from ``fb.data``, which dispatch drives from flops.
The write path has no op register of its own: the op formed in cycle 1 goes
to the calculator, whose input register takes that role. Op formation holds
muxes and the 14-bit wire-length add only. The activation lane keeps its op
register, so the enqueue-to-TVALID latency stays at 19 cycles and equal to
``ARRIVAL_OFFSET_CYCLES``.

A commit to a queue with an entry out does not use the calculator. It writes
the pending RAM and flag, and the next feedback of that queue applies the
switch. A status read uses the read slot only.

A feedback is never held by another op of its queue. Two normal feedbacks of
one queue cannot meet, run feedbacks of one queue each write exact values so
the later one wins, a commit of a queue with an entry out only writes the
pending RAM, and a scrub of its queue in flight is overtaken: the scrub
writes back first and the feedback result, computed from the state before
the scrub, replaces it. A scrub waits while a write-path op of its queue is in flight, so it never
writes over a newer result. A commit or status read waits the same way but
passes run feedbacks, which leave the contract, generation and pending flag
as they are. The feedback FIFO is therefore served in order without head-of-line
blocking. The scrub request stays up until it is granted and takes priority
after 256 cycles of waiting, so a visit still comes every 1,024 cycles. The
collision cases of ``make test-qstate`` check that no activation or feedback
of another queue waits while its lane issues nothing, and ``make
test-qstate_rate`` measures one op per cycle on each lane.

The calculator has an input register and five stages, six cycles in all:

=======  ==============================================================================
Stage    Work
=======  ==============================================================================
input    op taken into flops, so stage 1 starts from flops
1        operand sums (*S* + *P_s*, *a* − τ + *P_s*, *a* + ⌈\ *P_p*\ ⌉), biased window differences, late slack, scrub offsets and ⌈\ *S*\ ⌉ against ``now``, first multiplier stage of *w* · *I_s* and *w* · *I_p* under the contract after any switch
2        both bucket-point candidates (keep *S*, or restart at *a* − τ) with ceilings and biases, debt clamp test for each, late tests, scrub full test and clamp, products complete
3        select *S*\ :sub:`k+1` (or the clamped point), eligible floor *F*, due slack min(⌈\ *P_s* − *P_p*\ ⌉, τ, τ')
4        choose *E* among *F*, ⌈\ *S'*\ ⌉ after a switch and *A*, due-slack and horizon tests for each choice
5        due date, result register
=======  ==============================================================================

Window compares use biased differences *x* − *r* − 2\ :sup:`43`, so ahead and
behind reduce to a test of the top five bits and ordinary unsigned compares.
Every quantity that depends on the choice of bucket point is formed for both
candidates in stage 2, which keeps the select out of the long paths.

The full flag of the state word replaces the old reset and scrub floor for
the bucket point. It changes only selects: a feedback of a full queue takes
the restart candidate and drops the bucket term of the late test, an
activation takes *E* = *A* and the due slack alone, and a commit keeps *S*
and *E*\ :sub:`st`. The scrub op carries the entry-out flag, sampled in the
table one cycle after the grant so that an activation taken in the grant
cycle counts. The full test ⌈\ *S*\ ⌉ + τ + 2\ :sup:`40` ≤ ``now`` is one
56-bit add in stage 2, beside the clamp tests. Stored eligible times, and the
bucket point of a queue with an entry out, are still clamped to the floor.

``make test-calc_full_bucket`` runs a 1 Mb/s queue with a 16 MiB burst through
its first burst after reset, a long idle with scrubs, a second burst and a
pause with an entry out, at a plain start and across the 48-bit wrap, and
compares every result with an unbounded reference (``dv/calc/calc_ref.c``).
It measures 1,816 packets at the peak interval in each burst, the whole
burst tolerance. ``make test-calc_random_chain`` does the same for random
contracts, departures, idle gaps and pauses (8,000 packets).
``make test-qstate_calc`` repeats the burst case through the table, with
9,260-byte wire packets (1,811 at the peak interval).

The route unit sends an entry straight to the group limiter when its *E* is
not ahead of ``now`` + *R* (a reference one cycle old), and to the wheel
otherwise. Each of the two route FIFOs holds 24 entries and takes two writes
per cycle. Its storage is two 12 × 251 RAM banks written in turn, so the two
writes of one cycle land in different banks. A three-entry flop buffer feeds
the output. An entry that finds the RAM empty and nothing in flight from it
is written straight into the buffer, so the unobstructed path does not see
the registered RAM read. Otherwise one RAM read per cycle refills the buffer.
An entry from the write path that finds its FIFO empty is also presented on
the output in the cycle it leaves the calculator, and kept in the buffer only
if it is not taken. It then goes ahead of an activation entry written in the
same cycle, so the output holds steady. Activation entries always pass the
buffer, which keeps the enqueue-to-TVALID latency at 19 cycles.
Route credit counts the buffer, the read in flight and the RAM, and the
fuller FIFO must have room for every entry-forming op in both calculators.
We raised the depth from 20 to 24 because a FIFO that has fallen back to the
RAM holds three entries where the flop version held one, and at 20 the
credit then cut both lanes to 0.95 entries per cycle (``qstate`` dual case).

The feedback bypass, the missing op register and the output bypass of the
route FIFO take three cycles off the normal-path turnaround:

============================================================  ======  =====
Path (unobstructed, write path)                               Before  Now
============================================================  ======  =====
handshake to feedback granted                                 2       1
feedback granted to entry out of the calculator               8       7
entry out of the calculator to ``picked`` valid (direct)      4       3
pick to TVALID                                                5       5
handshake of packet *k* to TVALID of packet *k+1*             19      16
============================================================  ======  =====

``make test-top_turnaround`` measures 16 cycles and ``make test-top_latency``
19 cycles from enqueue to TVALID. The output bypass puts the route decision
(a 48-bit compare of *E* against ``now`` + *R*) and the group merge's take
logic in one path from the calculator's result register into the merge and
the FIFO buffer. It has not been timed yet.

Timing wheel
~~~~~~~~~~~~

Level 0 has 4,096 slots of 2\ :sup:`11` ticks in both shipped builds, and levels 1 and 2 index *E* bits
34:23 and 46:35. ``WHEEL_SLOT_W`` and ``WHEEL_SLOT_SHIFT`` in ``cbtm_pkg``
set the slots per level and the finest slot for each build. Three levels must
reach 2\ :sup:`44` ticks ahead (the largest debt limit of 2\ :sup:`43` ticks
plus the release lead), so the shift plus three times the slot bits must be 44
or more, and ``cbtm_wheel`` stops elaboration otherwise. The scan takes 128 to
4,096 slots per level. The queue field of an entry is its node number, and the
``NUM_NODES`` parameter of ``cbtm_wheel`` sets the node count, which sizes the
link RAMs, the payload RAM and the list FIFO. The queue wheel has
``NUM_QUEUES`` nodes. A second instance with ``NUM_GROUPS`` nodes can hold the
group timers.

=========  ==============================================================================
Stage      Insert
=========  ==============================================================================
0          entry register, level choice, payload RAM write
1          level 0: offset from the scan, tail read (coarse levels: slot and E bits registered)
2          commit (head write if the slot was empty, old tail's link, both tail copies, occupancy bit), or a one-entry bypass list when the scan has already passed the slot
=========  ==============================================================================

An entry goes to level 0 when its level-1 slot has already been cascaded, or is
the slot at the level-1 point, holds nothing, and the entry fits level 0.
Otherwise it goes to level 1 on the same terms against level 2, and to level 2
last. Entries of one fine slot therefore always leave in insertion order,
across cascades and index wrap.

The level-0 scan keeps the current 64-slot word of the occupancy bitmap in a
register of its own. Each cycle it releases the lowest slot of that word that
ended before the horizon (``now`` + *R*), one slot at most, and the released
(head, tail) pair goes into the list FIFO. The scan point rests at the start
of the current word. A commit into a slot of this word that was already
released starts a new list there, which leaves after the earlier one.

Once the word is empty, the scan jumps to the next occupied word, but never
past the start of the word that holds the horizon. The target is searched one
cycle ahead in a 64-bit summary of the words, from the current word and from
the target itself, so jumps can follow each other in consecutive cycles. A
commit in the jump cycle into a word that the jump would skip stops the jump
at that word, which holds nothing else. The only loop closed in one cycle is
the current word, its due mask and a find-first-set. The budget (horizon less
point) and the due mask of the next cycle are formed beside it from registers.

A word with one due slot costs two cycles (jump and release), so sparse words
pass at 32 slots per cycle against the 2.44 per cycle that the horizon gains.
A dense word releases one slot per cycle, and a lagging scan only delays
releases.

When *R* is lowered the budget turns negative and the scan stops at its
point until the horizon catches up. A jump chosen in the cycle before still
completes, and no onward jump follows it while the limit is below its
target. The point never moves back, because the level-1 and level-2
positions are kept within a lap of it, so an insert whose slot lies behind
the point is bypassed at once. This early release is bounded
by the previous *R* and is stated in the specification.

The drain walks one list at a time through the link RAM and reads each
entry's payload, one entry per cycle. A released slot reaches the ``released``
port seven cycles after its release, and a bypassed insert ten cycles after
its insert handshake.

A coarse level takes the list at its point once the coarser slot above has
been cascaded, walks it in list order, and offers each entry to the next finer
level, where cascades and direct inserts take turns. Its point advances one
slot per cycle at most, once the slot is empty and nothing is on its way in.
Each level keeps separate head and tail RAMs, with a second tail copy for the
release or take side, because the insert pipeline and the release read tails
in the same cycle.

Group limiter
~~~~~~~~~~~~~

Entries from the route FIFO, the wheel and dispatch meet in one merge
register. Dispatch's returns go first, and the route FIFO and the wheel take
turns when both wait. New entries are stamped with ``now`` as their tie stamp
there, and a returned entry keeps its tie stamp and carried descriptor. An
entry of a disabled group with no pending commit, and a paused pick going
back to its heap, leave the merge register straight for the scheduler, so
their path is as short as before parking. The choice is taken from the live
enable and pending flags, and once such an entry is offered it stays on
that path until the insert takes it, even when a commit of its group is
recorded meanwhile, because a valid offer must not be withdrawn. A new entry
of a disabled group waits in the merge register instead while its list has
a parked entry, a head in return stage 6 or the return FIFO, or an op in the
admission pipeline, so it never reaches its heap ahead of them. The
admission FIFO goes to the scheduler ahead of the merge register and needs
no check. The wait holds every source of the merge, so the return take
serves the waiting group ahead of the round, and a bounce held at the merge
input is not locked while the merge waits. Every other
entry takes the
admission pipeline of the group parking section. An activation of an enabled
group enters that pipeline from the activation lane instead, while its
calculator works (see "Early admission" below), so it reaches the scheduler
in the same cycle as an entry of a disabled group.

The limiter holds the active group contracts (enable, generation, *I_s*,
*I_p*, τ) and the group state (*S_g*, *E_g* and a full flag). Group contracts live here rather
than beside the queue configuration, because only the pick-time lookup, the
admission and the group commit read them. The group recurrence itself is
evaluated in the dispatch stamp loop, because the next stamp of a group can
depend on a departure of that group in the same cycle. The limiter answers a
lookup at each pick:

=====  =============================================================================
Cycle  Pick-time lookup
=====  =============================================================================
0      pick, read contract RAM and state RAM (pick copy), take the pending flag
1      forward the writes of this and the previous cycle, multiply halves of *w* · *I_s* and *w* · *I_p*
2      forward the write of this cycle, sum the products (the peak product rounded up)
3      response: enable, generation, τ, *w* · *I_s*, ⌈\ *w* · *I_p*\ ⌉, *S_g*, *E_g*, full, pending
=====  =============================================================================

Dispatch writes the group state back two cycles after each handshake. The
limiter takes that write only for an enabled group, so a disabled group keeps
its state as if it had no departures. The group state has four copies written
in lockstep (pick, side, admission and return), and the contract has four
(pick, side with generation and τ, admission with *I_s* and return with
*I_s*). The enable bits are
also kept in flops.

A group commit is recorded in the cycle the register block offers it, the
cycle before its write response, and applied later (see "Commits and
disable" below). The switch reads the side copies, converts with the debt
clamp, raises *E_g* and writes about five cycles later, in a cycle without a
departure write. The side copies are shared by the commit switch, the
``GROUP_STATUS`` read and the group scrubber, in that order of priority, so
none of them takes a lookup cycle. The scrubber drops its write when
another write to the same group came between its read and its write. A
write while it still waits for the side port is in the word it reads, so it
does not count. A scrub visit and a commit switch of one group never
overlap: the scrubber is not granted its read while the group is being
switched, and a group is not selected for a switch from the scrubber's read
to its write. So neither writes back a time or a full flag that the other
has changed. A visit dropped for a departure write needs no retry, because
that write leaves fresh times.

The full flag marks a bucket with *S_g* + τ\ *_g* behind ``now``. Then
max(*a* − τ\ *_g*, *S_g*) is *a* − τ\ *_g* at any departure and *E_g* is
behind ``now``, so neither stored time is used, whatever it reads as. The
flag is handled as follows:

- The init sweep sets it.
- The scrubber sets it when ⌈\ *S_g*\ ⌉ + τ\ *_g* is behind ``now``.
- A departure write clears it.
- A commit keeps it, since the converted point never moves TDT later.

In the stamp unit a full group contributes no *E_g* candidate, and the
departure of its command takes the restart term *a* − τ\ *_g* + *w* · *I_s*
without the compare. Waiting commands, the next stage and the chained
departures clear their copy of the flag when they see a departure of the
group.

Scheduler
~~~~~~~~~

Each class has a heap keyed by (*D*, tie stamp). The tie stamp arrives with
the entry on ``ins``. The group limiter sets it to ``now`` when it admits the
entry, one entry per cycle at most, so stamps are unique and rise in
admission order, and equal due dates leave in that order. Due dates and tie
stamps are compared as signed 48-bit differences. The class select takes the
lowest-numbered class that is neither paused nor empty, and loads its root
into an output slot, which is the read register of the 8,192 × 374 payload
RAM. The payload is the whole ``sched_entry_t`` (entry, tie stamp and the
carried descriptor), stored at the insert and returned unchanged. An insert
reaches the root in one cycle, and a root is presented on ``picked`` one
cycle after its load.

Returning a held entry
^^^^^^^^^^^^^^^^^^^^^^

``picked`` is a peek interface. While dispatch does not take the held entry,
it goes back to its class heap with its own tie stamp when its class is
paused, a higher unpaused class has entries, or its class has a smaller root,
and the better root is loaded in its place. The same-class compare is
registered to keep it off the heap insert path.

An arrival on ``ins`` into the class of the held entry owns that heap's
insert port, so the return waits for it. To keep the next arrival from
putting the return off again, ``ins.ready`` is low in the following cycle
and the return goes then. ``ins.ready`` is therefore low only in the cycle
after an arrival into the class of a held entry that has to make way, and
never in two cycles in a row.

A held entry that has to make way leaves the slot by the cycle given below,
where *t* is the first cycle in which the reason is visible at the
scheduler's inputs and registers (``tm.class_paused`` or the class roots).
Its replacement is presented in the next cycle.

=====================================================  ===================  ==========================================
Reason                                                 Return not blocked   Return blocked once by an arrival
                                                                            into its class
=====================================================  ===================  ==========================================
its class paused, or a higher unpaused class filled    *t*                  *t* + 1
a smaller root in its own class                        *t* + 1              *t* + 2
=====================================================  ===================  ==========================================

The entry is therefore never held for more than two cycles behind a better
candidate. ``cbtm_sched_checker`` asserts this limit, and the sched test
checks it against its reference, with a pause of the held class and an
insert into that class in every cycle (``paused slot under inserts``), and
with every insert beating the held entry (``falling keys while held``). In
the second case the insert port took 0.75 entries per cycle (``make
test-sched_reduced``). It takes one at least every other cycle whatever
arrives.

Heap structure
^^^^^^^^^^^^^^

A heap node holds up to two items, both ahead of every item below it, and
the item counts of its two child subtrees. The root holds up to four items in
registers. A heap of *L* levels (0 to *L* − 1) holds 4 + 2 · (2\ :sup:`L` −
2) = 2\ :sup:`L+1` items, so *L* = log2(``NUM_QUEUES``) − 1 gives exactly one
place per queue and no level exists only for the last entries of a class.
That is 12 levels in the default build and 7 in the reduced build. We keep
two items per node because the next root item is then always in the root and
an extract needs one compare level per stage. An insert into a full root keeps
the four first items and pushes the last one down, and an extract from a full
root pulls the best child item up as the new fourth.

Each stage handles one level. An insert and an extract of one class combine
into one replace pass, and an insert descends into the subtree with fewer
items. Each stage sees its own write of the previous cycle and the effect of
the op one level ahead on its children, so one op enters every cycle and a
class can be extracted in back-to-back cycles. The heap RAMs hold no valid
bits and need no init, because a node's occupancy is the count kept by its
parent.

A stage compares the two child candidates and the item that the op one level
ahead carries into them, pairwise, and then compares the carried item of a
replace with the winner alone. This holds because keys are unique. A stage
has six key compares (two with its own node), and the root has eight (four
for the insert position). The root and the levels share one function for
the child candidates and one for the winner.

Levels below ``FLOP_LEVELS`` are flop arrays of nodes. Every deeper level is
two RAMs, one per side of a sibling pair, so that a stage writes only its own
node and no RAM needs a write mask. Only the root has to be in registers,
because the class select reads it in the cycle after its write.

- A flop level is read without a register, by the stage above for the
  children and by its own stage for its node, so it needs no forwarding.
- A RAM level is read one cycle ahead of the stage above, at the children's
  word address. That read misses the write of the same cycle, which is
  forwarded from a register holding the last written node. The stage of the
  level registers its own node from the forwarded read, one cycle later.

``cbtm_sched`` sets ``FLOP_LEVELS`` to 5 in the default build, to avoid RAMs
of one to eight words, and to 2 in the reduced build. The reduced build is
the one that is laid out, and there a flop level of two or more words costs
more cells than its two RAMs (``doc/synthesis.rst``, class heap of the
reduced build).

=======  ==============================  ===========================  ==================
Level    Default build                   Reduced build                Storage
=======  ==============================  ===========================  ==================
0        4 items, 2 counts               4 items, 2 counts            registers
1        2 nodes × 242 bits              2 nodes × 222 bits           flop array
2 to 4   4 to 16 nodes × 242 bits        2 RAMs of 2 to 8 × 222       flops or RAMs
5 up     2 RAMs of 16 to 1,024 × 242     2 RAMs of 16 and 32 × 222    ``cbtm_ram_1r1w``
=======  ==============================  ===========================  ==================

An item is 109 bits in the default build and 104 in the reduced build (due
date, tie stamp, queue), and a node holds two items and two subtree counts.
Per class this is 7,260 bits of flop arrays and 983,488 RAM bits in 14 RAMs
in the default build, and 444 bits of flops and 27,528 RAM bits in 10 RAMs in
the reduced build.

Wire-time unit
~~~~~~~~~~~~~~

``now`` advances by 5,000 ticks per cycle. The pause inputs are mapped to
classes through ``PAUSE_MAP`` and registered, as is ``global_stop``. The unit
keeps ``wire_free`` and the wire time of picks not yet launched, and
registers ``pick_allowed`` when the projected wire end is within Λ of
``now`` and ``global_stop`` is low. The gate sees a launch one cycle late,
which only delays a pick.

The unit also keeps ``wire_free`` − ``now`` in a register of its own
(``wire_ahead``), which the stamp unit takes as its wire-end candidate, so
the stamp and the gate follow one hold rule: a wire end that the window
counts as behind the next cycle's ``now`` is held at ``now``. Dispatch sends
the end of a launched frame as an offset as well (``launch_ahead``), so the
register is loaded without a second wide add behind the handshake, and the
checker asserts that the two forms agree.

Dispatch and the stamp loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  =========================================================================================
Cycle    Work
=======  =========================================================================================
P        pick (when allowed by the gate, stop, in-flight limit, credit and pause), pop request unless the entry carries its descriptor, group lookup, wire reserve
P+2      pop response into a slot FIFO (8)
P+3      group response into the command RAM, and the command moves to the next stage once its pop response is there
P+4      next stage, with times rebased to offsets from ``now``, and the stamp computed at the load
P+5      TVALID with the stamp *p*, stable until the handshake
H        handshake: *a* = max(*p*, ``now``), launch to the wire unit, new *S_g* and *E_g*
H+1      feedback to the queue state table, ``dep_valid`` and the counter event
H+2      departure update to the group limiter with class and charge, group state snooped by waiting commands
=======  =========================================================================================

A command leaves the next stage in one of three ways: it is loaded into the
output stage, it goes back because its class is paused, or it bounces
because its group is not ready. The last two share one return register on
``returned``, which carries the scheduler entry with its tie stamp, charge and
popped descriptor (``held_desc_t``). Dispatch gives back the wire reservation
(``wire_link.cancel_valid``), the in-flight count and the feedback credit of
a command that goes back. The next command moves up in the same cycle, so
commands behind it are not held. When the entry is picked again, dispatch
issues no pop and takes the carried descriptor in place of the pop FIFO's
head. The group limiter may hold ``returned.ready`` low. The return register
then keeps its entry, and a command that has to go back waits in the next
stage, while a command that can be loaded still is. The return also
carries the ``rsp_pending`` of the command's lookup, for the group
limiter's count of picks in flight.

- A command whose class has been paused for 12 cycles of the registered mask
  when it reaches the next stage is not loaded. It goes back with
  ``bounce`` = 0 to its heap.
- A command that is neither paused nor stopped is checked against its group
  in every cycle in which it waits in the next stage. It bounces
  (``bounce`` = 1) when its lookup reported a waiting commit
  (``rsp_pending``), or when its group is enabled, not full, and *E_g* lies
  more than Λ beyond ``now`` inside the ahead window. The return carries the
  exact *E_g* in ``group_eligible`` (``now`` when the group is disabled or
  full), for the group limiter to push the entry onto the head of its parked
  list.
- A stop past the same age holds the next stage, since no class could be
  presented.

The check uses the group state that the stamp unit already tracks for the
next command, with one compare against Λ per stored offset (the departure one
and two cycles back, and the command's own copy) and a select after them.
The decision to send a command back does not depend on TREADY. A departure
only moves *E_g* later, so a command found not ready stays not ready whether
or not the presented command departs. While the presented command belongs to
the same group, the bounce waits for its departure, so that the return
carries the exact *E_g*. A command that would be loaded behind a departure
of its own group is checked against the terms of the new *E_g* (peak end,
bucket tail, *S_g* + *w* · *I_s*), and one that fails is held for a cycle and
bounces from the written-back state. The bounce and load decisions take a
registered flag of whether the next and presented commands share a group,
formed as either command moves, because the compare itself drives several
hundred loads of the stamp's departure outcome and comes out of a long
buffer tree.

Every departure, of an enabled group or not, is reported to the group
limiter two cycles after its handshake (``upd_valid``), with the class and
charge of the departed entry and the ``rsp_pending`` of its lookup
(``upd_pending``), because the limiter counts each group's picks in flight
and retires charges from these updates. Waiting commands follow the
state writes of enabled groups only. ``grp.hold`` is still read at the pick
and ``grp.idle`` is still driven.

The stamp unit keeps every time as an offset from ``now`` that falls by one
cycle of ticks each clock, so a compare in the ahead window is an unsigned
compare of offsets. TREADY arrives late in the cycle, so every register that
depends on the handshake is computed twice from registers, once for a
departure in this cycle and once for none, and the handshake selects between
the two with one mux level in front of the flops. This covers the next stamp
and its derived ends, the bucket sum of the next command, the next-stage and
output loads and the wire unit's ``wire_free``, ``wire_ahead``, pending wire
time and projection. The departure report and the counter event are
registered copies of the feedback, so TREADY reaches no output port. At the
load the stamp is the latest of four candidates: the wire end, *E_g*, one
cycle from now, and *E_q*. The wire end is the wire unit's ``wire_ahead``,
or the end of the frame that departs in the same cycle. One cycle from now
stays a candidate in that case too, because a frame end at the far edge of
the window counts as behind. When the next command belongs to the group that
departs in the same cycle, the group's new *E_g* is taken apart into its
terms (peak end, bucket tail, *S_g* + *w* · *I_s*), which then replace the
wire end and one cycle from now, so no result of the departure feeds a
compare in that cycle. Group state for
the next command comes from, in order: the departure one cycle back, the
departure two cycles back, or the command's own copy, which tracks the write
port while the command waits. A disabled group contributes no candidate and
is not updated.

End-to-end latencies
~~~~~~~~~~~~~~~~~~~~

==================================================================  ======
Path (unobstructed, counted from the RTL)                           Cycles
==================================================================  ======
enqueue handshake to activation offered                             2
activation taken to entry out of the calculator                     8
entry out of the calculator to ``picked`` valid (direct path)        4
pick to TVALID                                                      5
enqueue handshake to TVALID, idle eligible queue, free wire         19
the same for a queue of an enabled group (early admission)          19
handshake to feedback granted on the write path                     1
feedback granted to entry out of the calculator                     7
entry out of the write path to ``picked`` valid                      3
handshake of packet *k* to TVALID of packet *k+1* (turnaround)      16
wheel slot release to ``released`` valid                            7
pause input rising to the last new command of its class             13
==================================================================  ======

The enqueue-to-TVALID figure is also the arrival offset of the
specification (19 cycles), so a change of this path must change
``ARRIVAL_OFFSET_CYCLES`` in ``rtl/cbtm_pkg.sv`` with it. The early op of an
enabled group is placed so that both paths reach the scheduler in cycle 12,
and ``ANNOUNCE_DELAY`` in ``rtl/cbtm_group_admit.sv`` follows
``CALC_LATENCY``.

RAMs
----

Every RAM is a ``cbtm_ram_1r1w`` with a registered read, and the 1RW wrapper
is not used yet. A read of an address written in the same cycle returns the
old word, and every caller that can meet this forwards the new word itself.
No RAM content is relied on after reset. The per-queue and per-group state
RAMs are written by init sweeps, and the rest are read only where a flop,
count or pointer says the word is valid.

``sys_ready`` and the register sweep flags are flops that the synchronous
reset clears only at its edge, so they still read 1 in the first cycle with
``rst_n`` low. The four input readies and the dispatch valid are therefore
gated with the ``rst_n`` port as well, a path the SDC times as an input to an
output.

=====================  ==========================  ==========================  =====  =================================================================================
RAM                    Module                      Depth × width               Ports  What it holds
=====================  ==========================  ==========================  =====  =================================================================================
queue shadow           ``cbtm_regs_shadow``        8,192 × 135                 1R1W   shadow queue configuration (``queue_cfg_t``)
group shadow           ``cbtm_regs_shadow``        512 × 106                   1R1W   shadow group configuration
enqueue side           ``cbtm_desc_store``         8,192 × 83                  1R1W   enable, limit, enqueue count, tail, previous tail, first
enqueue mirror         ``cbtm_desc_store``         8,192 × 33                  1R1W   enqueue count and first, for the pop pipeline
dequeue side           ``cbtm_desc_store``         8,192 × 34                  1R1W   head, head valid, pop count
dequeue mirror         ``cbtm_desc_store``         8,192 × 17                  1R1W   pop count, for the enqueue pipeline
descriptor data        ``cbtm_desc_store``         65,536 × 46                 1R1W   handle, length
descriptor link        ``cbtm_desc_store``         65,536 × 30                 1R1W   next descriptor and its length
second link            ``cbtm_desc_store``         65,536 × 16                 1R1W   the descriptor two places behind, read only by run reads
free FIFO              ``cbtm_desc_free``          65,536 × 16                 1R1W   recycled descriptor numbers
state copy 1 and 2     ``cbtm_qstate``             8,192 × 353                 1R1W   *S*, *E*\ :sub:`st`, δ\ :sub:`st`, contract, class, group, generation
arrival mark           ``cbtm_qstate_issue``       8,192 × 62                  1R1W   length and arrival of a packet that came while an entry was out
pending commit         ``cbtm_qstate_issue``       8,192 × 185                 1R1W   contract, class and group waiting for the next feedback
L0 heads, tail copies  ``cbtm_wheel``              4,096 × 13                  1R1W   slot list heads, and tails in two copies (three RAMs)
L0 links               ``cbtm_wheel``              8,192 × 13                  1R1W   next node in a slot list
entry payload          ``cbtm_wheel``              8,192 × 251                 1R1W   ``entry_t`` of every queue in the wheel
released lists         ``cbtm_wheel_list_fifo``    8,192 × 26                  1R1W   (head, tail) of released lists and bypasses
L1 heads               ``cbtm_wheel_coarse``       4,096 × 25                  1R1W   head node and *E* bits 22:11 for the cascade
L1 links               ``cbtm_wheel_coarse``       8,192 × 25                  1R1W   next node and its *E* bits 22:11
L2 heads               ``cbtm_wheel_coarse``       4,096 × 37                  1R1W   head node and *E* bits 34:11 for the cascade
L2 links               ``cbtm_wheel_coarse``       8,192 × 37                  1R1W   next node and its *E* bits 34:11
L1, L2 tail copies     ``cbtm_wheel_coarse``       4,096 × 13                  1R1W   two per level (insert side, take side)
group contract         ``cbtm_group``              512 × 137                   1R1W   enable, generation, *I_s*, *I_p*, τ
group state, 2 copies  ``cbtm_group``              512 × 113                   1R1W   *S_g*, *E_g*, full flag (pick lookups, scrubber)
scrubber τ copy        ``cbtm_group``              512 × 48                    1R1W   τ\ *_g* of the active contract, for the full test
waiting commands       ``cbtm_dispatch_command``   8 × 533                     1R1W   picked entry with tie stamp and carried descriptor, group contract terms
scheduler payload      ``cbtm_sched``              8,192 × 374                 1R1W   ``sched_entry_t`` (entry, tie stamp, carried descriptor) of every queue in a heap
heap levels 5 to 11    ``cbtm_sched_heap``         16–1,024 × 242              1R1W   one side of the sibling pairs of a level, 14 RAMs per class
route FIFO banks       ``cbtm_qstate_entry_fifo``  4 × 12 × 251                1R1W   two banks per route FIFO, written in turn
counters, 2 copies     ``cbtm_regs_counter_bank``  8,192 × 65, 2 × 8,192 × 33  1R1W   conforming wire bytes, drops, late departures, each with its epoch bit
clear epochs           ``cbtm_regs_counter_bank``  6 × 8,192 × 1               1R1W   clear epoch of every queue, two copies per counter
retire count, mirror   ``cbtm_desc_store``         8,192 × 17                  1R1W   departures of the queue, for the increment and for the enqueue pipeline
=====================  ==========================  ==========================  =====  =================================================================================

We kept more copies than one RAM per structure would need, each to give a
second pipeline its own read port: the two state copies (write path and
activations), the two descriptor-store mirrors (enqueue and pop), the second
tail copy at every wheel level (insert and release), the second group
state copy with its τ copy (lookups and scrubber), the counter copies and
their epoch copies (events and register accesses), and the retire mirror
(departures and enqueues). The occupancy bits of every wheel level and
the per-queue flags are flops.

Ordering and hazards
--------------------

- **Enqueue against pop.** A pop and an enqueue of one queue handshaken in
  the same cycle are ordered with the pop first. The enqueue's stage 1 takes
  the pop's count from the pop's stage 1, and the pop sees the enqueue side as
  it was. If the pop empties the queue, both report the transition (``last``
  on the pop, an activation from the enqueue). An enqueue one cycle earlier is
  seen by the pop through the enqueue-side forwarding register, and then
  neither reports it. The freed descriptor can be allocated to the enqueue in
  the same cycle.
- **Same-queue hits in the queue state table.** Two normal feedbacks of one
  queue never meet, because a queue has at most one entry, and run feedbacks
  carry exact values. A feedback is never
  held: a scrub of its queue in flight writes first, and the feedback's
  result replaces it. An activation whose queue has an op in flight waits in
  the activation park while activations of other queues pass it, and a
  commit waits for an op of its own queue (up to seven cycles) on the single
  commit port.
- **Activation against feedback.** An offered activation goes ahead of a
  feedback of its own queue. If the queue has an entry out, the activation
  only sets the arrival mark and is accepted without credit. A feedback with
  ``last`` set forms the next entry only when the mark is set, from the
  marked length and arrival. If the feedback wins (the activation is still
  queued behind another), it clears entry-out at write-back, and the
  activation, held until then, forms the entry from copy 2. Both orders give
  the same *E* and *D*.
- **Commit against activation and feedback.** An activation that forms an
  entry goes ahead of a commit of its queue in the same cycle, and the commit
  is then recorded as pending. A pending commit is applied by the next
  feedback of the queue, after the departed packet is charged under its own
  generation, and a second commit replaces the pending one.
- **Scrub.** A scrub may issue beside an activation of its queue, because
  the activation reads copy 2 before the scrub writes it. Scrubs wait for a
  free write-path cycle and take priority after 256 cycles of waiting.
- **Group state.** Lookups forward the group writes of the two cycles before
  the response. The static part of a waiting command sits in the command RAM,
  and its *S_g*, *E_g* and full flag sit beside it in flops (8 × 113 bits), which follow
  the write port, so the command at the head always has its group's current
  state. The RAM is read one cycle ahead for the next head, and a word written
  in that cycle is forwarded. Departures one
  and two cycles back are chained inside the stamp unit, so every command sees
  every earlier departure of its group.
- **Wheel and heap.** A wheel tail read that misses the commit of the next
  cycle is forwarded, and a slot released in the same cycle as a commit into
  it takes the new node with its list. Heap levels forward as described above.

The bound checkers assert the one-entry rule with a location shadow per
queue (``cbtm_location_checker``, bound to the top, follows each queue from
entry formation through the pick to its feedback), the pop and calculator
latencies, the feedback credit, the handshake
rules at each interface and the absence of same-queue hits in the calculators.

Flow control
------------

=============================  =======================  ====================================================================
FIFO or buffer                 Depth                    Sizing
=============================  =======================  ====================================================================
activation, reject (desc)      4 each, flops            enqueue accepted only while two slots are free, for the entry in stage 1
free-list prefetch             2, flops                 behind the 65,536-entry RAM FIFO, which holds every descriptor
feedback (qstate)              16, flops                ``FEEDBACK_DEPTH``, under credit counted in dispatch
route to wheel, to group       24 each, RAM banks       two writes per cycle, reserved at issue, so the fuller FIFO has room for every op in a calculator
drop (desc)                    4, flops                 the same rule as the reject FIFO
released lists (wheel)         8,192, RAM               one list per node at most, so it never holds back the scan
list and drain outputs         2 each, skid
dispatch pop responses         8                        one per pick not yet presented, so pop responses need no backpressure
dispatch commands              8, RAM                   the same limit
merge, sched slot, dispatch    1 each                   group merge register, scheduler output slot, dispatch next stage and output
=============================  =======================  ====================================================================

=================================  ==============================================================
Hand-off                           Backpressure
=================================  ==============================================================
``s_axis_enq``                     yes (reject stream stalled, activation or drop FIFO full, commit slot, init)
``act``                            yes, only while the ten-entry activation park is full
``pop`` request, response          never after init (request ready is ``sys_ready``), response has none
``calc`` (both lanes)              never
``fb``                             never, dispatch sends only against credit
``to_wheel``                       yes, for a cycle when a cascade takes its turn at stage 0
``to_group``, ``released``         yes, the merge takes one per cycle and alternates
``to_sched``                       for one cycle at most, after an arrival into the class of a held scheduler entry that has to make way, never two cycles in a row
``picked``                         yes (pick gate, stop, group hold, in-flight limit, credit, pause)
``grp``, ``wire_link``, ``tm``     no handshake
queue commit, group commit         yes (a queue commit until granted, at most 8 cycles, a group commit while the previous one runs)
=================================  ==============================================================

The main loop is dispatch → feedback → write path → route FIFOs → wheel or
group limiter → scheduler → dispatch. It cannot deadlock for these reasons:

- Dispatch picks only with feedback credit, so the feedback FIFO always
  accepts, and a feedback that forms no entry needs no route credit.
- A forming feedback or activation reserves route credit at issue. Credit
  returns as the route FIFOs drain. When one slot is left the two lanes take
  it in turn, so neither starves.
- The group FIFO drains through the merge into the scheduler, whose insert
  port is never low for two cycles in a row, so the merge moves at least
  every other cycle. Returned picks take the merge first, and there are at
  most eight of them per pause. The wheel FIFO drains into stage 0, which moves at least
  every other cycle, and the wheel output drains through the merge.
- No heap, wheel list or list FIFO can overflow, because each holds at most
  one entry per queue (or node).
- A group commit is recorded in the cycle before its write response and
  waits only until the picks of its group made up to the record have
  departed or come back. A pick made while it waits is bounced at its load
  and not counted, so the count drains without any further handshake of the
  register block.

Group parking
-------------

An entry of an enabled group goes to its class heap only while its group
can send it within the release lead *R*. Otherwise it waits in the parked
list of its group and class, and a group timer or a return request brings it
back later with its due date, tie stamp and any carried descriptor. Group
conformance still holds by the stamp floor alone, so every rule below only
decides which entries sit in the heaps. None of them can make a departure
nonconforming. The units are ``cbtm_group_admit`` (merge and admission),
``cbtm_group_park`` (lists), ``cbtm_group_return`` (request set and return
pipeline), ``cbtm_group_charge`` and ``cbtm_group_project`` (class charges
and projection), ``cbtm_group_timer`` (timers), ``cbtm_group_insert``
(scheduler port) and ``cbtm_group_commit`` (pending commits).

Storage
~~~~~~~

Sizes are for the default build (512 groups, eight classes, 4,096 lists).

=============================  ==========================  =====  ============================================================
Structure                      Depth × width               Kind   What it holds
=============================  ==========================  =====  ============================================================
heads written by admission     4,096 × 13, 2 copies        RAM    head after an append to an empty list or a push, one copy per reader
heads written by returns       4,096 × 13, 2 copies        RAM    head after a removal, one copy per reader
head select                    4,096 bits                  flops  which of the two head RAMs holds the head of a list
tails                          4,096 × 13, 2 copies        RAM    tail queue, one copy read by admission, one by returns
links                          8,192 × 13                  RAM    next queue in a parked list
payload                        8,192 × 412                 RAM    the parked ``sched_entry_t`` with its charge
list non-empty                 4,096 bits                  flops  one per (group, class)
charges added by admission     8 × 512 × 51, 3 copies      RAM    monotonic sum per (group, class), copies for the adder and the two readers
charges added by returns       8 × 512 × 51, 3 copies      RAM    as above, for the sends of the return pipeline
charges retired                8 × 512 × 51, 3 copies      RAM    as above, for departure updates and bounces
timer armed, tight, stale      512 bits each               flops  a timer is in the skid buffer or the timer wheel, the timer was set from the charges, it may be late
retired in pass                512 bits                    flops  a retire or pause change since the take of the group's pass
timer class                    512 × 3                     flops  class that a tight timer was set for
return requests, in return     512 bits each               flops  groups to look at, groups in the return pipeline
admission hold                 512 bits                    flops  groups that asked while admission held a charged send of them
held groups passed, light      512 bits each               flops  held groups the pointer passed, groups whose last admission send was charged at most *R*
pointer before                 512 bits and 9 bits         flops  groups at or above the pointer before its last move, that pointer
start classes                  512 × 3                     flops  class at which the next return pass of a group starts
returned heads in flight       8 × 12                      flops  group and class of the heads in the return FIFO
pending, enable                512 bits each               flops  a commit is recorded and not applied, the active enable
in-flight picks                512 × 4                     flops  picks looked up with no commit pending and not yet departed or returned
pending commits                512 × 174                   RAM    enable, *I_s*, *I_p*, τ and *L* of the recorded commit
group timers                   ``cbtm_wheel``, 512 nodes   RAMs   a second wheel instance, node number in the queue field
output FIFOs                   8 × 413, 2                  flops  admission and return sides in front of the scheduler port
arm skid buffer                2 × 105                     flops  timers of the return side in front of the timer wheel
=============================  ==========================  =====  ============================================================

Every list holds queue numbers and a queue has at most one entry, so no list
can overflow. The heads have two RAMs because admission and returns both
write heads in one cycle. A list's head select flop is cleared by an
admission head write and set by a return head write.

A charge sum never exceeds ``NUM_QUEUES`` charges of below 2\ :sup:`38`
ticks, so 51 bits keep the difference of the two monotonic sums exact. A
group owes at most one charge per queue over all its classes, so the sum of
these differences over any set of classes is also below 2\ :sup:`51` and
exact modulo 2\ :sup:`51`.

Projected group eligibility
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Admission and return compare a projected eligible time with ``now`` + *R*.
For an entry of class *c*:

    *E_p* = max(*E_g*, ``now``) + Σ *Q_{g,k}* over the unpaused classes *k* ≤ *c*

*E_g* is the group's eligible time after its last departure update.
*Q_{g,k}* is the sum of the charges ⌈\ *w* · *I_s,g*\ ⌉ of the entries of
group *g* and class *k* that were sent to a heap and whose departure update
or bounce has not been taken. It is the sum of the two added banks less the
retired one. A lower class and a paused class are left out, because entries of the
group in those heaps are served after the entry or not at all, so a starved
or paused class never holds another class back. *E_p* ignores the burst
tolerance, so it errs on the late side.

``cbtm_group_project`` forms *E_p* − ``now`` from the three charge answers,
the stored *E_g* and the full flag in three register stages, and each user
registers the fourth:

1. The counted classes (unpaused, at or above the entry's class) are
   compressed in carry-save form modulo 2\ :sup:`51`, the retired sums as
   complements, into two pairs of vectors. No class difference has a carry
   chain of its own.
2. The pairs and the ones of the complements are summed into the owed total.
3. The total and the room (*R* less the total) with the *E_g* offset and the
   forwarded sends.
4. In the user: the sends of the last two cycles (``late_charge``, and
   ``fresh_admit`` and ``fresh_return`` apart) are added, and the room is
   compared with zero.

The readers of the charge banks forward only add writes, from flops,
because no reader is served before the init sweep ends. The init select
therefore stays off the read path.

A charge is added by admission in the cycle its send is decided (stage 5)
and by the return pipeline one cycle after its decision (stage 6), each into
a bank of its own. Departure updates and bounces retire charges into the third bank. A
bounce retire waits in a register for a cycle without a departure update.
Each bank reads its old sum in the cycle of the add, forwards and adds in
the next, and writes the registered sum in the third, so every forward into a
reader comes from a flop. A read in cycle *r* sees every add decided up to
cycle *r* − 1.

Every decision must see every earlier send of its group, so the projection
forwards the sends decided from the read cycle to the cycle before the
decision. Both pipelines broadcast their charged sends (group, class and
charge), and each projection stage adds the counted sends of the previous
cycle for its own entry. The last stage also takes the sends of its own
cycle. A send in the decision cycle itself cannot be forwarded. Admission
therefore parks an entry and asks for a return pass when a returned head of
its group whose class counts for the entry is charged in the decision cycle
(stage 6), or when a return element of its group in stage 5 counts the
entry's class. A return pass takes the counted admission sends of its
stages 3 and 4 into its stage 5 room. Admission decides its send late in
the cycle, so stage 4 forms the room, total and slack both with and without
the charge of that send, whose group, class and charge come from flops, and
the decision only selects one. A pass starts no walk step in a cycle with
a counted admission send in stage 4, because that charge comes too late for
the step's compare. A step is in stage 4 only while the element ahead of it
is in stage 5, so no admission send that a walk element counts is decided
beside it. Two passes of one group are never in the return pipeline
together, so returns need no such rule among themselves.

The reads of *E_g*, full, *I_s* and the three charge sums in cycle *r* all
show the state at the end of cycle *r* − 1. A departure update writes *E_g*
and retires its charge in the same cycle, so a decision sees both or
neither. A commit switch written after the read would leave the entry with
the old contract's charge and projection. Admission therefore parks an entry
whose group was switched from its read cycle on, and the commit's return
request brings it back. A switch never meets a return pass, because a
pending group is not taken and a group in the pipeline is not switched.

Admission
~~~~~~~~~

=====  ==============================================================================
Stage  Admission
=====  ==============================================================================
M      merge register, read admission copies of *E_g*, *I_s* and the three charge sums
1      start ⌈\ *w* · *I_s*\ ⌉, class differences
2      partial sums
3      total, read head, head select and tail of the (*g*, *c*) list
4      compare with *R*, forward the list writes of this and the previous cycle
5      decide with the live enable, pending, non-empty and armed flags, then append, push or send and add the charge
=====  ==============================================================================

A new entry of a disabled group goes to its heap with charge 0. An entry is
appended to its list while a commit of its group is pending, while the list
is not empty, or while heads returned from the list are in return stage 6 or
the return FIFO. An entry of an enabled group is also appended while *E_p*
lies beyond ``now`` + *R*, while the return
pipeline charges a counted head of its group in the same cycle or has an
element of the group in stage 5 that counts the entry's class, or when a
commit of its group was switched after its reads. Otherwise it goes to its
heap with its charge. A parked entry leaves a request behind unless its group
has a commit pending, or a timer armed and *E_p* beyond ``now`` + *R*. An
entry of a disabled group and an entry parked by a switch always ask, because the commit's own pass may have
ended before the entry reached its list. The pending commit requests a return
when it is applied. Admission arms no timer itself, because a timer set from
its projection could lie after the time at which a later departure lets the
group send. The return pass that the request starts arms the timer by the
rule below.

An append writes the payload, the old tail's link (or the head when the list
was empty) and both tail copies. A push writes the payload, the new queue's
link to the old head (when the list was not empty) and the head. The merge
takes an entry into stage 1 only when the output FIFO has room for it and for
every entry in the pipeline, so the pipeline never stalls.

Early admission
~~~~~~~~~~~~~~~

An activation's group, class and wire length are known when its op enters
the calculator (``calc_activate.op_valid``), and only the entry's *E*, *D* and products come later. The group
limiter watches that interface (port ``activation``, a monitor modport) and
starts the admission of an entry of an enabled group, or of a group with a
pending commit, as an early op in the admission pipeline. The reads are
timed so that stage 5 falls one cycle after the calculator's result, which
is the cycle in which a disabled group's entry would reach the merge
register:

=====  ==============================================================================
Cycle  Early op (cycles after the enqueue handshake)
=====  ==============================================================================
4      activation op into the calculator, group, class and wire length taken
6      early op into stage 1, read admission copies of *E_g*, *I_s* and the three charge sums
10     entry out of the calculator, held with the route's test of *E* against ``now`` + *R*
11     stage 5: the held entry is decided as a new entry, with tie stamp ``now``
12     sent entry offered to the scheduler from the output FIFO
=====  ==============================================================================

The decision must see *E_g*, the full flag and the retired charges as they
stand in the cycle in which the entry leaves the calculator, as a merge op
sees them in its merge cycle. The early op therefore forwards the state
writes of its group (departure, commit, scrub) and the retired charges of
its counted classes from its read cycle to stage 3. The sends decided after
the read are forwarded by the projection up to the cycle before the
decision, as for every op. The projection sums the charges with the group
taken as full. *E_g* − ``now`` of the decision cycle is formed in stage 3,
with a state write of that cycle forwarded, and registered. Stage 4 takes
the projection's room under *R* less that offset plus the retired charges,
compares it with the late and fresh send charges, and registers the result.
Stage 5 therefore starts its send decision from a flop, as it does for a
merge op, and the fresh charge of that decision reaches the next entry's
stage 4 compare without a carry chain in front of it. Like a merge op, the
early op takes *R* as it stood in stage 3. A commit switch after the read
parks the entry, as for a merge op.

An early op is a bubble at stage 5 when the held entry went to the wheel.
It is not started when the pipeline lacks room, or when the merge register
holds an op that already waited a cycle for the previous early op, and its
entry then takes the merge as before. The route still hands every claimed
entry to the limiter one cycle or more after its claim. A flag per queue
(``NUM_QUEUES`` flops) marks such a copy, which is taken off the route FIFO
without a merge slot and dropped. A copy waits behind new entries at the
head of the route FIFO for as long as returned picks hold the merge, so
under a run of bounces it can arrive after its queue has departed and been
activated again. An early op is therefore not started either for a queue
whose flag is set a cycle before the op would start, and that entry takes
the merge behind its old copy. A queue never has two claims on their way.

Return
~~~~~~

A group is put on the return request set by:

- its timer
- a departure update, when the group has parked entries and no timer is
  armed, its timer was set from the charges, or its new *E_g* lies within
  *R*, or when an entry of the group parks in the eight cycles after such an
  update, because that entry may have read the group state before it. A
  departure that leaves *E_g* beyond *R* for an enabled group with parked
  entries and no timer arms the timer at the new *E_g* itself instead (a
  pass arming in the same cycle goes first), which saves a pass per packet
  of a group that sends one head per timer
- the resume of a class, for every group with a non-empty list of that class
- an applied commit
- an admission that parked behind older entries
- the end of a walk that left *E_p* within *R*, that was stopped by a
  pending commit or a paused class, or that ended without room while a
  higher class of the group was waiting
- a pass that lost its stage 3 slot to a walk step
- a timer that could not be armed because its skid buffer was full
- a bounce retire, because the retired charge can open the group without a
  departure (the group is locked until the bounced entry is pushed, so the
  pass sees it)
- the pause of a class, for every group with a non-empty list of an
  unpaused class, because the paused class's charges leave the projection of
  the classes below it
- a head whose charge changed at its send (below)
- a raise of *R*, for every group with a non-empty list of an unpaused
  class, because a group whose charges exceeded the old *R* has no timer
- a new entry parked in a class above the one that the group's tight timer
  was set for, one cycle after the park

=====  ==============================================================================
Stage  Return
=====  ==============================================================================
0      round-robin find-first-set over requests of groups that are not in the pipeline, pending or locked, a held group that may go ahead first, made with and without the group of admission's send of the cycle, each with its non-empty row and start class, the send selecting one, or else a refresh of the walk in stage 4, read the return copies of *E_g* and both charge sums
1      choose the first unpaused class with a non-empty list (any class when draining) at or below the start class, or the highest one (a refresh keeps the walk's class, a drain refresh takes the first class after it), read its head, head select and tail, class differences
2      partial sums, forward the tail writes, the offset of *E_g* ahead of ``now``
3      total, read link and payload of the head, or of the successor of the stage 4 head for a walk step, read the return copy of *I_s*
4      compare with *R* (a step adds the charge of the head ahead of it), forward the link writes, start a step, start ⌈\ *w* · *I_s*\ ⌉
5      decide, write the new head (or clear non-empty), arm the timer, move the start class
6      charge the head under the contract in force, add the charge, write the return FIFO
=====  ==============================================================================

Passes of different groups overlap, so the pipeline starts one pass per
cycle, and a group is not taken again while it is busy. A pass that will send
its head can walk on along the same list, one head per cycle. In stage 4 it
starts a step on the successor of its head when all of these hold:

- the head is not the tail that the walk's last read saw in stage 4, so a
  walk never sends an entry that reached the limiter after it read its
  group state (a draining walk follows the tail as it stands in stage 4)
- the element in stage 4 passes its own test, its class is not paused and no
  commit of the group is pending
- the charge of its head, read from the payload RAM, fits in the room left
  (``now`` + *R* − *E_p*)
- the output FIFO has space for the step and for everything in the pipeline

The step takes the stage 3 slot, and a pass found there goes back to the
request set. A step does not take the projection pipeline. Its *E_p* is the
*E_p* of the element ahead of it plus that element's charge, so a walk counts
its own heads exactly, unless it takes a refresh (below). A step is sent
only when the element ahead of it was sent in the previous cycle, so a list
leaves in order. A draining walk skips the room test.

A walk that only counted down the room of its first read would stop while
departures are still retiring its group's charges, and the next pass of the
group decides seven cycles after the walk's last head. The walk therefore
reads its group state again while it runs:

- A cycle that takes no pass while a walk step is in stage 4 takes the
  walk's group as a refresh. The refresh reads *E_g*, the full flag, the
  charge sums and the list tail as a pass does, for the walk's class, and
  runs the projection up to stage 3.
- A refresh is of use only while no unpaused class above the walk's own has
  a parked entry. One that finds such a class marks the walk, whose end
  then asks for a pass instead of arming a timer.
- When a usable refresh reaches stage 3 as its walk spawns a step, the step
  takes its projection, its *E_g* offset and ``now``, and its tail. The
  step's room is the refreshed room less the walk's sends broadcast in that
  cycle and the one before and less the charge of the head in stage 5, so
  the walk goes on as long as the group can send. Admission parks the
  entries of a group in a walk, and a counted admission send in that cycle
  holds the step as over all the same.
- A refresh that meets no step of its walk in stage 3 is dropped there. A
  refresh asks for nothing, reserves no room in the output FIFO and leaves
  the round-robin pointer where it is. It is not a pass for the return-pass
  bound.
- A draining walk takes a refresh from every element in stage 4, for the
  first non-empty class after the element's own. A refresh that reaches
  stage 3 while the element in stage 4 holds the last head of its list, for
  a class after that element's, follows it into stage 4 as a step on its
  own list when the output FIFO has space. The drain thus moves from class
  to class with no gap. A class after every class the walk has served is
  one whose head no element ahead of the refresh can remove.

A head is charged in stage 6 under the group contract in force at its send,
from its wire length and the interval read in stage 3 (a third copy of *I_s*
in the group limiter). The charge stored at admission differs only when a
commit of the group came after the head's admission. The step behind such a
head was decided on the stored charge, so it is cancelled and the group asks
again, and the next pass reads the sums with the new charge. The step
decision in stage 4 keeps the stored charge, which is the recomputed one for
every head admitted under the contract in force.

The last element of a walk decides what follows:

- sent with *E_p* plus its charge still within *R*, or draining: a return
  request, and the start class moves to the class after the walk's own. A
  drain pass starts from class 0, so a disabled group drains its lists in
  class order.
- sent without room, or not sent because *E_p* lies beyond *R*: a return
  request when a class above the walk's own had a non-empty unpaused list
  at stage 1, otherwise a timer, when none is armed, by the rule below, or
  a return request when the armed timer is stale. The start class goes back
  to class 0.
- not sent because of a pending commit or a paused class: a return request

A pass serves one class, and the start class of its group keeps one busy
class from taking every pass. A class with steady traffic finds its list
non-empty at nearly every pass, and if
passes always took the highest class the classes below it would never be
read, even with the group able to send them within *R*. With the start
class the next pass goes to the next non-empty class after a walk that
ended with room left. A walk that ends without room leaves every lower
class over as well, so the next pass starts again from class 0. It asks at
once when a higher class is waiting, because that class's projection
leaves out the walk's charges. The timer is therefore armed only from the
highest waiting class, whose *E_p* is the earliest of the group.

A timer that fires later than the time at which the group can send holds
its parked heads, and a wheel entry cannot be moved, so the timer is set to
the earliest time that no later event can bring forward:

- *E_g* beyond ``now`` + *R*: a timer at *E_g*. *E_g* only grows (a
  departure, a commit and the stamp floor all keep it or raise it) and the
  charges are never negative, so no later event lets the group send before
  *E_g* − *R*. A pass started by the timer checks the charges again.
- *E_g* within ``now`` + *R* and charges at most *R* (*E_p* less the part of
  *E_g* ahead of ``now``): a timer at *E_p*. Such a timer lies at most *R*
  ahead, and it is marked tight, so every departure update of the group asks
  for a pass while it is armed. A later event can bring *E_p* forward, and
  then the tight timer is marked stale (see Timers).
- charges above *R*: no timer. Time alone never reduces the charges, and
  every departure update and bounce retire of a group without a timer asks
  for a pass, as does a raise of *R*.

A step that sends takes the charges after its head. The offset of *E_g* is
taken at stage 1 from the same read as the projection, and the test of the
charges compares the stage 5 slack (*R* plus that offset less the total)
with the head's charge, as the room test does.

A group is not taken while it is in the pipeline, while one of its heads
waits in stage 6, or while admission holds a charged send of it in its
output FIFO (a ring of the groups of those sends), so a later entry of the
same list cannot reach the scheduler first through a return. A head's
charge is added in stage 6, and a read in the next cycle sees it, so a new
pass never misses the charges of the group's earlier heads. Heads that wait
in the return FIFO do not hold back the next pass, whose heads enter the
same FIFO behind them. Admission parks a new entry while heads of its own
list are in stage 6 or the return FIFO, so it never overtakes them. Their
charges reach its decision through the sums and the forwarding, and the
other lists of the group do not hold it.

A group that has a return request while admission holds a charged send of
it is held for admission, which sees all its lists as non-empty from the
next cycle until its pass is taken.
Otherwise admission can send entries of one class of the group back to back,
and the ring then keeps the group out of the return pipeline while its
other classes stay parked within *R*. With the group held, no new send of
it enters the admission FIFO, and the pass is taken once its sends have left.
The round-robin pointer may have passed the group in that time, so a held
group that the pointer passed is taken ahead of the others once it is
ready, and that take leaves the pointer where it is. A held group whose
last admission send was charged at most *R* is taken ahead too, because its
pass can still find room. Any other held group waits for its turn. Its pass
would come right after its own admission send and mostly find no room, and
with many over-rate groups such passes take the return pipeline's slots
from passes that send (``top_park_s3_burst64``).

An append that meets the removal of the last entry of the same list in
stage 5 becomes the new head, and the list stays non-empty. The head of a
pass needs no forwarding, because a list that was non-empty at stage 0
changes its head only by its own walk while the group is in the return
pipeline.

Bounce
~~~~~~

A command returned with ``bounce`` = 1 enters the merge and takes the
admission pipeline as a push to the head of its (*g*, *c*) list, keeping its
due date, tie stamp, charge and descriptor. Its charge is retired at the
merge, and the retire asks for a return pass. The bounce is not taken while its group is in the return
pipeline, and from the merge to the push the group is locked out of the
return pipeline, so a push and a removal never meet on one list. A returned
pick with ``bounce`` = 0 goes straight to its heap with its charge, which
stays counted.

Timers
~~~~~~

The timers run on a second ``cbtm_wheel`` with ``NUM_GROUPS`` nodes. The
group number goes in the queue field and *E_p* (or *E_g*) in the eligible
field, and the wheel releases the timer the release lead ahead, as for
queues. Only the return side arms timers, from its pipeline and from
departure updates. The armed flag is set when a
timer enters the arm skid buffer and cleared at its release, which puts the
group on the request set. A timer waits in the skid buffer as an offset
and the ``now`` it counts from, and gets its time when it leaves it, so the
adder stays off the arming path. A pass arms four or more cycles after its
read, so its timer counts from the ``now`` of stage 1, which the pipeline
carries with the offset of *E_g*, and the timer lies at *E_p* or *E_g* as
read. A departure arms with the ``now`` of its update. The timer then waits
in an insert register, which fixes its time as it is loaded and holds the
offer to the wheel stable until the wheel takes it. A timer that the wheel
takes late fires early at worst, and the return pass it starts checks the
projection again. The offset is capped at 2\ :sup:`43` − 1 ticks, inside
the wheel's reach.

A tight timer is late once its group's *E_p* moves forward, and the wheel
cannot move it. It is marked stale, until it fires, by any of these events
of its group:

- a departure update, a bounce retire, or a head charged at stage 6 with
  another charge than the one it was admitted with
- a change of the pause mask (every tight timer)
- a new entry parked in a class above the one that the timer was set for

A retire or pause change between the take of a pass and its arm marks the
timer of that pass stale in the cycle after the arm, because the pass read
the group before it. A pass that wants a timer for a class above the one
the armed timer was set for marks it stale too, which covers an entry
parked while the pass ran. Admission sees a group with a stale timer as
having none, so a park asks for a pass. A return pass that wants a timer
for such a group asks again instead of arming, and the group is passed in
turn until the stale timer fires and frees its wheel node.

Scheduler port
~~~~~~~~~~~~~~

The merge register (fast path), the admission FIFO and the return FIFO share
``to_sched``. Returned heads and the admission side take turns, a side whose
FIFO is full goes first, and an offer not taken keeps the port until it is.
Charges were added at the send decisions, so the port adds nothing.

Commits and disable
~~~~~~~~~~~~~~~~~~~

A group commit is recorded in the pending RAM in the cycle the register
block offers it (the cycle before its write response), and the pending flag
is set, so ``group_commit_ready`` is high whenever the init sweep is done.
A later commit of the same group replaces it, and the generation grows by one
at the switch. The limiter counts per group the picks whose lookup found no
commit pending and that have not yet departed (``upd_valid``) or come back
(``returned``). Dispatch carries the lookup's pending flag on both, so the
count leaves out the picks made while the commit waits. Those go back at
their load and never write the group state, so the switch does not wait for
them, and a busy group, or a disabled one with an entry in the heaps for
every queue, is switched as soon as the commands picked before the record
have left. A pending group with a zero count that is neither in the return
pipeline nor under a scrub visit is switched, and then put on the request
set. The search takes such groups in round-robin order from the one after
the last switched, so a group whose commits follow each other closely cannot hold
back the others. A group that stays ready is switched after at most one
switch of every other pending group, and the specification's commit bound
allows 8 cycles for each. A commit recorded during its own group's switch
keeps the group pending for another switch.

The switch reads the old state and contract and writes the converted state
five cycles later. The raised *E_g* is registered before the write, so the
write port and everything that forwards it start from flops. A departure of
the group in that time drops the write, and the group then stays pending
and is selected again. A pick in that time, including one in the write
cycle, reads the pending flag and the old contract, so it goes back at its
load and needs no cut. Every lookup that can lead to a departure is
therefore either before the switch or after it.

A lookup takes the pending flag in its pick cycle, which is still set in the
cycle of the write, so a pick answered with the old contract always reads
``rsp_pending`` = 1. While a commit is pending new entries of the group park
and no pass of the group sends a head. A disabled group's passes drain its
lists in list order without the *E_p* test, with charge 0, in all classes.

``GROUP_STATUS`` is answered on ``group_status_*`` two cycles after the
request. The pending flag and the generation from the side copy are both
taken in the read cycle, so a read in the cycle of the switch write answers
pending with the old generation, and a later read answers not pending with
the new one.

Budget
~~~~~~

With every group over its rate each packet costs one admission with an
append, one timer insert (armed by the departure update) and release, and
one returned head, so the
admission and return pipelines, the timer wheel and the tail RAMs each carry
about 0.93 operations per cycle at 64-byte line rate. A walk returns one
head per cycle for one group, so a single group can take the whole link when
its room allows. The overhead above one element per packet is the passes
that fail after a timer (a timer at *E_g* fires before the charges allow a
send when the group has entries in the heaps), the passes of departure
updates of groups without a timer or with a tight one, and the passes that
lose their slot to a step. The measured figures are in ``doc/known_issues.rst``
and the README (``make test-top_park_s3``, ``make test-top_park_r2``).

Reset
~~~~~

Reset clears the flops (non-empty, head select, timer armed, requests,
in-return, pending, enable and in-flight counts), so no list RAM is read
before it is written. The init sweep clears the charge sums.

Checkers
~~~~~~~~

``cbtm_group_checker`` keeps a shadow of the parked queues and list lengths
and asserts that no queue is parked twice or returned without being parked,
that a list's non-empty bit matches its length after every change, that no
class owes a negative charge in a read of the admission reader made after
the init sweep, and that a group never
has two timers. It keeps its own charge sums per group and class from the
send broadcasts and the retires, and checks them against the admission
reader in every cycle. It follows every queue from its arrival to its heap
insert, and checks that the last entry of a group and class to reach the
port carries all the charge still decided for it, that lists give up their
entries in stamp order from the head, that every charged send of admission
(merge ops) and of the return side had *E_p* − ``now`` within *R* on the
state of its read (for a walk step, the read of its pass or of the last
refresh it took), and that a group within *R* with parked entries starts a
pass within the return-pass bound of ``doc/interface.rst``, with the one
exception listed in ``doc/known_issues.rst``. It also asserts that a
commit is switched only with no counted pick of its group in flight, and
that a pick in the switch cycle is answered with ``rsp_pending``.
``cbtm_location_checker`` follows every queue through the wheel, the group limiter, the parked lists,
the heaps and dispatch, and counts a claim of the early lane as the entry's
arrival in the limiter. ``cbtm_group_admit_checker`` asserts that an early
op finds its calculator result at stage 5, that no copy of a claimed entry
reaches the merge before its claim or is dropped without one, and that the
merge never waits behind two early ops in a row. It also keeps its own
*E_g*, full flag and owed charges per group and class from the write port,
the send broadcasts and the retires (writes and retires one cycle later than
sends), and checks every early decision of an enabled group against the
projection computed from them. The check is skipped for six cycles after a
change of the pause mask, because the projection takes the mask stage by
stage, and for two cycles after a change of ``release_lead``, because the
decision takes *R* from stage 3.

Departures from the reviewed plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- *E_p* counts only the unpaused classes of the entry's class and above. The
  plan summed every unpaused class, which let a starved lower class hold back
  the higher ones.
- The plan's pipeline stayed on one group and sent heads until *E_p*
  failed, which cannot overlap passes of different groups. Passes of
  different groups overlap, and a pass walks on along its list only while
  the head in stage 4 leaves room for the next one, so no failing element is
  needed after a send.
- A group whose heads are in the return pipeline up to stage 6 is not
  taken again, so that no pass misses a charge, and admission parks a new
  entry while heads of its own list are on their way to the scheduler, so
  that no entry overtakes an older one of its list.
- A timer is never set from a projection that a later departure can bring
  forward by more than *R*. It is set at *E_g* while *E_g* lies beyond *R*,
  at the projection only while the charges are at most *R*, and not at all
  otherwise, and admission asks for a pass instead of arming one. The plan
  set every timer at *E_p*, which held the heads of a group with burst room
  after a departure retired a large charge.
- The heads are kept in two RAMs with a select flop per list, because
  admission and returns both write heads in one cycle.
- Charges are added at the send decisions, not at the scheduler insert
  port, so an entry waiting in an output FIFO is already counted. Admission
  and returns can both send in one cycle, so each adds into a bank of its
  own. The sums are 51 bits with three copies per bank, because the adder
  needs a read port of its own.
- The projection forwards the sends decided after its charge read, and an
  admission entry parks when a counted return send of its group falls in
  its decision cycle or a return element in stage 5 counts its class.
- A bounce takes the admission pipeline, which does the push, and locks its
  group out of the return pipeline from the merge to the push.
- A returned head is charged again at its send, so a commit between its
  admission and its return changes its charge. A drained entry goes out with
  charge 0.
- A departure update also asks for a return when its new *E_g* lies within
  *R* or the armed timer is tight.
- Departure writes of a disabled group are dropped.

Groups at the link rate (planned)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Enabled groups of 64-byte frames whose rates sum to the link rate miss the
99.5 % target in ``top_group_util_4x50g_peak50``, and the return walk limits
a single group (``top_group_util_1x200g``). The changes below are proposed
for review and are not built, except the admission rule.

With a group peak of 200 Gb/s each group has eight queues, and each queue
comes round once per 40 cycles. While admission parked every entry of a
group with heads anywhere in the return pipeline, nearly every entry went
round the return path, and a group sent 0.2 packets per cycle against the
0.2325 of 50 Gb/s. Admission now parks an entry only behind its own list,
on the returned heads of that list and on a return element that counts its
class (see "Admission" and "Projected group eligibility"), and
``make test-top_group_util_4x50g_peak200`` measures 100.00 %.

A pass that loses its stage 3 slot to a walk step still goes back to the
request set. We propose that it wait in a register beside stage 3 until the
walk ends, for a few cycles at most. It would go back to the request set
when its group gets a commit pending, the pause mask changes or its wait
runs out, and add the counted admission sends of its group in every cycle
it waits (G2).

With a group peak of 50 Gb/s a group can send once per 21,504 ticks. Picks
follow due dates across the heaps, and a return walk inserts the heads of one
group in consecutive cycles, so commands of one group reach dispatch back to
back. Presented in pick order, each is stamped at its group's *E_g* and
leaves a gap of three frames on the wire. The gaps push the wire end ahead of
``now``, every group's *E_g* follows it beyond *R*, and admission then sends
one head per group at a time. A trace of ``top_group_util_4x50g_peak50``
(seed 283, simulation cycles 25,000 to 25,400) showed the wire booked 35 to
47 cycles ahead, every *E_g* 38 to 49 cycles ahead and one to three commands in
dispatch, with each group sending a burst of two or three heads about every
25 cycles. Bouncing such commands at the load (38.65 %), sending them back
to their heaps (58.9 %) and the earlier plan of a gap fill over the four
oldest waiting commands (37.32 %, because a command with a far *E_g* still
loaded at once and pushed the wire end 47 cycles ahead) were tried on copies
and not kept.

We propose that dispatch hold such commands back between the waiting
commands and the next stage (G6 in ``doc/design_review.rst``):

- A buffer of four held commands sits in flops beside the group state copies
  it follows. In each cycle the oldest held command and the oldest waiting
  one are compared with the booked end *C*, the later of ``now`` plus two
  cycles and the end of the presented frame and the next stage, both placed
  at their floors.
- A candidate's group floor is raised by the peak end of a command of its
  group that is presented, in the next stage or departed one cycle back,
  because the state copies see a departure two cycles after it.
- A waiting command of an enabled group whose group floor lies beyond *C*,
  or whose group already has a held command, is held instead of taken. Run
  packets and commands with a waiting commit are never held.
- A held command leaves when its floor fits under *C* or comes within three
  cycles of ``now``. Held commands of one group leave in pick order, and
  those of different groups need not. Every held command is checked against
  the lookahead in every cycle and sent back as a bounce when its group
  floor lies beyond Λ, and every held command of a paused class is sent back
  at the pause cutoff (G8, G11).
- A later command passes a held one only when its floor fits under *C* and
  it ends on the wire by the held command's floor (review G4, G7). The
  specification states the exception in port terms: a command *Y* is
  presented ahead of an older *X* of another enabled group only when *X*'s
  floor, taken after every departure before *Y*'s presentation, is at or
  above the stamp of *Y* plus its wire time (G10). The floor of the next
  stage includes the departure of the presented command of its group (G9).

A copy of the RTL with this buffer, without the last condition, reaches
78.04 % in ``top_group_util_4x50g_peak50`` with no model or checker error,
and leaves the other four ``top_group_util_*`` tests, ``top_latency``,
``top_park_r2`` and ``top_park_over`` at their figures, but lowers
``top_park_s3`` from 96.93 % to 96.64 %. In the same trace
window the wire is then booked at most two cycles ahead, every *E_g* lies
two or three cycles ahead and dispatch holds seven or eight commands. The
rest is lost to the eight-command limit of dispatch, because four held
commands and a waiting one of a held group stop the picks. Letting a take
and a hold share a cycle and dropping the three-cycle release gave 57.06 %,
because the wire again ran 47 cycles ahead. The buffer is not kept, since
it misses the target, its choice logic is a long combinational chain that
has not been through synthesis, and the specification would need the order
exception before the model could judge it.

Same-queue runs (planned)
-------------------------

This section is the plan for same-queue runs. It has been reviewed twice
(``doc/design_review.rst``, rows U1 to U5, R11 and R12). The descriptor store side
(release and read requests, ``more`` in the response) and the queue state
table side (exact feedbacks, the resume op, run seed writes and the scrub
skip) are built as described under "Reading ahead" and "Feedback of a run
packet". The chain step, the slot ranking and the slot's descriptor ring
are built as units of their own (``cbtm_run_chain``, ``cbtm_run_rank`` and
``cbtm_run_ring``, see "Chain step and ranking as built" and "Ring as
built"), with unit tests and synthesis figures. The descriptor store
returns the second link, its valid bits and the run number of a read as
described under "Reading ahead" (row R11 of ``doc/design_review.rst``). The
slot control is built and wired to dispatch and the top level with the
differences listed under "Slot control as built". The slot side of the
second link is built, and so are the ring RAM and the window, with one RAM
for the 16 slots (see "Ring as built"). A backlogged
queue that keeps winning is served from a run slot in dispatch, so its
packets no longer go around the 16-cycle loop through the queue state table,
the route FIFOs and the scheduler. The slot reads the queue's next linked
descriptors ahead, without popping them, and its next packet competes at the
pick with the scheduler's root. A run pick pops its descriptor and goes down
the ordinary pick pipeline (group lookup, wire reserve, command RAM, next
stage, output). Nothing after the pick changes except the stamp unit, which
takes the queue's eligible time from the previous departure in the same way
as it already takes the group's.

Every departure of a run still sends a feedback to the queue state table.
The feedback carries the exact state after the departure, computed by the
stamp unit, and the table writes it without using the times it reads. A flag
on the feedback tells the table that the slot holds the queue's next packet,
so no entry is formed and entry-out stays set. The table therefore always
holds the exact state, and a run can be ended at any point by letting the
table form the next entry.

Storage
~~~~~~~

There are 16 run slots (``RUN_SLOTS``). The count comes from the throughput
argument below. When no slot is free a queue takes the normal path. A slot
keeps in flops what it must show or use in every cycle: its control state,
a window of its next unpicked entries, its chain, and its exact and group
registers. The slots are built in eight blocks of two (``cbtm_run_block``),
and each block keeps the ring bodies of its two slots in one RAM.

=========================  ======================  =====  ===========================================================
Structure                  Depth × width           Kind   What it holds
=========================  ======================  =====  ===========================================================
run seed                   8,192 × 195             RAM    *S*, full flag, τ, *I_s* and *I_p* of each queue, as in the state copies
ring RAM                   8 × 32 × 185            RAM    per block, 16 entries per slot: descriptor records read ahead (handle, length, link with next length, link valid) with *P_s* and *P_p*, from the response to the departure
slot control               16 × about 170          flops  queue, class, group, generation, run number, state, idle count, ring pointers, rewind count, the next two descriptors to read and the count behind them, stop, final and hold marks
entry window               16 × 6 × 185            flops  the slot's next six unpicked ring entries, each with its ring index
chain registers            16 × about 1,570        flops  provisional *S̃*, *Ẽ*, *Ẽ* − τ, *Ẽ* − *S̃*, the departure bound, the precomputed step operands and the second stage (``cbtm_run_chain`` without its input registers)
restart products           8 × 9 × 108             flops  per block, *P_s* and *P_p* of every picked, undeparted run packet of its slots
exact registers            16 × 112                flops  *S* and *E* after the last departure of the slot's queue, from the stamp unit
group registers            16 × 96                 flops  *E_g* of the slot's group, and the group peak products and charges of its picked run packets
=========================  ======================  =====  ===========================================================

The seed RAM is a third copy of part of the state word. It sits in dispatch
and is written by the queue state table in every cycle in which the two state
copies are written (write path and init sweep), so it always equals them.
Dispatch reads it at every pick. The only write that can meet an entry
between its formation and its pick is a scrub clamp, which changes no result.

Each ring has four pointers: read, picked, popped and departed. Entries
between picked and popped were popped by an earlier pick and sent back by a
pause or a bounce. One shared pair of ``cbtm_calc_mult`` multipliers forms
*w* · *I_s* and *w* · *I_p* for each read response (one per cycle at most).
The record and link of the response wait beside the multipliers, and the
whole entry is written two cycles after the response. Every entry is
therefore written once, and a ring RAM takes at most one write per cycle.
A reread of the last entry (see "Reading ahead") is a response like any
other and writes that entry again.

Each slot has a two-bit run number, stepped at every allocation. It goes out
with every read (``read_run``), comes back in the response, and waits beside
the multipliers with the record. A response, ring write or window load whose
run number is not the slot's present one is dropped. A slot can therefore be
given to a new run in the cycle after its old run ends, with reads of the
old run still in flight.

The window holds the entries from the picked pointer on, in ring order,
each with its ring index. It is filled in two ways:

- Direct load. An entry whose ring write falls inside its slot's window is
  loaded into the window in the same cycle, so a window fills without RAM
  reads while the ring is short.
- Refill. A pick shifts the window by one, and the entry six places behind
  the picked one is read from the ring RAM, but only when that entry was
  written at least one cycle before the refill read. An entry written later
  is still to come by a direct load. The slot decides this from its pointers
  in registers.

A refill word carries its ring index and the slot's rewind count, which
steps at every rewind. The word is dropped when its entry was loaded
directly since the read, when the entry is no longer inside the window, or
when a rewind came after the read. The direct load wins in a cycle with
both. A rewind empties the window and refills it from the rewound entry, one
entry per read, and the refills requested before it are dropped by the
rewind count.

A ring RAM has one read, and one pick is made per cycle at most, so pick
refills never compete with each other. Rewind refills take the cycles
without a pick refill. Run picks are paced by the wire, at most 0.93 per
cycle over time with 64-byte frames, so a rewound window is full again
within about 90 cycles even while other slots are picked at the line rate.
The rewound slot can be picked as soon as its head is in.

A pick is decided late in its cycle, so the refill read is issued in the
next cycle from registers, and the word is loaded into the window one cycle
later. An entry is usable three cycles after the pick that requested it.
The chain needs the products of a packet four cycles before the pick of the
packet after it (operands one cycle ahead of the step, *D̃* two cycles after
it, and the ranking register), which is three entries behind the head when
the slot is picked in every cycle. The window must therefore hold the head
and the three entries behind it in every cycle, while the entries requested
by the last two picks are still on their way, which makes six. A slot picked
in every cycle then finds its head for the pick, and the chain finds its
operands, in flops in every cycle.

The chain step stays in each slot. Forward steps follow picks and number at
most one per cycle, but a restart steps a slot's picked, undeparted packets
at one per cycle, restarts of different slots overlap, and the
specification's lower bound of the run due date rests on a restart that
waits at most nine cycles. A stepper shared by the slots would make a
restart wait for every other one. The restart's operands are shared within
a block instead. Dispatch holds at most nine commands, so the products of
every picked, undeparted run packet of a block fit in one file of nine
entries, written at the pick from the window and freed at the departure or
a rewind. Each slot reads its own packets from it in pick order through a
mux of its own. The chain's input registers go, because its operands now
come from flops.

The slots then hold about 3,060 flops each (window 1,110, chain 1,570,
control 170, exact and group registers 208), about 49,000 for the 16 slots,
plus 7,776 in the restart files and 60 in the ranking, against about 84,400
with the rings in flops. The ring RAMs hold 47,360 bits. The chain's
precomputed operands, about 1,300 flops per slot, are the largest part
left. The figures are estimates from the unit syntheses in
``doc/synthesis.rst`` and the widths above. They are to be measured with
``make synth-unit`` once the slot is built.

Each block is a layout block of its own (see "Layout blocks of the reduced
build"). Its estimate is about 42,000 cells for two slots, taken from the
16,615 cells of the chain alone, the window with a select cell per bit, the
restart file and its two muxes, and the slot control. Four slots in a block
would pass 60,000 cells. The remainder of dispatch gains the ranking
(4,784 cells alone), the shared multipliers and the read arbiter on its
measured 40,170 cells. A block's ring RAM (32 × 185) is built by the RAM
wrapper from five 32 × 46 register files, 40 in all, which is part of the
wrapper change of row H3 of ``doc/design_review.rst``.

The slot outputs to the ranking, the pick and the read arbiter come from
flops, and ring entries enter a block from the registers beside the
multipliers, which suits the block edge. The path from a read response to
the next read request must not cross it, so each slot's two known
descriptors sit in the remainder beside the read arbiter, and the block
gives them the slot's read permission and count behind from registers.

Ring depth
~~~~~~~~~~

The ring keeps 16 entries (``RING_DEPTH``). It must hold every descriptor
that its slot has read and not yet seen depart:

- Popped and not departed. Dispatch holds at most eight picked commands and
  the presented one, so one slot can have nine. Packets sent back by a pause
  or a bounce are among these nine. They were popped at their picks and stay
  in their ring places, and later picks take them again before any fresh
  entry, so a send-back never raises the count.
- Read and not picked. A descriptor read in cycle *r* is answered at
  *r* + 2, and its entry is written with its products at *r* + 4. Its
  step runs at *r* + 6, the next packet's *D̃* and gates are ready at *r* + 8,
  and that packet can be picked at *r* + 9. A slot that is picked in every
  cycle therefore reads eight descriptors ahead of its picks.
- An entry is freed at the departure, because the command carries its
  products to the exact lane, so a departed packet needs no ring entry.

In unobstructed flow a command takes five cycles from its pick to TVALID,
and the handshake comes with it, so a lone queue at the line rate has about
six entries popped and eight read ahead, 14 in all. The ring needs at least
ten for correctness (nine popped and one to read into). With 16 the line-rate
case keeps its full read-ahead. During a TREADY stall nine popped entries
leave seven for reading ahead, which only delays the first picks after the
stall, because no pick can be made before a popped command departs. We keep
16 because a smaller ring caps that case: with 12 entries a lone queue would
read six ahead and make six picks in eight cycles, below the 0.93 picks per
cycle of 64-byte frames at 200 Gb/s. The flops and RAM bits of the slots
are given under Storage.

The depth does not make the line rate reachable by itself, because the slot
must also read one descriptor per cycle. Following one link per read, it
could read one every two cycles at best (a read is answered two cycles after
its handshake), which caps a run at about 107.5 Gb/s with 64-byte frames
(84 wire bytes). With the second link of "Reading ahead" a slot keeps two
reads in flight, and the response of each names the descriptor for the read
issued in its own cycle, so the slot reads one descriptor per cycle. A read
still waits in a cycle whose pick pops a heap head. The slot then issues the
waiting read one cycle later and keeps its two reads in flight, so only that
cycle is lost.

Ring as built
~~~~~~~~~~~~~

``cbtm_run_ring`` keeps one slot's pointers (departed, picked, popped,
written), its read-ahead state and its window, and makes the slot's read
requests. The ring bodies of all 16 slots sit in one RAM
(``cbtm_ram_1r1w``, 256 × 185, addressed by slot and ring index) in
``cbtm_run_reads``, beside the read arbiter and the shared multipliers.
One RAM is enough because every cycle has at most one read response and at
most one pick. It takes the place of the plan's eight RAMs of 32 × 185 in
blocks of two slots.

Read-ahead works as follows:

- A start takes the new head and ``more`` of the starting pick's pop
  response as the first known descriptor. The ring keeps up to two known
  descriptors that it has not read, and reads the first of them while it
  has room.
- Two reads can be in flight. The store answers each two cycles after its
  handshake, so the ring follows its own reads in a two-stage pipeline and
  takes the response in its slot from the registers of that pipeline. A
  response adds the descriptors named by its valid link and second link
  that the ring does not know yet.
- When nothing is known, the descriptor to read comes straight from the
  response of this cycle (the second link of the read two places back, or
  the link of the last one). The decision uses only the count behind that
  went out with that read, so the request's valid bit comes from registers.
  A backlogged queue is therefore read at one descriptor per cycle.
- ``read_behind`` is the last ``more`` less the fresh picks whose responses
  have not come back, less the entries read and not popped, less one for
  the descriptor read. It is floored at zero and saturated at 31.
- When the response of the last entry shows no valid link, the ring reads
  that entry again once a later ``more`` shows a descriptor behind it. When
  a pick pops the last entry first, the ring follows the new head named by
  the response of the last outstanding fresh pick.
- A finish drops the entries that were only read and marks the reads in
  flight, whose responses are then ignored. A response is also checked
  against the slot and the run number (``read_run``), which steps at every
  start.

Storage works as follows:

- Every response, a reread included, enters the shared multipliers of
  ``cbtm_run_reads`` with its record, link, ring pointer and run number.
  Three cycles after the response the whole entry (record, link, next
  length, link valid bit and both products) is written to the RAM in one
  word. The ring whose slot and run number match accepts the write, so a
  write of an earlier run is dropped. There is one write per cycle at most.
- The link found by a reread reaches the window with that write, so a pick
  of the entry in the three cycles before it still pops, which is safe.
- The window holds the eight entries from the picked pointer on
  (``RING_WINDOW``), each with a valid bit, in a shift register that moves
  by one at every pick. The head is window entry 0, and the chain's
  look-ups read entries 0 to 7. The
  products of the last picked entry are kept beside it, because a step can
  still need them after the pick.
- Direct load. A write whose entry falls inside the window after this
  cycle's pick is loaded into the window in the same cycle. A ring that is
  still short fills its window this way without RAM reads.
- Refill. A ring asks for the first window entry that is not valid and not
  requested, if that entry was written to the RAM before this cycle. The
  request is formed from registers. The refill arbiter grants one per
  cycle and drives the RAM read address, and the word returns in the next
  cycle with its slot and ring pointer from registers. The ring loads it
  when the entry is still inside the window, still written and not valid
  yet. An entry loaded directly after the refill read therefore wins.
- A rewind empties the window and refills it from the rewound entry, one
  entry per granted read. A word read before the rewind still holds the
  entry that its pointer names, so it is loaded like any other. A word of
  an earlier run names an entry that the new run has not written, and is
  dropped. The full ring pointer in the word therefore takes the place of
  the plan's rewind count.

In unobstructed flow a pick in cycle *t* is refilled by a request in *t* + 1
and a load at the end of *t* + 2, so the entry is usable at *t* + 3, as the
plan has it. A pick is made at most once per cycle, so at most one slot asks
for a pick refill in a cycle. A slot picked in every cycle has six entries
of its window in flops while the refills of its last two picks are on their
way, so it can give a head in every cycle, and the chain finds the products
of the entry five places behind the head. Rewind refills of other slots
wait for a cycle in which the read port is free. The arbiter takes requests
in a rotating order, and the slot that was picked in the last cycle first.

The per-block RAMs are not built. The chain takes the products of the
entry behind the last one keyed from the window (the slot's look-up), which
covers the last picked entry and five behind it, or from the slot's restart
file for an older picked entry, and a rewound slot gets its operands again
as its window refills.

Reading ahead
~~~~~~~~~~~~~

The pop port of the descriptor store takes three kinds of request. Each uses
the dequeue side, the data and link RAMs, or both:

===========  ==============================  ===============================================================
Request      RAMs                            Effect
===========  ==============================  ===============================================================
pop          dequeue side, data and link     as today: the head is freed and replaced by its link, and the response gives the record, the link and ``more``
release      dequeue side                    the head, whose record and link the slot already holds, is freed and replaced by that link, and the response gives ``more``
read         data, link and second link      the record, the link and the second link of a given descriptor are returned, and nothing changes
===========  ==============================  ===============================================================

``more`` is the queue's depth after the pop or release, saturated at 31. The
descriptor store has it in pop stage 1 (enqueue count less the new pop count)
and registers it. The pick's pop or release goes first. In a cycle whose pick
needs no data or link read, one slot's read takes those RAMs, and the slots
take turns. A read marked urgent (``read_urgent``) that waited for a head pop
goes first in the next cycle. The store flags that cycle from a flop
(``head_stall``), and the client offers no head pop in it, so a request on
the pop port is never refused after the sweep (see "Slot control as built").

In the descriptor store a release frees the head in pop stage 1 as a pop
does, and stage 2 writes the given link as the new head. Its response carries
zero in the record fields and in ``next_len``, and ``rsp_link`` is the given
link. A read is registered at its handshake and uses the data and link RAMs
in the next cycle, which is why it is not taken together with a head pop. It
responds one cycle later.

The second link of a descriptor is the descriptor two places behind it in its
queue. It is kept in a RAM of its own (65,536 × 16 in the default build,
1R1W) and written at enqueue. The enqueue side keeps the queue's tail and the
tail before it (``previous_tail``). An enqueue of descriptor *n* that finds
the queue holding *d* descriptors, after a pop or release of the same cycle,
writes:

- link[tail] = *n* with its length when *d* ≥ 1, as today
- second[``previous_tail``] = *n* when *d* ≥ 2, in the same cycle, on the
  second link RAM's write port
- ``previous_tail`` = tail and tail = *n*

With *d* ≥ 2 the last two descriptors of the queue are the tail and the one
before it, so the write lands on a descriptor that is still in the queue. With
*d* < 2 the old ``previous_tail`` may already be popped and handed out again,
and it is not written. A pop or release writes neither link RAM. The second
link RAM is read only by reads, in the cycle in which the data and link RAMs
are, so it takes one write per enqueue and one read per read.

A read carries the number of descriptors that its slot knows to be behind
the one it reads (``read_behind``), and the store returns both links with a
valid bit each. The link is valid when ``read_behind`` ≥ 1 and the second
link when ``read_behind`` ≥ 2. The RAMs return the old word when an enqueue
writes the read descriptor's link or second link in the cycle of the RAM
access, so each such write is kept in a register, replaces the RAM word in
the response and sets that link's valid bit (a second-link write sets both).
A read therefore sees every link written by an enqueue handshaken up to the
cycle of the read. A link is never reported valid when it was not written
for the descriptor's present place in its queue, because ``read_behind``
comes from a ``more`` that counts only descriptors whose links were written
before the read's RAM access.

Read request and response, with the handshake in cycle *t*:

================================  ========================  =======  =================================================================================
Field                             Type                      Cycle    Content
================================  ========================  =======  =================================================================================
``read_valid``, ``read_ready``    logic                     *t*      handshake, ``read_ready`` is low in a cycle with a ``POP_HEAD`` request, and high with ``head_stall``
``head_stall``                    logic                     *t*      an urgent read waited in *t* − 1, and no ``POP_HEAD`` request may be offered
``read_urgent``                   logic                     *t*      the slot holds fewer than eight unpicked entries
``read_slot``                     run_slot_t                *t*      slot, returned in the response
``read_run``                      run_number_t              *t*      the slot's run number, returned in the response
``read_desc``                     desc_t                    *t*      the descriptor to read, still in its queue
``read_behind``                   more_t                    *t*      descriptors the slot knows to be behind ``read_desc``, saturated at 31
``read_rsp_valid``                logic                     *t* + 2  response, no backpressure
``read_rsp.slot``, ``.run``       run_slot_t, run_number_t  *t* + 2  as requested
``read_rsp.handle``, ``.len``     handle_t, len_t           *t* + 2  the record of ``read_desc``
``read_rsp.link``, ``.next_len``  desc_t, len_t             *t* + 2  the descriptor behind it and its length
``read_rsp.link_valid``           logic                     *t* + 2  ``read_behind`` ≥ 1, or a link or second link of ``read_desc`` written in *t* + 1
``read_rsp.second_link``          desc_t                    *t* + 2  the descriptor two places behind it
``read_rsp.second_valid``         logic                     *t* + 2  ``read_behind`` ≥ 2, or a second link of ``read_desc`` written in *t* + 1
================================  ========================  =======  =================================================================================

A slot keeps up to two descriptors that it knows and has not read. It reads
the first of them whenever its ring has room, and a response adds the
descriptors named by its valid links that it does not know yet. A read's
``read_behind`` is the last ``more`` the slot saw, less its fresh picks
since, less the descriptors of its queue up to and including the one it
reads that it has not popped.

In steady state the slot reads *d*\ :sub:`j` at *t* and *d*\ :sub:`j+1` at
*t* + 1, and the response of *d*\ :sub:`j` at *t* + 2 names *d*\ :sub:`j+2`
in its second link, which is read in the same cycle. The response drives the
request directly, through the slot's select and the slots' read arbiter,
into the store's read register, so the two reads in flight give one read per
cycle. Only the descriptor number comes from the RAM. The slot, the valid
bits and therefore the arbiter's choice come from registers. A run starts
with one descriptor known (the new head of the starting pop), so the slot
reads it at P+3, gets the next two at P+5, and reads one per cycle from then
on.

When the slot knows no descriptor behind the last one it read, which
happens only at the end of the queue, it reads that descriptor again once a
later ``more`` shows one behind it. If that entry is picked first, the pick
issues a pop instead of a release. The entry's link and ``next_len``
are those of its own response and are never filled in from another entry's
second link. When its link is not valid, its pick pops.

A pop or release between two reads takes a descriptor that the slot has
picked, so no descriptor that the slot still reads leaves the queue, and no
link it reads changes. The descriptor that leaves keeps its words until it
is handed out again, and the slot never reads it after its pick, because a
read is never taken in the cycle of a head pop and a release names only an
entry whose link was valid.

Queues of one, two and three descriptors (*d*\ :sub:`0` first), with an
entry of *d*\ :sub:`0` picked:

- One. No link is written. The pop of *d*\ :sub:`0` shows ``more`` = 0, and
  no run starts.
- Two. The enqueue of *d*\ :sub:`1` writes link[*d*\ :sub:`0`] only. The pop
  shows ``more`` = 1 and a run starts with *d*\ :sub:`1`, read with
  ``read_behind`` = 0, so neither link is valid. Its pick pops and shows
  ``more`` = 0, and the run ends after it.
- Three. The enqueue of *d*\ :sub:`2` writes link[*d*\ :sub:`1`] and
  second[*d*\ :sub:`0`]. The pop shows ``more`` = 2. The read of
  *d*\ :sub:`1` (``read_behind`` = 1) returns *d*\ :sub:`2` as a valid link
  and no valid second link, and *d*\ :sub:`2` is read with ``read_behind``
  = 0. The pick of *d*\ :sub:`1` releases it with link *d*\ :sub:`2`, and the
  pick of *d*\ :sub:`2` pops.

An enqueue of *d*\ :sub:`3` handshaken in the cycle of that last read writes
link[*d*\ :sub:`2`], and second[*d*\ :sub:`1`] while *d*\ :sub:`1` is not
yet picked, in the cycle of the RAM access. The response of *d*\ :sub:`2`
then carries *d*\ :sub:`3` from the forwarding register with its link valid,
and the pick of *d*\ :sub:`2` releases it.

Every run pick pops its descriptor, so the pop still happens at the pick. A
descriptor that has only been read stays in its queue and counts toward the
depth limit, the shared count and ``DESC_IN_USE`` until its pick, as any
other. The release response gives the packet's ``last`` (``more`` = 0), and
the ring entry's link gives ``next_len``. A run packet was linked when its
predecessor was popped, because the predecessor's response showed ``more``
above zero, so it takes no arrival terms (the linked-packet rule of
``doc/interface.rst``).

Starting a run
~~~~~~~~~~~~~~

A slot is allocated at the pick of a heap entry when all of these hold:

- the first chain step, from the entry's *E*, the seed *S* and the entry's
  products, gives the next packet an *Ẽ* less than 80,000 ticks (16 cycles)
  after max(*E*, ``now``), by both the peak term and the bucket term
- for an enabled group, the pick's group lookup shows *E_g* within *R* of
  ``now``
- the pop response shows ``more`` of at least one, and a slot is free

The pick itself is unchanged. The seed read is issued at the pick and
returns one cycle later, the step is made at P+1, and the slot is allocated
at P+3, once the pop response (P+2) and the group response (P+3) are in.
Otherwise the packet leaves on the normal path. The bucket term keeps out a queue whose peak is fast but whose
sustained rate is slow once its burst is used up.

The short recurrence
~~~~~~~~~~~~~~~~~~~~

The queue recurrence is split in two. The provisional chain in the slot
orders the packets, and the exact lane in the stamp unit gives the values
that reach the port, the wire and the queue state table.

The chain computes, for the next unpicked packet *j* + 1 of the slot, the
values it would have if packet *j* departed at *â*\ :sub:`j`, a lower bound of
its departure:

    *â*\ :sub:`j` = max(*Ẽ*\ :sub:`j`, ``now``, *Ẽ*\ :sub:`g,j`)

    *S̃*\ :sub:`j+1` = max(*â*\ :sub:`j` − τ, *S̃*\ :sub:`j`) + *P_s,j*

    *Ẽ*\ :sub:`j+1` = max(*â*\ :sub:`j` + ⌈\ *P_p,j*\ ⌉, ⌈\ *S̃*\ :sub:`j+1`\ ⌉)

    *D̃*\ :sub:`j+1` = *Ẽ*\ :sub:`j+1` + min(max(⌈\ *S̃*\ :sub:`j+1`\ ⌉ + τ − *Ẽ*\ :sub:`j+1`, δ\ :sub:`j+1`), *H*)

For an enabled group, *Ẽ*\ :sub:`g,j` is the group's *E_g* after its last
departure plus ⌈\ *w* · *I_p,g*\ ⌉ of each run packet of the slot picked
before *j* and not yet departed. It is a lower bound because the stamp floor
holds each packet of the group at or after *E_g*, and each departure raises
*E_g* by at least its peak product. Packets of other queues of the group are
left out, which only lowers it. A disabled group contributes no term. Once
packet *j* has departed, the chain uses the real *a*\ :sub:`j`.

We do not add the projected wire end as a further bound. A command picked
before *j* can still be sent back by a pause or a bounce, and the bound would
then lie after the real departure.

The chain starts from the first packet's *E* and the seed *S*. One step takes
one cycle: the keep and restart candidates of *S̃*, their ceilings and
*â*\ :sub:`j` + ⌈\ *P_p,j*\ ⌉ are added in parallel, and the compares select.
The chain keeps its times as offsets from ``now``, as the stamp unit does, so
the floor at ``now`` is a sign test. The register *Ẽ* − τ is formed beside
*Ẽ*, so the bucket test of the next step is one compare. *D̃* and the gate
terms take a second, pipelined stage. The chain keeps the next two unpicked
packets formed and steps both again in every cycle, so their floor at
``now`` stays current and a pick in every cycle finds the following packet
ready. When the exact registers are written after a departure and differ
from the chain's values, the chain restarts from them and steps the picked,
undeparted packets at one per cycle. A mismatch seen during a restart starts
a new one when it ends. The slot keeps offering from the values it has,
which are lower bounds throughout. At the pick of packet *k*, at most eight
other picked commands are undeparted, a departure reaches the exact registers
two cycles later, and a restart waits at most nine cycles and then takes at
most nine, so the values used for *k* start from an exact state no older than
the departure of packet *k* − 32. The specification's lower bound rests on
this count.

The exact lane sits in ``cbtm_dispatch_stamp`` beside the group lane and has
the same structure. At every departure of a run queue it takes *a* and forms
*S*\ :sub:`j+1`, *F*\ :sub:`j+1` (the next packet's *E*, because it is
linked), δ\ :sub:`j+1` and the late flag. When the next command is the same
queue's and is loaded in the cycle of that departure, *E* is not formed
first. Its terms (peak end *a* + ⌈\ *P_p*\ ⌉ and the two bucket candidates)
join the stamp maximum directly, as the group's terms already do. The queue's
peak end replaces the wire end in that case, since ⌈\ *w* · *I_p*\ ⌉ ≥ 64 *w*.
Departures one and two cycles back are chained, and older ones come from the
slot's exact registers. The TUSER *E* of a run packet is the maximum of the
same terms, formed beside the stamp.

==================================================  ==========================================  ===============================================
Quantity                                            Computed in                                 When
==================================================  ==========================================  ===============================================
*P_s* and *P_p* of a run packet                     shared multipliers of the run slots         two cycles after its read response
*S̃* and *Ẽ* of the next unpicked packet             slot chain                                  one cycle per step
*D̃* and the gate terms                              slot chain, second stage                    one cycle after the step
group products, *E_g* and the group recurrence      group lookup and the stamp unit             as for every pick and departure
*E* and the stamp of a run packet                   stamp unit, queue lane                      in the load cycle, from terms
*S*, *E*, δ and late flag after a departure         stamp unit, queue lane, into the slot       two cycles after the handshake
the same values in the state word                   queue state table, from the feedback        seven cycles after the grant
==================================================  ==========================================  ===============================================

The exact values equal the normal path's because both evaluate the same rules
on the same operands. The contract is the one of the slot's generation (a
commit ends the run, below), the products are exact, the departure is the
real *a*, and the packet is linked, so *E* = *F* and *S*\* = *S*. The window
compares, the full flag and the ceilings are those of ``cbtm_calc``.

*D̃* is never later than the recurrence's *D*, because every *â* is at or
before the real departure and *E* and *D* do not fall when a departure is
later. It equals *D* when every earlier packet of the run departed at
max(*E*, *Ẽ*\ :sub:`g`). A busy wire, packets of other queues of the group,
TREADY low, a stop or a pause make a departure later than that, and the
packets stepped before it was known carry a *D̃* earlier than *D* by at most
that delay. We keep *D̃* as the run packet's due date for both the order and
TUSER, because an exact *D* would need the departure before the pick. The
specification bounds it from both sides so that the model can check it.

Chain step and ranking as built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chain step as written above has several 48-bit operations in series: the
departure bound, then *â* − τ, the bucket compare, the add of *P_s*, the
ceiling and the compare against the peak end. ``cbtm_run_chain`` keeps one
step per cycle by carrying more registers and by forming every operand that
does not depend on the chain state one cycle ahead.

- Times are signed 52-bit offsets from ``now`` (``RUN_OFFSET_W``), and bucket
  points have 16 more fraction bits. Every held register loses one cycle of
  time per clock, and every new value is formed one cycle ahead, as in the
  stamp unit.
- The registers are *S̃*, *Ẽ*, *Ẽ* − τ, the gap *Ẽ* − *S̃* with its
  fraction, and the departure bound of the last step.
- The departure bound is the later of *Ẽ* and the group bound, one compare,
  and a disabled group gives no term. A step can also be floored at
  ``now``, which the operand stage folds into the group bound. Without the
  floor the chain is the recurrence with every packet departing at its own
  *E* (the replay behind *D*\ :sup:`lo` in ``doc/interface.rst``). The chain
  reports for each step whether it kept a bucket point above bound − τ and
  whether its bound came from the floor or the group.
- The keep test is *S̃* ≥ *Ẽ* − τ or *S̃* ≥ bound − τ, each one compare of a
  register with a register or an operand. The peak test after a keep is
  gap ≥ *P_s* − ⌈\ *P_p*\ ⌉ or bound + ⌈\ *P_p*\ ⌉ − *P_s* ≥ *S̃*, and after a
  restart it does not depend on the bound at all, so it is an operand flag.
- Every outcome of *S̃*, *Ẽ*, *Ẽ* − τ and the gap is one add of a register
  and an operand, or an operand alone, and the compares select one.
- The second stage takes *D̃* from ⌈\ *S̃*\ ⌉ + τ, *Ẽ* + ⌈\ *P_s* − *P_p*\ ⌉,
  *Ẽ* + τ or *Ẽ* + *H*, chosen by compares of the gap's whole part with
  τ − ⌈\ *P_s* − *P_p*\ ⌉ and τ − *H*. It also registers the gates: *Ẽ*
  within *R*, the group bound within *R*, and *Ẽ* − *â* < 80,000 (the start
  and end test of a run).

A load takes *S* and *E* as they are. A full bucket, or one whose TDT is at
or before *E*, is loaded as TDT = *E*, which gives the same next step as the
full flag because the departure bound is never before *Ẽ*, so the chain
needs no full flag.

A shift adds a whole number of ticks δ to *S̃*, *Ẽ*, *Ẽ* − τ and the
bound, and leaves the gap. It is presented with the operands of the step two
cycles later. The operand stage adds δ to the operands that are summed with
a chain register and takes it off those compared with one, so a step in that
cycle gives the step of the moved state. Without a step the held registers
move by δ − one cycle. The recurrence without a floor commutes with such a
move, so every later value of the chain moves by δ as well.

The unit's inputs are registered before any logic, so a load takes two
cycles to reach the chain registers, and the operands of a step (*P_s*,
*P_p* and the group bound) are presented two cycles before it. A step in
cycle *t* gives the next packet's state at *t* + 1 and its *D̃* and gates at
*t* + 2. The load register adds one cycle to a restart. A restart load keeps
τ, so the due date of the step made in the cycle before the load stays
valid, while a start load marks it invalid. The restart as built and
its count against the lower bound of the specification are given under
"Slot control as built".

``cbtm_run_rank`` ranks 16 offers by class, then by *D̃* as a signed
difference, then by slot number, in a four-level tree. It takes its inputs
from flops and registers the best slot, class and *D̃*. The substitution of
the following packet's key for a slot picked in the same cycle is made
inside the unit (see "Slot control as built").

Both units were synthesized alone with ``make synth-unit``, and both close
at 3,125 ps (``doc/synthesis.rst``, "Run units alone"). Their tests are
``run_chain`` and ``run_rank``.

Feedback of a run packet
~~~~~~~~~~~~~~~~~~~~~~~~

A run feedback carries *a*, the length, *S*\ :sub:`j+1`, *E*\ :sub:`st` =
*F*\ :sub:`j+1` and δ\ :sub:`j+1` from the exact lane, and the late flag. The
feedback FIFO entry grows by about 170 bits. The write path still reads copy
1, but takes only the contract, class, group and generation from it, which no
op changes while the queue has an entry out (a commit then writes only the
pending RAM). The times come from the feedback, so two run feedbacks of one
queue in the write path at once each write exact values, and the later one
wins. A run feedback leaves a set arrival mark and a pending commit for the
final feedback, which uses the mark when the queue emptied during the run and
a packet arrived since.

Every feedback with the exact flag issues one ``CALC_RESUME`` op. The
calculator keeps the times it is given, as for a commit, applies a contract
switch when asked, and forms an entry when asked, as for an activation. A run
feedback issues it with neither, so its times pass through unchanged and no
entry is formed. The late flag does not go through the calculator. It rides
beside the op in the write path and reaches the counters at the write-back,
as a normal late departure does. The flag of a run-end op is ignored.

The final feedback and the run-end op (below) carry the same values, taken
from the slot's exact registers, and the table forms the next entry from
them after applying a pending commit. A linked packet passes *E*\ :sub:`st`
as its arrival time, which gives *E* = *E*\ :sub:`st` and *S*\* = *S*, or
*E* = max(*E*\ :sub:`st`, ⌈\ *S*\ ⌉) with *S* after the switch. A packet of the arrival mark
passes its own arrival and takes the arrival terms. When the queue is left
empty and unmarked, the op forms no entry and entry-out is cleared.

The table's checker asserts that the class, group and generation read for a
run feedback equal those of the entry that started the run (the slot copies
them from it), that no entry is formed and no contract switched for a run
feedback, and that only feedback and resume ops form entries on the write
path. The check that the carried *E*\ :sub:`st` equals the *E* used at the
load of the next run packet belongs to dispatch.

Competing at the pick
~~~~~~~~~~~~~~~~~~~~~

A slot offers its next packet while:

- its descriptor and products are in the ring and *D̃* is formed
- *Ẽ* is within *R* of ``now``, the rule by which the wheel releases entries
- its class is not paused, and no stop or run end is marked
- the group's *E_g*, plus the charges of the slot's picked run packets not yet
  departed, is within *R* of ``now``

These terms are registered one cycle ahead. The slots are ranked among
themselves one cycle ahead as well, by class and *D̃* in a four-level tree.
Each slot enters the tree with its next packet's key and, when it is picked
in the current cycle, with the key of the packet after it, which the chain
already holds. In the pick cycle the best slot is compared
with the registered ``picked.data``, and it wins when its class is more
urgent, or when the class is equal and *D̃* is smaller. On equal due dates
the heap entry wins, because a run packet counts as the newest insert. Two
slots with equal class and *D̃* go in slot order, which the specification
leaves free. When a slot wins, ``picked.ready`` is low and the root stays in
the scheduler's output slot, and the slot's entry drives the pop, group
lookup and wire reserve inputs through one more mux. The gate, in-flight,
credit and group hold terms apply unchanged. The loop from pick to the next
root is not lengthened, because the scheduler sees only a pick that was not
taken.

The group limiter needs the run charges for *E_p*. Each slot publishes its
group, class and outstanding charge (the sum of ⌈\ *w* · *I_s,g*\ ⌉ of its
picked, undeparted packets) in registers, and the admission and return
pipelines add the charges of matching slots of unpaused classes. The charge of
a run packet is taken from the group lookup response at P+3, so it enters
*E_p* three cycles after its pick.

Ending a run
~~~~~~~~~~~~

A run ends in one of two ways, and in both the queue state table forms the
next entry from the exact state carried to it:

- If a run packet of the queue is picked and not yet departed, the last one is
  marked final. Its feedback is sent without the run flag, so the table
  clears entry-out or forms the next entry as for any departure.
- Otherwise the slot sends a run-end op through the feedback FIFO, under
  credit, with the slot's exact registers and the length of the next packet.
  The table forms the entry with *E* = *E*\ :sub:`st` and *S*\* = *S*.

At the end, ring entries that were only read are dropped. They are still in
their queue, so the next entry's pick pops them as usual. The slot is freed
once none of its picked packets is left in dispatch, at once when none is
picked. A slot that holds packets sent back by a bounce stays until later
picks of its queue have taken them (see below).

==============================================  ==========================================================
Cause                                           Effect
==============================================  ==========================================================
``more`` = 0 in a release or pop response       ends after that packet, whose ``last`` is set
a chain step of 16 cycles or more               ends, the queue no longer comes due within the turnaround
queue commit of the slot's queue offered        ends at once, see below
group test fails                                ends, the next entry is admitted and parks
bounce at the load, or a pending group commit   the packet is sent back, and the run ends
16 cycles ready and not picked                  ends, unless the slot holds packets sent back by a pause
==============================================  ==========================================================

Pause, stop and rewind
~~~~~~~~~~~~~~~~~~~~~~

A paused class is masked at the pick for run slots as for heap roots. A run
command that reaches the next stage after the 12-cycle cutoff is not sent on
``returned``, because later packets of the same queue may be behind it. It
is rewound instead: the slot moves its picked pointer back to the packet, and
every later command of the queue in dispatch is dropped when it reaches the
next stage (commands carry a ring index for this). Each rewound or dropped
command gives back its wire reservation, in-flight count and credit as
``send_back`` does today. These packets were popped at their pick, so they
stay in the ring and count toward the limits until they depart, as a packet
sent back by a pause on the normal path does. The chain restarts from the exact registers. When the pause
ends, the run continues, and its picks take these packets again without a
pop. A slot that holds them does not end by the idle count. A global stop
holds the next stage as today and does not rewind.

Commits, status reads and the scrubber
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run feedback does not count in the write-path arbiter's same-queue test
for commits and status reads, so neither ever waits for one. It writes only
times, a commit of a queue with an entry out writes only the pending RAM,
and a status read returns only the pending flag and the generation. A scrub
still waits for a run feedback of its queue, because its write would replace
the newer times, and it skips a queue with an active slot instead (below).
This is the one change to the same-queue test.

Dispatch snoops the queue commit request on ``cfg`` and stops the slot from
the cycle after it is offered, granted or not. A run pick in the offer cycle
is ordered before the commit, and packets picked up to then keep their
generation. At most eight of them are picked and one is presented. The last
picked one is marked final, or the run-end op is sent if none is picked and
undeparted.

A queue in a run has entry-out set, so the table records the commit as
pending as soon as no op of its queue other than run feedbacks is in the
write path, which is at most seven cycles. A final feedback or run-end op
offered in the same cycle is ordered after the commit by the arbiter's fixed
priority. A feedback of the same queue granted in the next cycle reads the
new pending word without a bypass, because the pending RAM returns a word
written in the cycle before the read. The final feedback or run-end op
therefore always applies the commit. When it leaves the queue empty, the commit is
applied with no next entry and ``PENDING`` clears. A status read of a running
queue is served in the same way, because run feedbacks change neither the
pending flag nor the generation. Neither wait depends on TREADY.
``make test-qstate_run_back_to_back`` sends run feedbacks of one queue in
every cycle and in every second cycle, with commits, status reads and scrubs
of that queue between them, compares every write-back and entry with
``dv/calc/calc_ref.c``, and measures at most seven cycles of wait for a
commit or a status read.

The scrubber skips a queue with an active slot and counts the visit, so the
sweep is never held by a run. Its next queue is compared with the 16 slot
queues a cycle ahead, from both the current and the next queue, so the arbiter
sees the flag from a flop. A slot that becomes active in the cycle before a
grant is seen one cycle late, and its queue is then scrubbed as any queue
with entry-out set. After the run ends, at most nine run feedbacks of the
queue are left, and the queue is visited as any queue with entry-out set. Its
write reaches the seed RAM like any other. A
slot's copies of *S*, *E* and *E_g* are as old as the queue's last departure,
so they meet the same 2\ :sup:`46`-tick limit as an entry that waits in a
heap. A reset clears the slot flags and ring pointers, and the seed RAM needs
no init.

Group parking
~~~~~~~~~~~~~

A group that cannot pass stops its runs through the group test. The next
entry is formed by the queue state table and the group limiter parks it like
any other, so parking needs no path of its own for runs. A run packet that
fails the load check (*E_g* beyond ``now`` + Λ, or a pending group commit) is
sent back and its run ended, so the entry formed by the run-end op is
appended to its (*g*, *c*) list rather than pushed onto its head. That packet
and the later ones dropped behind it were popped at their picks, so they stay
in the slot, still counted toward the limits, and the slot is held. Later picks of the
queue compare their queue with the held slots (a 13-bit compare per slot in
front of ``pop.req_valid``) and take the ring head in place of a pop. A group
commit waits for dispatch to be idle of the group, and run packets count as
picked.

One-entry rule
~~~~~~~~~~~~~~

From the run-starting pick to the final feedback or run-end op, the queue's
one entry is its slot, and the queue has no entry in the route FIFOs, the
wheel, the parked lists or the heaps. Its picked run packets are commands in
dispatch, as a picked entry is today, and leave in ring order. A slot held
after a bounce holds descriptors only, and the queue's entry is the parked
one. ``cbtm_location_checker`` gains a run state per queue and asserts:

- at most one slot per queue, and no active slot for a queue with an entry
  outside dispatch
- no entry is formed for the queue while the run flag is on its feedbacks
- exactly one final feedback or run-end op per run
- run packets of a queue are presented in pop order, each descriptor departs
  once, and a descriptor is popped only at its pick

Cases
~~~~~

The lone 100 Gb/s queue of 64-byte frames has *w* = 84 and *I_p* = *I_s* =
128, so packets are 10,752 ticks (2.15 cycles) apart. Packet 1 of a backlog
comes by an activation. Its pick at P starts the run, because the pop
response at P+2 shows ``more`` ≥ 1. The first read goes out at P+3, so
packet 2 can be picked from the slot at about P+8. In steady state, with
*j* picked in cycle *t*:

========  ==========================================================================
Cycle     Run of one queue
========  ==========================================================================
*t* − 5   read of *j*
*t* − 3   record of *j* into the ring
*t* − 1   products of *j* in the ring, chain step gives *Ẽ*\ :sub:`j+1`
*t*       *Ẽ*\ :sub:`j` within *R*, slot beats an empty ``picked``, pick, release of *j*, group lookup
*t* + 2   release response, ``more`` of *j*
*t* + 4   next stage, *E* of *j* chained from the departure of *j* − 1 one or two cycles back
*t* + 5   TVALID, stamp *p* = *E_j* because the wire ends at *a*\ :sub:`j−1` + 5,376, handshake, *a_j* = *p*
*t* + 6   feedback with the run flag and the exact state, exact registers written at *t* + 7
*t* + 13  state written in the queue state table, no entry formed
========  ==========================================================================

Picks are spaced by the *R* gate on *Ẽ* and come every 2.15 cycles on
average, and *a_j* = *E_j* throughout, so the queue runs at its set rate.

When a class-0 entry arrives while the queue runs in class 3, the scheduler
shows it on ``picked`` one cycle after its load and it wins the next pick.
The run packets already picked (one to three) go out first, as any picked
entry would. The slot waits while class 0 is served, and ends after 16
cycles without a pick.

For a pause of class 3 rising in cycle *c*, picks of the slot stop at
*c* + 1 with the registered mask, as picks of heap roots do. Commands of the
queue reaching the next stage from the 12th cycle of the mask are rewound,
and later ones are dropped. A slot that rewound nothing ends at the idle
count and is freed. A slot that holds rewound packets competes again after
the pause from the exact state.

For a group that becomes over-rate mid-run, *E_g* plus the run charges passes
``now`` + *R*, the slot stops offering, and the last picked packet is marked
final. Its feedback forms the next entry, the limiter finds *E_p* beyond
``now`` + *R*, parks it and arms the group timer. When the timer returns the
entry, its pick can start a new run.

The failing cases of the review, worked through the plan above:

- One queue with *I_s* = 128.0, *I_p* = 64.0 and *B* = 8,400 bytes (τ =
  1,075,200), 64-byte frames, 400 descriptors from idle. The run sends about
  199 packets at the peak interval while *S* − (*a* − τ) grows by 5,376 per
  packet, then one per 10,752 ticks. Every feedback writes the exact
  *S*\ :sub:`k+1` of the lane, so after packet 400 the table and the seed hold
  *S* one sustained product ahead of the last departure. A new run starts at
  the sustained interval, and the policer sees the queue within its contract.
- A commit to that queue while it runs backlogged with TREADY held low: the slot stops at the cycle after the offer, the table records the
  commit within seven cycles, and the write response returns. At most nine
  old-generation packets follow. The final feedback applies the commit and
  forms the next entry under the new generation. A status read in between is
  served at once, and the scrubber passes the queue.
- Five class-0 queues at 25 Gb/s, 64-byte frames, all backlogged: each is
  picked every 8.6 cycles, so its run never reaches the idle count, and at
  every run start at most 15 other slots are held. Each queue gets a slot and
  its rate. With four class-3 runs and class 3 paused for 2 ms, slots that
  rewound nothing are freed 16 cycles after their last pick, at most four
  slots stay held by rewound packets, and a class-2 queue at 50 Gb/s gets a
  slot. A queue with a 200 Gb/s peak and a 1 Gb/s sustained rate fails the
  bucket term of the start test (*P_s* = 1,075,200 ticks) once its burst is
  used, so it holds no slot.
- ``QUEUE_LIMIT`` 4 on a 100 Gb/s queue of 64-byte frames in class 3: the
  ring reads ahead at most the three descriptors behind the popped one, which
  stay counted in the queue, so the queue never holds more than four and its
  rejects follow the depth rule of the specification. Commands that
  dispatch holds through a pause stay counted as well.
- Queue F (200 Gb/s, τ = 0, 64 bytes) in group G (100 Gb/s, τ = 0), and
  queue Y of class 0 in another group with *D* = *a* + 20,000, where *a* is
  the departure of F's packet *j* − 1. The group bound gives *â*\ :sub:`j` =
  *a* + 10,752 and *â*\ :sub:`j+1` = *a* + 21,504, so *D̃*\ :sub:`j+2` =
  *a* + 26,880, the recurrence's value, and Y is picked first.
- TREADY low for 200 cycles on packet *j*: packets *j* + 1 to *j* + 7 were
  picked before the stall and carry *D̃* about 1,000,000 ticks short of *D*.
  This stays, and the specification's lower bound allows it. Packets stepped
  after the stall started carry the floor at ``now``, and after the stall the
  chain restarts from the exact registers.
- Two slots of class 3 with equal *D̃*: the lower slot goes first, and the
  specification leaves the order free.

Slot control as built
~~~~~~~~~~~~~~~~~~~~~

``cbtm_run_slots`` holds the slots, the ranking and the slot state, with
one ``cbtm_run_slot`` per slot. ``cbtm_run_start`` holds the seed RAM and
the start test, and ``cbtm_run_reads`` the read arbiter, the shared
multipliers, the ring RAM and the refill arbiter. A ``cbtm_run_slot`` holds one ``cbtm_run_ring``, one
``cbtm_run_chain`` and the slot's keys (``cbtm_run_keys``).
``cbtm_dispatch_lane`` forms the exact state of a run queue at its
departures. Dispatch takes the slot count as the parameter
``RUN_SLOT_COUNT`` (``RUN_SLOTS_BUILT`` in ``rtl/cbtm_pkg.sv``). The shipped
builds set it to zero, so no run starts in them and the pick, the feedback
and the pop port behave as on the normal path. Defining ``CBTM_RUNS_ON``
sets it to ``RUN_SLOTS``. ``rtl/cbtm_runs.f`` is the reduced build with the
slots in use, and ``make lint`` and ``make elab`` cover it beside the
shipped builds.

The chain runs ahead of the picks. A step is issued two cycles before it
is made, with the products of the entry behind the last one keyed (the
starting packet's products for the first step, issued at the allocation).
Steps are issued while fewer than six entries from the head on, after this
cycle's pick, are keyed or on their way (``RUN_KEYS``), one per cycle at
most. The due date, *Ẽ* and the close test of each step are kept in the
slot's keys, a shift register of six entries held as offsets from ``now``,
and the head key leaves at the pick. A step issued in cycle *t* gives a key
that can be picked at *t* + 6, and the pick frees its place for an issue in
the same cycle, so six keys carry a pick in every cycle. The look-up of the
sixth key reads window entry 5, which is why the window holds eight. A step
is floored at ``now`` only while a restart is marked or under way, and only
for a packet not yet picked. Otherwise every value is the recurrence with
each earlier packet departing at its own *E*, a lower bound that equals *D*
while the queue's packets depart at their own *E*.

An offer is formed from flops: the head key, its registered lead test, the
group test (*E_g* within *R*, registered), the head entry and the class
mask. Each slot offers the packet behind its head in the same way, from
the second key and the ring's ``second_valid``. The ranking takes the
offers directly and registers the best slot, so a pick follows an offer by
one cycle. The slots differ from the plan above in these places:

- The substitution of the second key is made without the late pick in
  front of the tree. The ranking keeps the slot it shows in this cycle
  (the held slot) out of its tree, compares the held slot's head and its
  second key each with every other offer in parallel with the tree, and
  registers both outcomes. The pick selects one of them in the next cycle
  from a flop, so a slot can be picked in every cycle. The pairwise compares
  take the unit from 4,784 to 15,283 cells, and it closes with +252.5 ps
  from its inputs and +568.0 ps between registers (``make synth-unit
  UNIT=cbtm_run_rank``).
- The ring bodies of the 16 slots sit in one RAM (see "Ring as built").
  Each slot keeps its own restart file of eight products, in place of one
  file of nine per block of two slots (16 × 8 × 108 flops against
  8 × 9 × 108).
- The exact lane (``cbtm_dispatch_lane``) works on the presented run
  packet, from the stamp unit's departure time, with the calculator's rules
  and window compares. A run packet that waits behind the presented packet
  of its queue is loaded in the cycle of that departure, so a run can be
  presented in consecutive cycles. The stamp unit then takes the queue's
  next *E* as two terms of its maximum, *a* + max(⌈\ *P_p*\ ⌉,
  ⌈\ *P_s*\ ⌉ − τ) and ⌈\ *S* + *P_s*\ ⌉ (the second only for a bucket
  that is not full), formed at the load as the group's terms are. The
  output takes the exact *E* (TUSER) and *S* of the loaded packet from the
  lane in the same cycle. This puts the lane's adders and compares in front
  of the output registers, a path that no synthesis run has timed, because
  the shipped builds keep the slots at zero. A run packet that reaches the
  next stage after its predecessor departed takes *E* and *S* from that
  departure one cycle back, or from the slot's exact registers.
- A departure of the slot's queue at a time *a* later than its exact *E*
  shows that the chain is low from the next packet on. The chain is not
  reloaded when the slot has no enabled group, no restart is marked or in
  progress, the chain's step of that packet restarted the bucket (it kept
  no point above *Ẽ* − τ), and no step from that packet on was floored.
  Its state for the next packet is then the exact state less δ = *a* − *E*
  in both *S* and *E*, because both were formed from *Ẽ* alone. The slot shifts the chain by δ and,
  one cycle after the shift reaches the chain registers, adds δ to every
  held key and to the key written in that cycle, so every key equals a
  restart's result. The forward steps go on in every cycle, and no key is
  dropped. The slot keeps a flag and a ring pointer per ring index for the
  last step of each entry, written one cycle after the step, to tell whether
  the packet's step restarted the bucket, and the last entry whose step was
  floored.
- Otherwise the chain restarts. The restart loads the chain with the exact
  state of the next packet to depart, from the lane in the cycle of an
  exact write or from the exact registers otherwise, and steps again from
  there at one entry per cycle. Picked packets that have not departed are
  stepped from a file of the products of the last eight picks in each slot,
  and their keys are dropped. The keys behind the head are replaced in place
  and new ones are appended as before. The held keys stay pickable during
  the restart, and so do the keys of the two steps made before it. Only the
  step issued in the cycle before the restart is dropped, because it would
  meet the load. A restart waits while more than eight picked packets of
  the slot are undeparted, and while the head has no key when none is.
  During a restart, and while one is marked, a departure at a time other
  than its exact *E* marks the next one.
- A slot stops after 14 picks with a restart marked. A key is formed at
  most five entries past the head, with at most nine picked packets
  undeparted and at most two picks between the departure and the mark, so
  every key starts from the state after a departure no more than 31
  packets back, against the 32 of the specification's lower bound. The
  model checks both bounds of the run due date at every run packet.
- Run packets are not rewound. A run packet that is paused past the cutoff,
  or whose group is beyond Λ at the load, waits in the next stage, except
  the last outstanding packet of a stopped slot, which goes back on
  ``returned`` as the queue's entry with its exact *E*, and frees the slot.
  A run packet with a pending group commit that is not the last of its slot
  is presented. The slot stops at the group commit's offer.
- The group bound of the chain is *E_g* as written after each departure,
  without the run charges, and the group limiter does not add run charges
  to *E_p*.
- One feedback credit is kept back from picks while any slot is in use, so
  a run-end op always finds one. The feedback port carries one op per
  cycle, and a run-end op no longer waits for a cycle without a handshake.
  When a departure and a run-end op meet, the later one waits in a hold of
  four feedbacks in dispatch, in arrival order, and the hold drains in
  cycles without a departure. Departure feedbacks behind it leave one cycle
  later for each op held. A run-end op waits only while the hold is full.
  No run starts while a run-end op waits. In an oversubscribed class the
  waiting heap entries have the earlier due dates, so a run started there
  loses every pick and ends with a run-end op, and its packet costs the
  write path of the queue state table two ops.
- A ring with fewer than eight unpicked entries (read or in flight) marks
  its read urgent while its head key would beat the scheduler's root (a
  more urgent class, or the same class and an earlier due date, compared
  one cycle ahead), and the read arbiter serves urgent rings first. A run
  that keeps losing the pick therefore reads only in cycles without a head
  pop. An
  urgent read that waited for a head pop is taken in the next cycle, which
  the store flags on ``head_stall``, and dispatch holds back a pick that
  needs a head pop in that cycle. A carried pick and a run pick that
  releases still go. A slot whose key beats heap roots that take every
  pick therefore reads in every second cycle until it holds eight entries,
  and from then on in cycles without a head pop, which include its own
  picks, because a release reads neither RAM. A read without the mark
  still yields to every head pop, so the read-ahead of a slot that loses
  its picks takes no heap cycle.
- The start test also reads the queue's pending commit flag from the queue
  state table (``seed.pending``, one cycle after the pick), so no run starts
  on a queue whose commit waits for its next feedback.

The flops of the slot as built are given in ``doc/synthesis.rst``, "Run
slot flops".

Throughput
~~~~~~~~~~

A lone 200 Gb/s queue of 64-byte frames needs one packet per 1.075 cycles
(5,376 ticks of wire per 5,000-tick cycle). The slot can be picked in every
cycle, since a run pick needs only the dequeue side of the pop port, which
leaves the data and link RAMs to one read per cycle. The slot reads one
descriptor per cycle through the second link, its window gives it a head in
every cycle, and the chain makes one step per cycle. The output takes a run
packet in the cycle its predecessor departs. Picks are then limited by the
lookahead gate alone, which would give the line rate. With a chain step of two
cycles, or with one link per read, the same queue would reach about
107 Gb/s.

A queue needs a run when it must send more than one packet per 16-cycle
turnaround, which at 64 bytes is above 13.44 Gb/s, and up to 14 such queues
fit in 200 Gb/s. The slot count does not rest on that figure. A run ends 16
cycles after its last pick, and a pick is made at most once per cycle, so at
the pick that starts a run the other active slots belong to queues picked in
the 15 cycles before. Slots of ended runs stay until their picked packets
leave dispatch, but commands leave in pick order, so when a command older
than 15 cycles is still there, every later pick is too, and at most nine
slots are held. One of the 16 slots is therefore always free for it, whatever
the rates, including queues in a burst at a fast peak.

The idle count does not count cycles in which the head key is valid and its
*Ẽ* lies beyond ``now`` + *R*, because a queue whose packets are just under
16 cycles apart is picked one interval after the last pick plus the wait for
the pick, and ended its run whenever that wait passed a cycle or two. Its
next packet then went through the run-end op, the queue state table and the
heap, about 22 cycles, and with a burst of one frame the lag beyond τ was
lost (``top_run_slots``, −25.92 % for the fourteen 14 Gb/s queues and
−17.90 % for the 15 Gb/s class-3 queues before this rule). The next key is
ready less than 16 cycles after the pick: the pick was made with *Ẽ* at
most *R* ahead, and the close test ends the run at a step of 16 cycles or
more, so the next *Ẽ* lies less than *R* + 16 cycles ahead of the pick. The
same holds from the starting pick by the start test. A group bound beyond
*R* ends the run by the group test, and a pause of the slot's class leaves
the key ready, so the count runs as before. A run therefore ends at most
about 31 cycles after its last pick, and the argument above no longer shows
that a slot is always free. When more than 15 runs whose next packet is
not yet within *R* start within 31 cycles and lose their picks, a queue can
find every slot held and take the normal path, which caps it at one packet
per turnaround. No test covers that case. In ``top_r8_one_class`` the
slots are not what holds the picks back. Every run started there loses its
picks and ends with a run-end op, and these ops fill the queue state
table's write path, so picks wait for feedback credit
(``doc/known_issues.rst``).

Three cases still miss the rate target. In the first two, slots are held by
packets that cannot be given back to the descriptor store:

- Run packets sent back by a pause hold their slot for the length of the
  pause, up to eight slots for the commands that dispatch held at one cutoff.
  With more than one paused class, so many can be held that a fast queue of an
  unpaused class finds no slot and is capped at 13.44 Gb/s (64 bytes).
- Run packets sent back by a bounce hold their slot until the queue's later
  picks take them, which at the group's rate can be long.
- A queue just above 13.44 Gb/s at 64 bytes that loses the pick for 16 cycles
  ends its run, and its next packet takes the normal-path turnaround once.
  With τ = 0 that delay is not made up, so frequent losses lower its rate.

With the slots in use, ``make test-runs-top_run_line_rate`` gives the lone
200 Gb/s queue of 64-byte frames 297.62 Mpps, a rate error of 0.0000 %,
with no model error. Its first run packets depart after their *E*, and each
such departure is taken by a shift of the chain, so the slot keeps its keys
and the run settles at its exact *E*. The figures of the other runs-on tests
are in ``doc/known_issues.rst``. The targets are the requirements', measured
by ``make test-top_r1_rate`` and the run tests below.

Cost
~~~~

The review made the plan larger in these places:

- 16 slots in place of four, about 3,060 flops each (49,000 in all), in
  eight layout blocks of two, each with a ring RAM of 32 × 185 bits (five
  32 × 46 register files) and a restart file of 972 flops, and a 16-way
  ranking tree.
- A second link RAM in the descriptor store (65,536 × 16), the tail before
  the last enqueue in the enqueue side, and the count behind a read and the
  run number on the read request.
- Wider feedback FIFO entries (about 170 bits) for the carried state.
- Two new request kinds on the pop port, and ``more`` widened to five bits.
- The group bound as one more term in the chain step, and a second chain
  stage per slot, so that the packet after the next is always formed.
- The run flag in the write path's same-queue test, and 16 compares in the
  scrubber.

It also lost the 1,024-cycle idle count, descriptors popped ahead of their
pick, and the ring-hit compare on every pick (it stays for slots held after a
bounce). We did not take two fixes the review proposed: the projected wire
end as a bound, which is unsafe under send-backs, and a tie stamp for run
packets, which would add a 48-bit compare to the ranking and is not visible at
the ports either.

Tests
~~~~~

``qstate_run_back_to_back`` covers the queue state table side, and
``run_chain``, ``run_rank``, ``run_ring`` and ``run_keys`` cover the chain
step, the ranking, the ring and a slot's keys as units.
The top-level tests are planned.

==============================  ==================================================================  ======================================================
Test                            Stimulus                                                            Checks
==============================  ==================================================================  ======================================================
``qstate_run_back_to_back``     run feedbacks of one queue in every cycle and every second cycle,   written state against ``dv/calc/calc_ref.c``, and no
                                with commits, status reads and scrubs of the same queue between     commit or status read waits more than seven cycles
``run_chain``                   loads and steps of one chain with random contracts, products,       every output against ``dv/run/run_ref.c`` in every
                                group bounds and hold gaps across the 48-bit wrap, full buckets,    cycle, and the checker's carried-register invariants
                                τ = 0 and the largest τ, TDT at ``now`` and 2^40 behind, window
                                edges of *S* and *E*
``run_rank``                    random offers, classes and due dates with frequent ties             best slot, class and *D̃* against ``dv/run/run_ref.c``
``run_ring``                    one queue's list with enqueues at varied rates, picks, departures,  read targets still in the queue, ``read_behind`` never
                                rewinds, runs that end at an empty queue or at random, a store      above the real count, picks in queue order, release
                                model with links, second links, their valid bits and forwarding,    links, next lengths and products (head and look-up)
                                the ring RAM, line-rate phases                                      against the model, direct reads, streaks of eight
                                                                                                    reads and 32 picks in consecutive cycles, the
                                                                                                    checker's pointers and window against RAM writes
``top_run_burst``               the burst case above, then a second backlog                         policer on every departure, *E* against the model
``top_run_commit``              commits and ``QUEUE_STATUS`` reads of a 200 Gb/s run queue with     write response time, at most nine old-generation
                                TREADY low for 200 cycles, and a commit as the queue drains         packets, ``PENDING`` against the model
``top_run_slots``               five 25 Gb/s and fourteen 14 Gb/s queues of class 0, class-3 runs   rate of each queue over 10,000 packets
                                paused for 2 ms beside a 50 Gb/s class-2 queue, a 200 Gb/s peak
                                and 1 Gb/s sustained queue
``top_run_limits``              ``QUEUE_LIMIT`` 4 on run queues in class 3 with pauses, four such   rejects and ``DESC_IN_USE`` against the model
                                queues against ``SHARED_LIMIT``
``top_run_due_date``            queues F, G and Y above, TREADY low for 200 cycles mid-run, two     order and TUSER *D* bounds against the model
                                runs of one class with equal due dates
==============================  ==================================================================  ======================================================

Timing paths
~~~~~~~~~~~~

============================================  ===============================================================
Path                                          Treatment
============================================  ===============================================================
slot against root at the pick                 slot gates and ranking registered ahead, one class compare and one 48-bit signed compare against flops, then the existing pick muxes
16-way slot ranking                           a four-level tree of class and *D̃* compares in one cycle, fed from flops, with the held slot's two keys compared pairwise beside it, +252.5 ps alone (``make synth-unit UNIT=cbtm_run_rank``)
chain step                                    one-cycle loop, operands formed a cycle ahead, *Ẽ* − τ and *Ẽ* − *S̃* carried as registers, *D̃* one stage later, +458.2 ps alone (``make synth-unit UNIT=cbtm_run_chain``)
stamp maximum with the queue lane             two more terms, the wire end dropped when the queue's own peak end is present, pairs of terms that do not depend on TREADY reduced one cycle early
TUSER *E* of a run packet                     a three-term maximum from registers beside the stamp
ring-hit test in front of ``pop.req_valid``   16 13-bit compares against flops, for held slots only
``more`` in the pop response                  a subtraction already in pop stage 1, registered
second link to the next read request          second link RAM output, the store's forwarding mux, the slot's select and the 16-way read arbiter mux into the store's read register, all outside the run slot blocks. The valid bits come from the rings' registers, and the arbiter keeps its rotating start as a mask, so its choice is two prefix ORs and the request fields pass one AND-OR mux
window refill after a pick                    read address registered in the cycle after the pick, RAM word loaded into the window one cycle later
pick into the slot's step issue               the pick enters the five-bit key count compare of the issue test in its own cycle, into the issue pointer and pipe enables, not synthesized
run start test                                two cycles behind the seed RAM, *S* − bound in the first, the window and τ selects against the limit less *P_s* in the second, +1,172.2 ps alone (``make synth-unit UNIT=cbtm_run_start UNIT_FILELIST=rtl/cbtm_runs.f``)
ranked due date to dispatch                   the ranked offset added to a registered copy of ``now`` by a carry select of three 16-bit blocks
chain operands from flops                     a window entry or a restart file entry straight into the operand stage, which had +458.2 ps alone behind its input registers
============================================  ===============================================================

The chain step, the slot ranking and the stamp maximum are the paths to time
first.

Not built yet
-------------

- Same-queue runs in the shipped builds. The slot control is built and
  wired with the slot count at zero (see "Slot control as built"), so a
  fast queue still goes around the normal loop between packets.

Layout blocks of the reduced build
----------------------------------

The layout flow routes about 30,000 cells an hour and needs 18 GB for 60,000
cells on ASAP7, so every layout run must stay under 60,000 cells. The
reduced build (``rtl/cbtm_reduced.f``) is the one that is laid out, and it is
laid out unit by unit. A unit over 60,000 cells is laid out as its
sub-blocks and its remainder:

- The sub-blocks are the class heaps of the scheduler (``cbtm_sched_heap``,
  one per class), the group timer wheel (the ``cbtm_wheel`` instance in
  ``cbtm_group_timer``), the admission, return, parked list and commit
  blocks of the group limiter (``cbtm_group_admit``, ``cbtm_group_return``,
  ``cbtm_group_park``, ``cbtm_group_commit``) and, once built, the run slot
  blocks of dispatch (``cbtm_run_block``, two slots each).
- The remainder is the rest of the unit, laid out with its sub-blocks placed
  as macros.

Every run uses the project's one configuration and SDC. Every layout block,
the group limiter's remainder included, must come under 60,000 cells. A path
that crosses a block boundary is timed in the parent run with the blocks'
abstracts, and a path that fails there is fixed in the RTL.

====================  ==============================================================
Unit                  Layout blocks
====================  ==============================================================
``sched``             four class heaps, and the remainder with the class select,
                      the output slot and the payload RAM
``group``             the timer wheel, admission (with its projection), the
                      return walk (with its projection), the parked lists and
                      the commit switch, and the remainder with the state and
                      contract RAMs, the charge sums, the timer's armed flags,
                      the insert mux and the scrubber
``dispatch``          eight run slot blocks (``cbtm_run_block``, planned), and the
                      remainder with the pick pipeline, stamp unit, ranking,
                      shared multipliers and read arbiter
every other unit      the whole unit
====================  ==============================================================

The split changes no RTL, so the pipeline, the throughput and the latencies
of ``doc/interface.rst`` are those of the unit as a whole. ``make synth``
synthesizes every sub-block as a part of its own, reports the cells of every
layout block and the worst slack across each block boundary in the stitched
netlist, and times that netlist as a whole (``doc/synthesis.rst``). The
blocks that are still over the limit are listed in ``doc/known_issues.rst``.

Block boundaries
~~~~~~~~~~~~~~~~

The heap ports suit a block boundary:

- The root outputs come straight from the root registers.
- ``insert`` and its key come from the entry port or the output slot through
  one mux in ``cbtm_sched``, and ``extract`` from the class select.
- No path inside a heap crosses to another heap.

The heap inputs still depend combinationally on the group limiter's entry
port, dispatch's ``picked.ready``, the pause mask and every root's valid
flag. A path from the admission register of the group limiter through the
scheduler into a heap root therefore crosses a unit boundary and a block
boundary in one cycle. This is the path that the parent run must time
with the real wire delays of the heap ports. Where it fails, the heap inputs
are driven from flops, without a new stage on the entry path, because the
20-cycle latency has one cycle of margin.

The timer wheel takes timers from the arm skid buffer of ``cbtm_group_timer``
and returns released groups to its armed flags and the request set. Its
ports are the ``ins`` and ``released`` streams of ``cbtm_wheel`` with the
time base and configuration.

The four group blocks are the instances ``u_admit``, ``u_return``, ``u_park``
and ``u_commit`` of ``cbtm_group``, each projection inside its pipeline. The
state and contract RAMs, the three charge units, the timer with its armed
flags, the insert mux and the scrubber stay in the remainder. The blocks
read the group state, the charge sums and each other's send decisions
across their boundaries, and admission takes the state write port's
forward in the cycle of the write. That forward is the worst boundary path
of the reduced build (``doc/synthesis.rst``).

Storage
~~~~~~~

A heap keeps its root in registers, level 1 in a flop array of two nodes and
levels 2 to 6 in ten RAMs of 2 to 32 words × 222 bits. The four heaps are one
module with the same parameters, so one layout serves every class. No ASAP7
macro has the shape of the ten heap RAMs or of the scheduler's payload RAM
(256 × 398). Built from 32 × 46 register files a heap would take 50 macros.
The wrapper change is open (row H3 of ``doc/design_review.rst``).

Alternative considered
~~~~~~~~~~~~~~~~~~~~~~

Sizing the reduced build so that the whole scheduler fits one run does not
work. Four heaps in one run would need about 14,400 cells each, and the 40
key compares of a heap alone take about 13,600 cells. One pipeline shared by
the four classes, with a root per class in registers and the levels below in
shared RAMs addressed by class, would have four roots and six levels, 64 key
compares (about 21,700 cells) and ten stages of transfer logic at about
5,000 cells each, over 70,000 cells. A single pipeline also serves one op per
cycle below the roots, while an arrival into one class and a pull-up in
another need two, so ``ins.ready`` would drop under mixed traffic.
