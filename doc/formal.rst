Formal verification
===================

We prove the shared stream primitives, the descriptor store, the timing
wheel and the group limiter at small sizes with SymbiYosys. The harnesses
and task files are in ``syn/formal/``, and ``make formal`` runs every task
and fails unless each one ends in PASS. An undecided, timed-out or erroring
task fails the target. ``make JOBS=2 formal`` took 12 minutes 40 seconds
of wall-clock time on a shared eight-core machine at a load average of
about 19, with these task times (seconds, from each task's status):

.. list-table::
   :header-rows: 1

   * - Task
     - Time
     - Task
     - Time
   * - group_return_pass
     - 493
     - stream_fiforam6
     - 87
   * - group_return_proj
     - 375
     - stream_equiv6
     - 49
   * - group_enabled
     - 327
     - stream_equiv5
     - 37
   * - wheel_bmc
     - 187
     - desc_store_second
     - 36
   * - group_bmc
     - 159
     - desc_store_bmc
     - 32
   * - group_return_lists
     - 106
     - stream_equiv4, fiforam5, fiforam4, fifo3, skid, fifo4
     - 29, 26, 15, 10, 10, 8

Each task runs on one core. The longest, group_return_pass, took 8.2
minutes against the 900-second time-out of its task file. The stream
tasks have a time-out of 300 seconds, because fiforam6 took 87 seconds
under this load against 35 seconds on a quiet machine.

These times are from before the return harness gained bounces and commits.
The group tasks in their present form were run by ``make formal-group
formal-group_return`` beside builds of other work at a load average of
about 35. There group_bmc and group_return_lists passed, in about 11 and 9
minutes, and group_enabled, group_return_proj, group_return_pass and
group_return_pass_events ran into the 900-second time-out, two of them
while still building their models. Run again with a longer time-out at
that load, group_return_pass_events passed in 256 seconds and
group_return_proj in 578, group_return_pass in 602 and group_enabled in
1,040 seconds, the last beyond its time-out. A full ``make JOBS=2 formal`` has not
been timed since the change, and on a machine loaded this far it does not
meet its time-outs.

Harnesses
---------

Every harness starts in reset and drives the unit from free inputs. Properties
are immediate assertions, because the Yosys flow takes no concurrent SVA.

- ``cbtm_stream_formal`` wraps ``cbtm_fifo`` or ``cbtm_skid``. Two tracked
  tokens carry values that no other push may carry. The first is the push
  chosen by a free ``mark`` input and the second is the next push after it.
  The harness counts the entries ahead of each token and checks that the token
  leaves exactly at the pop where that count reaches zero, never at any other
  pop, and after the token before it. The tasks ``fiforam4``, ``fiforam5``
  and ``fiforam6`` build the FIFO in its RAM form (``RAM_MIN_BITS`` of 0),
  which puts two, three and four words in the RAM.
- ``cbtm_fifo_equiv_formal`` drives a FIFO in flops and one in the RAM form
  from the same inputs and checks that ``in_ready``, ``out_valid``, the count
  and, while an entry is presented, ``out_data`` agree in every cycle (tasks
  ``equiv4``, ``equiv5`` and ``equiv6``, by depth).
- ``cbtm_desc_store_formal`` wraps ``cbtm_desc_store`` with its free list. Its
  reference lists come from ``cbtm_desc_store_shadow`` (in ``rtl/chk/``), the
  module that the simulation checker also uses. The shadow is fed from the
  admission, pop and free probes and keeps the depth, head and tail of each
  queue, the map of linked descriptors, and the record and link of each
  descriptor. Two enqueues on a tracked queue carry handles 1 and 2 and every
  other enqueue carries handle 0, so a pop response with a tracked handle must
  come from that token's own slot. Enqueue and pop on the same queue in the
  same cycle are allowed, with the admitted enqueue ordered first. Pops are
  head pops or releases, and a read can be offered in every cycle.
  The pop client is assumed to pop only a queue that holds a descriptor, to
  give the head's link with a release (unless the head is the last
  descriptor), to read only a linked descriptor, and to offer no head pop
  in a cycle that ``head_stall`` flags. A read may be marked urgent in any
  cycle.
- ``cbtm_wheel_formal`` wraps ``cbtm_wheel`` with two nodes. Each node is
  offered once, with a free eligible time *E* within 2\ :sup:`28` ticks
  either side of ``now`` and a free 4-bit tag in the due field, and the offer
  is held until it is taken. The harness keeps a copy of every inserted entry
  and, for each pair of nodes, which one was inserted first. A released entry
  must be in the wheel and equal its copy, must not leave while an entry of
  the same fine slot that was inserted before it is still in the wheel, and
  its fine slot must have ended by ``now`` + *R*. The port is seven cycles
  behind the scan, and the horizon moves on by more than a lap in that time,
  so the harness also checks each slot the scan releases against ``now`` +
  *R* of three cycles earlier, as the checker does. A free ``steady`` input,
  held for the whole run, keeps ``released.ready`` high. With ``steady`` set,
  an entry that is alone in the wheel must leave within 12 cycles of the
  first cycle in which its slot end is at or behind ``now`` + *R*, counted
  from the cycle after its insert.

- ``cbtm_group_formal`` wraps ``cbtm_group`` with two groups, two classes
  and two queues. Entries are offered on the direct and released ports, each
  held until taken, and a queue is offered only while it has no entry
  anywhere. A free dispatch picks an entry from its heap with a group lookup
  and, from the third cycle after the pick, departs it with a state update
  that carries its class and charge, or gives it back to its heap or as a
  bounce. The heap insert port is never low two cycles in a row. The group
  timer wheel is cut out of the limiter by the task script
  (``cutpoint``). Its insert ready is never low two cycles in a row, and it
  releases a timer only once the timer's fine slot ends within ``now`` +
  *R*, and at the latest ``TIMER_BOUND`` cycles after that. Commits choose
  one of four rates (8 to 300.5 ticks per byte) and a burst of 0 or 1,500
  bytes, with the derived τ and debt limit, and wire lengths are 64, 333,
  1,024 or 1,518 bytes, so charges run from 512 to 456,159 ticks against
  *R* = 20,000. A departure sets *E_g* to one of four offsets from ``now``
  (−10,000 to 60,000 ticks) and never behind an *E_g* that is still ahead.
  The pause mask and ``GROUP_STATUS`` reads are free. The early lane is
  not driven.

  The harness follows every queue through the limiter, its heap and
  dispatch. It keeps per group and class the charges that the two send
  broadcasts decided, the charges that left with departures and bounces
  (the amount the entry carried), and the decided charges that have not yet
  reached the port. It checks the following:

  - Charges. The sums that the admission reader shows for a group equal
    the decided less the retired charges, and never go below zero. A bounce
    retires the charge its entry carried. The decided charges of a group
    and class that are not yet at the port are zero whenever none of its
    entries is in the limiter, so every entry reaches its heap with exactly
    the charge that was added for it. Every entry at the port is one that
    arrived, with its group, class and wire length, and a paused pick comes
    back with its charge.
  - List order. Each list is a run of stamps from its head to its tail. An
    append takes the tail stamp and a bounce push the stamp below the head,
    and a removal must take the head stamp of the list of its own group and
    class. A queue is parked only once, only while it is in the limiter, is
    pushed exactly when it bounced, and never reaches its heap while parked.
  - Projection. At every charged send, *E_p* − ``now`` is at most *R*,
    computed from the harness's own sums with *E_g*, the full flag and the
    retired charges as they stood at the end of the cycle before the read,
    ``now`` of the cycle after it and every send decided before the
    decision. Admission reads five cycles before it decides, and a return
    pass at its take, whose reading a walk step keeps until it takes a
    refresh, four cycles after the refresh's take. As in the admission
    checker, a decision within six cycles of a change of the pause mask is
    not checked.
  - Return pass. The bound of ``doc/interface.rst`` ("Group parking"):
    while an enabled group without a pending commit has a parked entry in
    an unpaused class whose *E_p* − ``now`` is at most *R*, a pass of the
    group starts within ``PASS_BASE`` (9) counted cycles plus
    ``PASS_PER_PASS`` (2) for every pass of another group taken in that time.
    Cycles in which the port refuses its offer or a returned head waits
    while the port takes another entry, cycles in which the group's timer is
    due and still in the cut wheel, and cycles in which a bounce of the
    group is on its way to its list are not counted. These are the counted
    cycles of ``doc/interface.rst``, so a cycle in which a pass of the group
    sends a head is counted.

- ``cbtm_group_return_formal`` wraps the return side of the group limiter:
  ``cbtm_group_return`` with its projection, the parked lists
  (``cbtm_group_park``), the three charge banks (``cbtm_group_charge``) and
  the timers (``cbtm_group_timer``, with the wheel cut out as in the
  limiter harness and held to the same release rule). Admission, the group
  state, departures and the scheduler port are free inputs that keep their
  rules:

  - Admission reads a list and decides two cycles later, as stages 3 and 5
    do. It parks in any cycle from the first one after reset, and it sends
    a charged entry to its heap only after the init sweep, while the group
    is not busy on the return side and the list is empty. A park asks for a
    pass unless the group has a timer armed, where the request is free. Its
    charged sends leave its output FIFO in order, and the FIFO never waits
    two cycles in a row for a pop.
  - Every group starts enabled at 20.25 ticks per byte, so an entry of 64,
    333, 1,024 or 1,518 bytes carries 1,296, 6,744, 20,736 or 30,740
    ticks. A commit is recorded in any cycle after the init sweep, sets
    ``pending`` and chooses whether the group is enabled or disabled under
    the same rate. It is switched while the group is not in the return
    pipeline and in a cycle without a departure of the group, and the
    switch asks for a pass and writes *E_g* (one of the four offsets, with
    the rule below) and a free full flag. Admission parks every entry of a
    pending group and every entry whose group was switched after its read,
    and sends an entry of a disabled group to its heap with no charge.
  - An entry in a heap can bounce while its group is not in the return
    pipeline and in a cycle without a departure. The bounce retires the
    charge the entry carried, asks for a pass and locks its group. It takes
    the admission pipeline as a push to the head of its list, and the group
    stays locked until the push.
  - *E_g* and the full flag are held by the harness as the state RAM holds
    them. The init sweep writes a full group. A departure of an entry in a
    heap retires the charge it carried and writes one of the four *E_g*
    offsets of the limiter harness, with the same rule that *E_g* never
    moves back while it is ahead. A read shows the state at the end of the
    cycle before it.
  - The port takes an offered head after at most ``PORT_GAP`` (2) refusals
    in a row, and the cut wheel releases a due timer within
    ``TIMER_BOUND`` (2) cycles. The pause mask is free. The tasks ``pass``
    and ``pass_events`` set both limits to 0, which leaves the port and the
    wheel free.

  The harness checks the following:

  - Lists. A park is the queue's only one and goes on its own list, a push
    comes exactly from a bounce, a push and a removal never meet on one list,
    and a removal takes the head stamp of its own list. A head leaves the
    return FIFO with its group, class and the charge of its wire length
    (none when its group was disabled at its removal), which the harness
    takes from its own table, not from the multiplier.
  - Projection. At every send decision of a pass or a walk step, *E_p* −
    ``now`` is at most *R*, with *E_p* as in the limiter harness: *E_g*,
    the full flag and the retired charges as they stood at the end of the
    cycle before the take (of the pass, or of the last refresh the walk
    took), ``now`` of the cycle after it, and every send
    decided before the decision, in the unpaused classes at and above the
    head's class. A decision within six cycles of a change of the pause mask
    is not checked.
  - Return pass. The bound of the limiter harness, with the same counted
    cycles. A refusal of the admission FIFO's offer counts as a refusal of
    the port.
  - Charges. In the cycle after a read, the return reader shows for each
    class of the group it read the two added sums less the retired one
    equal to the charges that the harness counted as decided less retired
    up to the cycle before the read. The difference is compared one bit
    wider than the sums, so a wrap or a negative difference fails. At every
    send decision of a pass or a walk step, the total of the return
    pipeline (``total_5``, the *E_g* offset and the owed charges) equals
    the harness's *E_p* − ``now`` of the projection property. This checks
    exactly, not only against *R*, the sends counted from the read through
    stage 4, the admission send of stage 4, the head ahead of a walk step
    and the reading that a step takes from a refresh. As for the
    projection, a decision within six cycles of a change of the pause mask
    is not checked.

  The parameter ``EVENTS`` turns the bounces and commits on. Every task
  but ``pass`` sets it. Each task checks one group of properties, and
  ``charges`` checks the charges alone.

- ``cbtm_group_charge_formal`` wraps the three charge banks of the limiter
  (``cbtm_group_charge`` for admission adds, return adds and retires) with
  the init sweep, and nothing else. A queue owes at most one charge. A send
  of either pipeline takes a queue that owes nothing, with a free group,
  class and charge (any value below 2\ :sup:`38`), and a departure or
  bounce retires the charge of a queue that owes one. Sends and retires
  start after the init sweep, and both readers of every bank read a free
  group in any cycle from then on. The harness keeps the sum of each bank
  modulo 2\ :sup:`SUM_W` and the charges that the queues owe, and checks
  that each reader shows in cycle *r* + 1, for the group it read in cycle
  *r*, every add of each bank taken up to cycle *r* − 1. With the
  parameter ``OWED`` it also checks that the two added sums less the
  retired one equal the owed charges for each class and summed over the
  classes, compared one bit wider. The admission reader is port ``first``
  and the return reader port ``second``, as in the limiter. The task
  ``prove`` leaves ``OWED`` off and is unbounded. To make it inductive the
  harness also asserts that the three copies of a bank agree, that each
  holds the shadow sum as it stood two cycles earlier, that the pipeline
  and forward registers hold the last adds and writes, and that before the
  sweep ends the shadows are zero and every swept group holds zero. With
  ``OWED`` it asserts that the shadows balance the owed charges as well.

The group harness is built with ``CBTM_FORMAL`` and ``CBTM_FORMAL_GROUP``,
which gives the formal size two classes instead of four. ``now`` steps by
5,000 ticks from the same fixed start as in the wheel harness. The task
``bmc`` starts from reset as the chip does, with every group disabled until
a commit enables it. The task ``enabled`` sets the parameters
``INIT_ENABLE`` and ``INIT_SUSTAIN`` of ``cbtm_group``, so that the init
sweep writes an enabled contract of 20.25 ticks per byte with τ = 0 into
every group. The default of both is the disabled contract of the product,
and no other build sets them. This saves the seven cycles of a commit
switch at the start, which the bound cannot spare.

The descriptor store is built with ``CBTM_FORMAL``, a size block in
``rtl/cbtm_pkg.sv`` with 2 queues, 2 groups, 4 classes and 4 descriptors. Only
the shared limit of the global settings is free, and time is held at zero,
since neither reaches the list logic.

The same size block gives the wheel 128 slots per level (the fewest the scan
takes) and a fine slot of 2\ :sup:`8` ticks, so three levels span
2\ :sup:`29` ticks. ``WHEEL_SPAN_W`` follows that span in the formal build,
and the harness keeps *E* within it. Time is not free. ``now`` steps by
``TICKS_PER_CYCLE`` (5,000) in every cycle, as in ``cbtm_wire``, from a fixed
start 10 cycles before the 48-bit wrap, and *R* is fixed at 10,000 ticks. At
this size the horizon gains 19.5 fine slots per cycle, against 2.44 in the
shipped builds, so a level-0 lap passes in about 6.5 cycles. With a fixed
start the horizon arithmetic unrolls to constants. In trial runs with a free
start, step 17 alone took minutes instead of seconds.

Results
-------

All results were measured by ``make formal``.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Engine
     - Depth
     - Result
   * - Count follows handshakes, count within depth, in_ready and out_valid
       from occupancy, output held until taken
     - cbtm_fifo
     - DEPTH 4 and 3, WIDTH 2
     - abc pdr
     - unbounded
     - pass
   * - Tracked tokens leave exactly once, at their slot, in order
     - cbtm_fifo
     - DEPTH 4 and 3, WIDTH 2
     - abc pdr
     - unbounded
     - pass
   * - A token leaves within DEPTH cycles of out_ready
     - cbtm_fifo
     - DEPTH 4 and 3, WIDTH 2
     - abc pdr
     - unbounded
     - pass
   * - Count follows handshakes, occupancy rules, output held, tokens
       exactly once, at their slot, in order, token leaves within DEPTH
       cycles of out_ready
     - cbtm_fifo_ram in cbtm_fifo
     - DEPTH 4, 5 and 6, WIDTH 2
     - abc pdr
     - unbounded
     - pass
   * - RAM form equals flop form in ``in_ready``, ``out_valid``, count and
       presented data
     - cbtm_fifo_ram against cbtm_fifo
     - DEPTH 4, 5 and 6, WIDTH 1
     - abc pdr
     - unbounded
     - pass
   * - Occupancy rules, output held, tokens exactly once and in order, token
       leaves within 2 cycles of out_ready
     - cbtm_skid
     - WIDTH 2
     - abc pdr
     - unbounded
     - pass
   * - Free plus linked equals NUM_DESCRIPTORS, in-use count equals the sum of
       queue depths
     - cbtm_desc_store, cbtm_desc_free
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - A freed descriptor was linked, an allocated descriptor was not
     - cbtm_desc_store, cbtm_desc_free
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - Pop response two cycles after the request, with the right queue and
       last flag
     - cbtm_desc_store
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - Tracked descriptors delivered exactly once and in order on their queue
     - cbtm_desc_store
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - The freed descriptor is the queue's head, the response gives the
       release flag, ``more`` from the shadow depth and the new head as
       ``rsp_link``
     - cbtm_desc_store
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - No read taken with a head pop, read response two cycles after the read
       with its slot, the handle of the descriptor and, once a descriptor is
       behind it, its link
     - cbtm_desc_store
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - A read returns its run number and, once two descriptors are behind, the
       second link. Each valid bit is set exactly when the count behind given
       with the read or a link write of the RAM cycle shows it, and only for
       a link that exists (task ``second``, with the client assumed to count
       only descriptors behind the one it reads)
     - cbtm_desc_store
     - CBTM_FORMAL
     - abc bmc3
     - 13 cycles
     - pass
   * - Released entry is in the wheel and equal to its inserted copy
     - cbtm_wheel
     - CBTM_FORMAL, 2 nodes
     - abc bmc3
     - 20 cycles
     - pass
   * - Entries of one fine slot leave in insertion order
     - cbtm_wheel
     - CBTM_FORMAL, 2 nodes
     - abc bmc3
     - 20 cycles
     - pass
   * - No entry leaves before its fine slot ends within ``now`` + *R*
     - cbtm_wheel
     - CBTM_FORMAL, 2 nodes
     - abc bmc3
     - 20 cycles
     - pass
   * - Every slot the scan releases ended by ``now`` + *R* of three cycles
       earlier
     - cbtm_wheel_scan in cbtm_wheel
     - CBTM_FORMAL, 2 nodes
     - abc bmc3
     - 20 cycles
     - pass
   * - A lone entry leaves within 12 cycles of coming due, output always
       ready
     - cbtm_wheel
     - CBTM_FORMAL, 2 nodes
     - abc bmc3
     - 20 cycles
     - pass
   * - Group charge sums at the admission reader equal the decided less
       the retired charges and are never negative, every entry reaches its
       heap with the charge added for it, a bounce retires its carried charge
     - cbtm_group
     - CBTM_FORMAL, two classes, tasks bmc and enabled
     - abc bmc3
     - 16 cycles
     - pass
   * - Parked lists give up their entries from the head in stamp order,
       each queue is parked once and only on its own list, pushed exactly
       when it bounced, and never sent while parked
     - cbtm_group
     - CBTM_FORMAL, two classes, tasks bmc and enabled
     - abc bmc3
     - 16 cycles
     - pass
   * - No charged send with *E_p* − ``now`` beyond *R*
     - cbtm_group
     - CBTM_FORMAL, two classes, tasks bmc and enabled
     - abc bmc3
     - 16 cycles
     - pass, not reached (below)
   * - A group within *R* with parked entries starts a pass within
       9 + 2 · *n* counted cycles
     - cbtm_group
     - CBTM_FORMAL, two classes, tasks bmc and enabled
     - abc bmc3
     - 16 cycles
     - pass, not reached (below)
   * - Each parked queue is parked once, pushed exactly when it bounced,
       removed once from the head of its own list, and leaves the return
       FIFO with its group, class and charge, with bounces and commits
     - cbtm_group_return with its lists, charge banks and timers
     - CBTM_FORMAL, two classes, task group_return lists
     - abc bmc3
     - 18 cycles
     - pass
   * - No return send, of a pass or of a walk step, with *E_p* − ``now``
       beyond *R*, with bounces and commits
     - cbtm_group_return with its lists, charge banks and timers
     - CBTM_FORMAL, two classes, task group_return proj
     - abc bmc3
     - 14 cycles
     - pass
   * - A group within *R* with parked entries starts a pass within
       9 + 2 · *n* counted cycles, any port and timer wheel
     - cbtm_group_return with its lists, charge banks and timers
     - CBTM_FORMAL, two classes, tasks group_return pass (no bounces or
       commits) and pass_events
     - abc bmc3
     - 19 and 17 cycles
     - pass
   * - The return reader shows the decided less the retired charges of
       each class, and the return total at every send decision of a pass
       or a walk step equals *E_p* − ``now`` from the harness's sums
     - cbtm_group_return with its lists, charge banks and timers
     - CBTM_FORMAL, two classes, task group_return charges
     - abc bmc3
     - 11 cycles
     - pass
   * - Each reader of the three charge banks shows, for every class of the
       group it read, every add up to the cycle before its read, modulo
       2\ :sup:`SUM_W`, for any charges
     - cbtm_group_charge, three banks
     - CBTM_FORMAL, two classes, task group_charge prove
     - smtbmc bitwuzla
     - unbounded (k-induction)
     - pass

The descriptor store proof is bounded. Its properties run as two tasks of
one harness, ``bmc`` and ``second`` (the second link, its valid bits and
the run number), because all of them in one task took 174 seconds for the
last step alone, near the 300-second time-out. Split, the tasks took 47 and
12 seconds side by side (``make formal-desc_store``, with other builds on
the machine). abc pdr did not close within 400
seconds on an earlier, larger setting of the harness (4 queues, 8
descriptors), and k-induction was not tried, since the linked lists need
strengthening invariants that the harness does not state. Each bounded step
past 12 costs several times the one before, and step 13 alone ran for more
than two minutes. The 13 cycles include reset and the two-cycle init sweep,
which leaves about nine cycles of traffic. It does not reach the recycle RAM
of the free list after it wraps. The planted fault on the direct hand-over
of a freed descriptor to a waiting enqueue is not caught either (see
below).

The wheel proof is bounded as well, and no unbounded engine was tried on it.
With ``smtbmc`` (yices, bitwuzla) and ``btor`` (btormc) the steps came slower
than with abc bmc3 in trial runs. Each step past 17 costs three to four
times the one before, and step 19 alone ran for about 90 seconds. The wheel
starts its scan five cycles after reset, and the first insert can be taken in
that cycle. An entry takes at least ten cycles from the insert handshake to
the port, so the 20 cycles leave about five cycles of departures. Within them
the proof reaches the insert pipeline and its tail forward, commits to level
0, the bypass of a passed slot, the released-list FIFO and the drain. The
horizon crosses the level-0 index wrap twice and the 48-bit wrap of time once.
Entries can be placed in levels 1 and 2, but by reasoning none of them can
come down and leave within the depth, because an entry goes to level 1 only
when it lies more than a lap (6.5 cycles) ahead of the scan. FIFO order
across cascades is therefore not proved. The progress bound of 12 cycles
follows the wheel pipeline (about four cycles of horizon registers and due
mask, a jump, the release, and seven cycles to the port), and an 11-cycle
bound fails at step 18. It is stated for a lone entry, because with the second
entry in another word the scan owes one more release and a jump first, and a
trace shows 13 cycles. An entry that is lost alone exceeds the bound at step
19, so it is inside the depth, but an entry lost behind another one is not
(see the planted faults).

The group limiter proofs are bounded at 16 cycles (cycles 0 to 15, reset in
cycle 0). ``make formal-group`` ran both tasks side by side in 254 seconds
(``bmc``) and 383 seconds (``enabled``) of wall-clock time on the shared
machine at a load average of about 17. About 140 seconds of each went to
building the model, mostly the AIGER conversion, and the abc bmc3 engines
ran for 95 and 224 seconds. Each step past 12 cost about one and a half to
two times the one before, and in a trial run step 17 alone took 220 seconds,
so a deeper bound does not fit the time limit of the CI engines. smtbmc with
bitwuzla needed more than a minute to reach step 6 and yices was as slow in
cover mode, so abc bmc3 is used. No unbounded engine was tried.

What the bound reaches was measured by one-off runs with all properties off
and the negation of one event asserted (not part of the target):

.. list-table::
   :header-rows: 1

   * - Event
     - ``bmc``
     - ``enabled``
   * - first park (an append)
     - cycle 9, behind a pending commit
     - not measured
   * - bounce retire, paused pick back to its heap
     - cycle 10
     - not measured
   * - two entries in one list
     - cycle 11
     - not measured
   * - charged admission send
     - not within 16 cycles
     - cycle 9
   * - departure of a charged entry
     - not measured
     - cycle 14
   * - return send, so a removal from a list
     - not measured
     - cycle 15
   * - a group within *R* with parked entries and no pass for 4 cycles
     - not measured
     - cycle 15

The first three were measured together in one run with ``abc bmc3 -a``,
which then crashed in step 15. In ``bmc`` a group is first enabled near
cycle 10, after the init sweep (to cycle 3) and the seven cycles of a commit
switch. So ``bmc`` checks the charge and list rules on parking, pushes,
bounces and the zero charges of the fast path, and ``enabled`` adds charged
sends and their departures, the projection of admission sends, and the
first removal and return send in the last cycle. A wait of four cycles is
first reached in cycle 15 of ``enabled``, so the return-pass bound is not
reached. The group timer wheel is cut, so the proofs hold for any wheel
that keeps the release rule above. No property failed.

The return-side proofs are bounded at 18 cycles (``lists``), 14 cycles
(``proj``), 19 cycles (``pass``) and 17 cycles (``pass_events``), with
reset in cycle 0 and the init sweep in cycles 1 and 2. Without the
admission pipeline an entry parks in cycle 3, so the bound reaches far more
of the return side than the limiter harness does. Each step costs two to
three times the one before. With bounces and commits, step 14 of ``proj``
ran for more than eight minutes at a load average of about 30 without
finishing, and step 19 of ``pass_events`` the same, so these depths are
the deepest that meet the 900-second time-out on a loaded machine. The
``proj`` and ``pass`` depths were 16 and 22 cycles before bounces,
commits and a free port and wheel were added. What
the bound reaches was measured by one-off runs with the properties off and
the negation of one event asserted (not part of the target):

.. list-table::
   :header-rows: 1

   * - Event
     - First cycle
   * - timer released by the cut wheel
     - 8
   * - send decision of a pass, and of a walk step
     - 9 and 10
   * - removal during a steady pause of one class
     - 9
   * - a group within *R* with parked entries and no pass for 8 cycles
     - 13
   * - decision of a pass that a timer started
     - 16

So ``proj`` checks the projection of passes started by admission,
departure, pause and repeated requests and of their walk steps, but not of
a pass that a timer started, which ``pass`` reaches. These cycles were
measured on the harness before bounces and commits were added.

A pass of a group cannot start while the group is in the pipeline, while
one of its heads waits in the return FIFO, while admission holds a charged
send of it, or while it is locked by a bounce, so the wait is made of a
pass of the group, the port, the timer's release, bounces and the passes of
other groups. The bound leaves out the cycles that the port, the wheel and
bounces decide, and gives every pass of another group two cycles (its take
and a head it may place ahead). In trial runs of ``pass`` (one-off, not
part of the target), ``PASS_BASE`` 6 failed at step 12, and 9 held to
step 22 with a free port and wheel, and to step 18 with bounces and
commits. ``PASS_PER_PASS`` was not varied.

The charge banks are proved unbounded in ``group_charge prove``, by
k-induction over seven cycles with smtbmc and bitwuzla. The task took
174 seconds alone (``make formal-group_charge``) at a load average of
about 20. The charges, groups, classes and the order of sends, retires and
reads are free, so the proof covers every forward of both readers, adds to
all three banks in one cycle, and sums that wrap modulo 2\ :sup:`SUM_W`.
The banks of the limiter are three instances of this one module, so the
proof holds for the admission and the return reader alike. The depth of seven
lets the base case reach a read that needs either forward, so a lost
forward fails as a trace and not only as an induction failure. The
comparison of the differences with the owed charges (parameter ``OWED``,
which also turns on the balance of the shadows) is not part of the task,
because its induction step gave no answer within five minutes with
bitwuzla, and a bounded run of it with abc bmc3 had not finished its sixth
step after 25 seconds, against 13 seconds for the first five. So the
difference is compared in the bounded harnesses only. That it
is exact in every state follows from the sizing rule of
``doc/architecture.rst`` (a group owes at most ``NUM_QUEUES`` charges below
2\ :sup:`38`) together with the banks being exact modulo 2\ :sup:`SUM_W`.

The return-side charge comparison, ``group_return charges``, is bounded at
11 cycles (cycles 0 to 10). It took 361 seconds alone at a load
average of about 25, of which about 80 went to building the model. Its steps
cost far more than those of ``proj``, because the totals are compared
exactly, not against *R*. Step 10 alone took about 210 seconds, against 7
for ``proj``, and in a trial run with bounces and commits turned off step
11 took about 280 seconds, so a deeper bound does not fit the time-out on a
loaded machine. What the bound reaches was measured by a one-off cover run of the
same harness to 15 cycles (smtbmc with bitwuzla, not part of the target):

.. list-table::
   :header-rows: 1

   * - Event
     - First cycle
   * - bounce
     - 5
   * - return reader shows a group that owes charges
     - 6
   * - send decision of a pass
     - 9
   * - send decision of a pass with a counted admission send in its
       stage 4
     - 9
   * - send decision of a walk step
     - 10
   * - send decision on a reading with retired charges
     - 11
   * - send decision of a walk step that took a refresh
     - not within 15 cycles

So ``charges`` checks the reader sums, the totals of passes with the
admission send of stage 4 subtracted, and the total of a walk's first step.
A send decided on a reading that includes a retire is checked against *R*
by ``proj`` alone. A step that takes a refresh cannot occur at this size at
all. The refresh is read in stage 0 while a step is in stage 4 and is
adopted three cycles later by a further step, so the walk needs at least
five heads, and with two queues a list holds at most two.

The two charge tasks add about nine minutes of run time on two cores to
``make formal``, and each is shorter than ``group_return pass`` (494
seconds in the same session), which runs beside them. A full ``make
formal`` has not been timed with them.

Concurrent forms
----------------

The stream properties are also written as concurrent SVA in
``cbtm_stream_token_checker``, bound to the harness. ``make formal`` runs the
three stream harnesses in Verilator for 200,000 cycles of random traffic with
occasional resets, and fails if a tracked token pair never completes. The
immediate assertions are compiled for formal runs only, so the simulation
checks the concurrent forms alone.

For the descriptor store, conservation, ownership, the pop and read response
contents and their timing also exist as concurrent SVA in
``cbtm_desc_store_checker``, which runs in the unit tests against the same
shadow module as the harness. The tracked-descriptor property has no
concurrent form yet.

For the group limiter, ``cbtm_group_checker`` holds the four properties
as concurrent SVA with its own charge sums and queue shadow, fed from the
limiter's ports and its send, retire, park and return events. Three things
differ from the harness. The charges retired by departures are taken from
the update port, because the checker does not follow a pick through
dispatch, and early ops are left to the projection check of
``cbtm_group_admit_checker``. The pass bound is the 9 + 2 · *n* counted
cycles of ``doc/interface.rst``, and the proofs count as it does. The
checker alone also leaves out a cycle in which the return side decides a
send of the group (``doc/known_issues.rst``, Verification).
The checker runs in the ``group`` unit bench and in every top-level test.
As a one-off by hand, a copy of the sources whose return side sends a head
with the charge stored at admission instead of the one added at its send, a
deliberate test bug, was run in the ``group`` bench, and the checker stopped
it at simulation time 19,901 on the new charge check (queue 103 sent with
150,000 ticks against less decided for its group and class).

For the wheel, ``cbtm_wheel_checker`` already holds the one-entry rule, the
release of a node that is in the wheel, and the early-release rules for the
released entry and for every slot the scan releases. It now also checks the
order within a slot. Each insert is numbered, the number of the last
departure is kept per slot index together with its absolute slot, and a
departure from the same absolute slot must carry a higher number. This runs
in the four wheel unit tests. The payload check and the progress bound have
no concurrent form, since the checker ports carry only the node and *E*.

Planted faults
--------------

``make formal-faults`` applies each fault below, a deliberate test bug, to a
copy of the sources under ``build/formal/faults`` and expects its proof to
fail. The stream faults are
also run in the Verilator testbench, where the concurrent checker must fire.

.. list-table::
   :header-rows: 1

   * - Fault
     - Task
     - Caught by
   * - ``cbtm_fifo`` reads at the write pointer
     - stream fifo4
     - ap_first_data, ap_second_once
   * - ``cbtm_fifo`` in_ready tied high
     - stream fifo3
     - engine FAIL, see below
   * - ``cbtm_fifo_ram`` bypasses a push while the RAM holds words
     - stream fiforam4
     - ap_first_data
   * - ``cbtm_fifo_ram`` judges room without the read in flight
     - stream equiv4
     - ap_out_valid
   * - ``cbtm_skid`` loses the spare entry
     - stream skid
     - ap_first_data
   * - ``cbtm_desc_free`` keeps a descriptor it also hands over directly
     - desc_store bmc
     - not caught: the task passed with the fault (``make formal-faults``
       on ``9ef0be0`` and on the second-link change)
   * - ``cbtm_desc_store`` pop stage 1 drops its same-queue forward
     - desc_store bmc
     - ap_free_head, ap_free_linked, ap_rsp_last
   * - ``cbtm_desc_store`` release takes the new head from the link RAM
     - desc_store bmc
     - ap_free_head, ap_rsp_link
   * - ``cbtm_desc_store`` read response drops its link forward
     - desc_store bmc
     - ap_read_link
   * - ``cbtm_desc_store`` takes a read together with a head pop
     - desc_store bmc
     - ap_read_gap
   * - ``cbtm_desc_store`` ``more`` one too high
     - desc_store bmc
     - ap_rsp_more
   * - ``cbtm_desc_store`` read response drops its second link forward
     - desc_store second
     - ap_read_second
   * - ``cbtm_desc_store`` writes the second link at the tail instead of the
       tail before it
     - desc_store second
     - ap_read_link_valid, ap_read_second, ap_read_second_valid
   * - ``cbtm_wheel`` drops the tail forward between back-to-back commits
     - wheel bmc
     - ap_known
   * - ``cbtm_wheel`` writes the head of a slot that is already occupied
     - wheel bmc
     - ap_slot_order
   * - ``cbtm_wheel_scan`` counts the slot that holds the horizon as due
     - wheel bmc
     - ap_scan_not_early
   * - ``cbtm_wheel`` never marks an insert as late, so an entry behind the
       scan waits a lap
     - wheel bmc
     - ap_progress
   * - ``cbtm_group_charge`` adds one tick more than the charge at every add
     - group bmc
     - ap_bank_nonnegative
   * - ``cbtm_group_admit`` reads and parks on the class 0 list of the group
     - group bmc
     - ap_park_list
   * - ``cbtm_group_return`` sends a head without the room test
     - group_return proj
     - ap_return_within
   * - ``cbtm_group_project`` counts only the entry's own class
     - group_return proj
     - ap_return_within
   * - ``cbtm_group_return`` asks for no pass at a timer's release
     - group_return pass
     - ap_pass_started
   * - ``cbtm_group_charge``: the return reader (port ``second``) drops its
       forward of the word written in its read cycle
     - group_charge prove
     - ap_second_bank (base case, step 6)
   * - ``cbtm_group_charge``: the admission reader (port ``first``) drops its
       forward of the word written in the cycle after its read
     - group_charge prove
     - ap_first_bank (base case, step 5)
   * - ``cbtm_group_return``: a walk step's total leaves out the charge of
       the head ahead of it
     - group_return charges
     - ap_return_total (engine FAIL in step 10, see below)

On the DEPTH 3 FIFO, abc pdr returns FAIL but the trace converter then stops
with an error on the unreachable read port bits of the three-entry memory,
so sby reports ERROR. ``make formal`` treats that as a failure as well. The
group task behaves the same way: abc bmc3 returns FAIL with the failing
output and frame, and the witness converter then stops with an assertion
error of its own (cause not found), so no trace is written. The failing
assertion is found from the output number in ``model/design_aiger.ywa``.

Not covered
-----------

- The queue state table entry-out rule has no formal harness yet. The wheel
  harness assumes the one-entry rule instead of proving it, because the units
  that feed the wheel keep it.
- The wheel proof is bounded at 20 cycles, and no departure through a cascade
  lies within it, so FIFO order across cascades and the level-2 path are left
  to the unit tests. It runs from one start time with one release lead.
- Two further wheel faults were tried and are not caught within the 20
  cycles, so they are not in the table. With the release forward of
  ``cbtm_wheel`` removed, or with ``cbtm_wheel_drain`` ending every list at its
  head, the second entry of a list is lost, but the first entry leaves too late
  in the run for the progress bound to see the second one alone.
- The payload check and the progress bound have no concurrent form.
- The wheel task reads the scan with ``-Wno-range-oob``. ``words_to_next`` in
  ``cbtm_wheel_scan`` assigns ``distance[BIT_W-1:0]`` of a ``JUMP_W``-bit
  variable, which is out of range below 2,048 slots per level, and slang
  stops on it otherwise.
- The free list alone has no unbounded proof.
- At the ``CBTM_FORMAL`` size a queue holds at most 4 descriptors, so the
  saturation of ``more`` at 31 is left to the unit test.
- Reset in mid-traffic is exercised for the stream primitives only. The
  descriptor store, wheel and group harnesses hold reset for the first cycle
  alone.
- The group proofs are bounded at 16 cycles. A list removal and a return send
  are reached only in the last cycle of ``enabled``, and by reasoning no
  timer can fire there, so the return-pass bound is not reached there.
  The group harness does not drive the early lane,
  holds *R* fixed, assumes that a departure never moves *E_g* back while it
  is ahead of ``now``, and does not check a decision within six cycles of a
  change of the pause mask.
- Three further return-side faults were tried and are not caught within
  23 cycles in trial runs of ``pass``, so they are not in the table. With
  the tight flag never set, a departure of a group whose timer was set from the
  charges does not ask for a pass, and no such case arises in time. With
  the request at the end of a walk that left room removed, the list is
  empty or a later park asks instead. With the request of a departure
  removed, the request that a departure keeps for eight cycles still asks
  one cycle later.
- The return-side proofs take admission, departures, bounces, commits and
  the port as free inputs with the rules above, so they hold only as far as
  those units keep them. Commits switch between disabled and enabled at one
  rate, so a head's charge changes at its send only for an entry that
  bounced while its group was disabled. Whether the bounds reach a drain, a
  recharged head or the decision of a pass that a timer started was not
  measured. The exact comparison of the return totals (task ``charges``)
  does not reach a send after a retire. A walk of five heads, which a
  refresh needs, does not fit the two queues of the formal size, so the
  refresh path is covered by no proof.
- The return-pass bound is proved for two groups, so *n* stays small, and
  ``PASS_PER_PASS`` is chosen by reasoning, not by a failing trial.
