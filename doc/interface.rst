Camelback-TM interface specification
====================================

Camelback-TM takes transmit descriptors from a host queue manager, holds them
in per-queue lists, and hands them to the DMA and MAC as dispatch commands,
each stamped with the time at which its frame starts on the wire. Every queue
and every group has a dual-rate contract: a sustained rate with a burst
tolerance, and a peak rate. The block guarantees that the stamped departure
times of every queue and every group conform to their contracts, and it serves
eligible packets by strict priority across classes and earliest due date
within a class.

This document specifies what is seen at the ports and registers. The design
as built is described in ``doc/architecture.rst``.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default build
     - Reduced build
   * - ``NUM_QUEUES``
     - 8,192
     - 256
   * - ``NUM_GROUPS``
     - 512
     - 64
   * - ``NUM_CLASSES``
     - 8
     - 4
   * - ``NUM_DESCRIPTORS``
     - 65,536
     - 4,096

The reduced build is selected with the macro ``CBTM_REDUCED``
(``rtl/cbtm_reduced.f``). The top-level parameter ``NOW_AT_RESET`` sets the
time base at reset (see "Time and the wire account"). It is 0 in both shipped
builds, and testbenches set it near the end of the time range to test wrap.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is an active-low synchronous
reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 320 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_enq_tvalid``, ``_tready``, ``_tdata``
     - in
     - 64
     - enqueue stream
   * - ``m_axis_rej_tvalid``, ``_tready``, ``_tdata``
     - out
     - 64
     - reject stream
   * - ``m_axis_disp_tvalid``, ``_tready``, ``_tdata``, ``_tuser``
     - out
     - 128, 128
     - dispatch command stream
   * - ``dep_valid``, ``dep_queue``, ``dep_time``
     - out
     - 1, 16, 48
     - departure report, valid for one cycle, one cycle after each dispatch handshake
   * - ``pfc_pause``
     - in
     - 8
     - pause level per IEEE 802.1Qbb priority
   * - ``global_stop``
     - in
     - 1
     - stops every pick while high
   * - ``s_axil_*``
     - in/out
     - 16-bit address, 32-bit data
     - AXI4-Lite register slave (``awprot`` and ``arprot`` are ignored)
   * - ``irq``
     - out
     - 1
     - level interrupt

The streams follow AXI4-Stream rules. A source holds TVALID and TDATA stable
until the handshake. The block never waits for TREADY before it raises TVALID.

Enqueue stream
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - queue number
   * - [31:16]
     - frame length in bytes
   * - [63:32]
     - handle, returned unchanged in the command or the reject

Reject stream
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - queue number as received
   * - [23:16]
     - reason code
   * - [31:24]
     - zero
   * - [63:32]
     - handle

A descriptor is checked in the order of the table below, and the first
failing check gives the reason.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - 1
     - queue number is ``NUM_QUEUES`` or more
   * - 2
     - queue is disabled
   * - 3
     - length is below 64 or above 9,216 bytes
   * - 4
     - the queue already holds its depth limit of descriptors
   * - 5
     - descriptors in use have reached ``SHARED_LIMIT``, or no descriptor is free

A descriptor is held by its queue and in use from its enqueue handshake to
its dispatch handshake. It keeps counting toward the depth limit,
``SHARED_LIMIT`` and ``DESC_IN_USE`` after it has been popped at its pick,
while its command waits for presentation, and while it waits again after a
pause or a group check has sent its pick back. An enqueue handshaken in the
cycle of the dispatch handshake, or earlier, still counts it, and an enqueue
handshaken in any later cycle does not.

Rejects leave in enqueue order. When the reject stream is stalled, the
enqueue stream is backpressured, and no descriptor is lost or reordered.

Dispatch stream
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - TDATA field
   * - [31:0]
     - handle
   * - [47:32]
     - frame length in bytes
   * - [63:48]
     - queue number
   * - [67:64]
     - class
   * - [79:68]
     - zero
   * - [127:80]
     - departure stamp *p*

.. list-table::
   :header-rows: 1

   * - Bits
     - TUSER field
   * - [47:0]
     - eligible time *E* of the packet's queue entry
   * - [95:48]
     - due date *D*
   * - [103:96]
     - queue contract generation that formed the entry
   * - [111:104]
     - group contract generation at presentation
   * - [127:112]
     - group number

The stamp *p* is fixed when the command is presented and stays stable until
the handshake. The frame departs at *a* = max(*p*, ``now``), with ``now``
taken in the handshake cycle. The MAC starts the frame at *a*, and *a* is the
departure time used everywhere below. A MAC that holds TREADY low therefore
delays the departure, and the block accounts for the delay.

The departure report is registered. ``dep_valid`` is high for exactly one
cycle, the cycle after each handshake, and ``dep_queue`` and ``dep_time``
then hold the queue number and *a* of that command. ``dep_valid`` is low in
every other cycle, and no output depends combinationally on TREADY.

Time and the wire account
-------------------------

Time is counted in ticks of 1/64 byte-time, modulo 2^48. At 200 Gb/s a cycle
is 78.125 byte-times, so ``now`` advances by exactly 5,000 ticks per cycle.
``now`` equals ``NOW_AT_RESET`` from the first rising edge with ``rst_n`` low
to the first rising edge with ``rst_n`` high, and grows by 5,000 at that edge
and at every later one.

The arrival time *A* of a descriptor is ``now`` in the cycle of its enqueue
handshake plus 95,000 ticks (19 cycles), modulo 2^48. The offset equals the
unobstructed latency from the enqueue handshake to the presentation of the
command, so *A* is the time at which the packet reaches the regulator, which
is where the shaper of "Design and analysis of the GCRA traffic shaper for VBR
services in ATM networks" (section 3) sees its arrivals. The recurrences, the
due date and the late rule below use this *A*. Without the offset, a packet
that arrives just behind a maximum-size frame of a higher class would count
its own pipeline latency against the one maximum-size packet time that the
late rule allows.

The wire length of a packet is *w* = frame bytes + 20 + ``OVERHEAD``, and it
occupies 64 *w* ticks of wire. ``wire_free`` is the end of the last
departure, a + 64 *w*, and never earlier than ``now`` (it equals
``NOW_AT_RESET`` after reset). A command is presented with

    *p* = max(``wire_free``, ``now``, *E_q*, *E_g*)

where ``now`` is taken in the first cycle of presentation, *E_q* is the
packet's eligible time (TUSER) and *E_g* is its group's current eligible time.
Only one command is presented at a time, and a group's state is updated from
each departure before the next command of that group is presented. The stamp
is never earlier than *E_q* or *E_g*, so every departure conforms to its queue
and its group whatever the order of service.

Times are compared as modular differences with an asymmetric window: a time
*x* is ahead of a reference *r* when (*x* − *r*) mod 2^48 is below 2^43, and
behind it otherwise. Every max, min and comparison of two times below uses
this rule with ``now`` or *a* as the reference. Due dates are the exception:
a due date can lie up to *H* = 2^45 beyond its eligible time, so due dates
and tie stamps are compared with one another as signed 48-bit differences.
An entry that waits in a heap for more than 2^46 ticks (about 44 s, possible
only under a pause or stop that long) may then be served out of due-date
order. Nothing is lost or duplicated. Bucket points and stored
eligible times are never more than 2^43 ticks ahead of ``now``. The largest
lead is the debt limit of a 1 Mb/s contract, 2^42.8 ticks.

Contracts
---------

Each queue and each group has a sustained interval *I_s* and a peak interval
*I_p* in ticks per byte, unsigned with 24 integer and 16 fraction bits (40
bits). 64.0 is 200 Gb/s and 12,800,000.0 is 1 Mb/s. Valid contracts have
64.0 ≤ *I_p* ≤ *I_s* ≤ 12,800,000.0 and a burst tolerance *B* of at most 2^24
bytes. Derived at each commit:

- the burst tolerance in ticks, τ = floor(*B* · *I_s* / 2^16), a 50-bit
  duration;
- the debt limit, *L* = ceil(591,104 · *I_s* / 2^16) ticks, where 591,104 is
  64 · 9,236.

The products *P_s* = *w* · *I_s* and *P_p* = *w* · *I_p* are exact, with 16
fraction bits. ⌈x⌉ is the smallest whole tick at or after *x*.

Queue recurrence
~~~~~~~~~~~~~~~~

The state of a queue holds the bucket point *S* = TDT − τ with 16 fraction
bits, the stored eligible time *E*\ :sub:`st`, the stored due slack
δ\ :sub:`st` and a full flag. Full means that TDT is at or before ``now``, so
for every later departure max(*a* − τ, *S*) = *a* − τ, and *E*\ :sub:`st` is
behind. While full is set, *S* and *E*\ :sub:`st` are not used. Reset leaves
every queue as if it had been idle forever: the init sweep sets full and
δ\ :sub:`st` = 0. The first packet after reset, arriving at *A*, therefore
gets *E* = *D* = *A*. Packets of a queue are numbered in order. Packet *k*
departs at *a_k* with wire length *w_k* and products *P_s,k* and *P_p,k*
fixed when its entry was formed. Its departure updates the state:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - bucket point
     - *S_{k+1}* = max(*a_k* − τ, *S_k*) + *P_s,k*
   * - eligible floor
     - *F_{k+1}* = max(*a_k* + ⌈\ *P_p,k*\ ⌉, ⌈\ *S_{k+1}*\ ⌉)
   * - due slack
     - δ\ *_{k+1}* = min(⌈\ *P_s,k* − *P_p,k*\ ⌉, τ)

max(*a_k* − τ, *S_k*) is *a_k* − τ when full is set. Otherwise it is *S_k*
when *S_k* is ahead of *a_k* or *a_k* − *S_k* is at most τ, and *a_k* − τ
otherwise, evaluated without wrapping. The state stores *S_{k+1}*,
*E*\ :sub:`st` = *F_{k+1}* and δ\ :sub:`st` = δ\ *_{k+1}* at every
departure, and clears full.

The entry of packet *k+1*, with arrival *A_{k+1}*, is formed once both the
departure of packet *k* has been processed and the packet has arrived (for the
first packet after reset, once it has arrived). Its fields are

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - eligible time
     - *E_{k+1}* = max(*E*\ :sub:`st`, *A_{k+1}*)
   * - raised bucket point
     - *S*\* = max(*S*, *A_{k+1}* − τ)
   * - due date
     - *D_{k+1}* = *E_{k+1}* + min(max(⌈\ *S*\*\ ⌉ + τ − *E_{k+1}*, δ\ :sub:`st`), *H*), with *H* = 2^45
   * - products
     - *P_s,k+1* = *w_{k+1}* · *I_s* and *P_p,k+1* = *w_{k+1}* · *I_p*, under the contract in force at formation

When full is set, the entry takes *E_{k+1}* = *A_{k+1}* and *S*\* =
*A_{k+1}* − τ, and full stays set. The raised bucket point is used for the
due date only and is not stored, because it changes no later *S*, *E* or
*D*. These are equations (1) to (3) of
"Design and analysis of the GCRA traffic shaper for VBR services in ATM
networks" (section 3.2), with TDT = *S* + τ, cells replaced by wire bytes, and
the one-slot offsets replaced by the release lead and the stamp floor. Due
dates beyond the horizon *H* tie and fall back to FIFO order.

A packet that is already linked behind packet *k* when packet *k* is popped
takes no arrival terms: *E_{k+1}* = *E*\ :sub:`st` and *S*\* = *S*. The pop
happens at the pick, which comes before the presentation of packet *k*, so
a packet enqueued after that presentation always takes its arrival terms,
and one enqueued earlier may take them or not. The difference only arises
when the packet arrived within the arrival offset of the departure of packet
*k*, because an earlier arrival lies before *E*\ :sub:`st`. Otherwise the
rules give the same *E* and *D* whether the next packet was already queued
when packet *k* departed or arrived later, so they can be computed from the
arrival and departure times seen at the ports alone.

A departure is late when

    *a_k* > max(⌈\ *S_k*\ ⌉ + τ, *E_k*) + 64 · (9,236 + ``OVERHEAD``)

where *S_k* is the stored bucket point before the update. The sum ⌈\ *S_k*\ ⌉ + τ
is not wrapped: with *d* = *a_k* − ⌈\ *S_k*\ ⌉ (negative when *S_k* is ahead of
*a_k*), the first term exceeds the threshold when *d* − τ > 64 · (9,236 +
``OVERHEAD``). When full is set, the bucket term is at or before ``now`` and
the rule uses *E_k* alone. A late departure sets ``IRQ_STATUS.LATE``. A queue
that sends sparse packets after idling is therefore judged from its arrival,
not from its old bucket point.

These rules give the same *E*, *D* and late flags as the same recurrences in
unbounded arithmetic (times that never wrap, and *S* and
*E*\ :sub:`st` at minus infinity after reset), provided that no entry waits
more than 2^46 ticks for its departure and that no entry is formed more than
2^40 ticks after the arrival time of its packet. A longer wait of an entry
can make the late rule or the due-date order wrong (see the time comparison
rule above). An entry formed later than that can take *E* = *A* and *S*\* =
*A* − τ where the unbounded rule gives a later *E* or a larger *S*\*, when
the scrubber set full in the meantime.

Group recurrence
~~~~~~~~~~~~~~~~

A group keeps *S_g*, *E_g* and a full flag. The init sweep sets full, the
scrubber sets it once *S_g* + τ\ *_g* is behind ``now``, and a departure of
the group clears it. While full is set, max(*a* − τ\ *_g*, *S_g*) is
*a* − τ\ *_g* and *E_g* is not part of the stamp. Every departure of a
packet of an enabled group *g*, with departure *a* and wire length *w*,
updates

- *S_g* = max(*a* − τ\ *_g*, *S_g*) + *w* · *I_s,g*
- *E_g* = max(*a* + ⌈\ *w* · *I_p,g*\ ⌉, ⌈\ *S_g*\ ⌉)

under the group contract in force at the presentation (its generation is in
TUSER). A disabled group imposes nothing (*E_g* is not part of the stamp), and
its state is not updated.

Scrubbing
~~~~~~~~~

A background scrubber visits every queue and every group, one every 1,024
cycles, so a complete sweep takes at most 2^23 cycles (2^35.3 ticks). A visit to
a queue with no entry out sets full once ⌈\ *S*\ ⌉ + τ is 2^40 ticks or more
behind ``now``. The margin covers an entry formed up to 2^40 ticks after the
arrival time of its packet. A stored eligible time that is behind ``now`` by
2^48 − 2^45 or more is set to ``now`` − (2^48 − 2^45), which equals ``now`` +
2^45 modulo 2^48. The bucket point of a queue that is not full and has an
entry out is clamped in the same way. Because τ < 2^48 − 2^45, such a bucket
was full and the result is exact. This clamp is reached only after a pause
or stop that holds the entry for 2^48 − 2^45 − τ ticks or more after the
queue's last departure (20 s with the largest τ, 154 s with τ = 0). A
clamped value needs 3 · 2^43 ticks to drift into the ahead window, far more
than a sweep.

The scrubber defers a visit while another operation of the same queue is
being processed, and a departure update never waits for a scrub of its
queue. The sweep bound above includes these deferrals.

Groups keep the floor rule: a group bucket point or eligible time behind
``now`` by 2^48 − 2^45 or more is set to ``now`` − (2^48 − 2^45).

The group scrubber visits the groups in turn, one every 1,024 cycles, so
every group is visited within ``NUM_GROUPS`` · 1,024 cycles. A visit sets
full when ⌈\ *S_g*\ ⌉ + τ\ *_g* is behind ``now``. A visit and a commit or a
departure update of the same group take effect one after the other, each on
the result of the one before, in either order. A visit that meets a commit
therefore always leaves the group full, because a commit keeps full.

Contract generations and commits
--------------------------------

Configuration is written to shadow registers and made active by a commit. A
queue's contract generation counts its applied commits modulo 256 and is 0
after reset. The same holds for groups.

- A commit of a queue with no entry out (idle, with nothing in flight) is
  applied at once.
- A commit of a queue with an entry out is recorded as pending and applied
  when the departure of that entry's packet is processed. The departed packet
  is charged under its own generation, and the next entry, if there is one, is
  formed under the new one. ``QUEUE_STATUS.PENDING`` reads 1 until then. A second commit while one is
  pending replaces it, and the generation then grows by one only.
- A group commit is applied between two departure updates of that group and
  never while a command of the group is presented.

When a contract with τ changes to τ' and *I_s* to *I_s'*, the bucket point is
converted with TDT kept and the debt clamped:

    *S'* = min(*S* + τ − τ', ``now`` + *L'*)

where ``now`` is taken when the commit is applied and the minimum is
evaluated without wrapping (*S* + τ − τ' can lie beyond the ahead window). A stored eligible time
below ⌈\ *S'*\ ⌉ is raised to it, and δ\ :sub:`st` is limited to τ'. The same rule
holds for groups. A commit of a queue whose full flag is set keeps full,
because TDT at or before ``now`` stays so under any contract. It leaves *S*
and *E*\ :sub:`st` as they are and limits δ\ :sub:`st` to τ'. A commit that
is refused changes nothing.

A commit never changes an entry that has already been formed. An entry that
waits in the wheel or a heap, or has been picked, keeps its *E*, *D*,
products, generation, class and group, its departure is charged under that
generation, and the commit shapes the next entry. The wait is bounded: the *E*
of an entry lies at most 2 *L* after its formation, where *L* is the larger of the debt
limits of the contract that formed it and of the contract that charged the
queue's previous departure. A queue whose burst was cut by a commit can therefore wait up to
about 9.8 s (2 *L* at 1 Mb/s) for its next packet even after a later commit
to a faster rate.

Release lead and lookahead
--------------------------

An entry is handed to the scheduler a release lead *R* ahead of its eligible
time (``RELEASE_LEAD``, reset 160,000 ticks or 32 cycles). A pick is made
only while the projected end of the wire lies less than the lookahead Λ
beyond ``now`` (``LOOKAHEAD``, reset 240,000 ticks). The projection is
``wire_free`` plus the wire times of the picks not yet departed. It leaves out
the wait of a pick for its *E* or *E_g*, so the end of the wire can run beyond
``now`` + Λ by the wire time of the last pick plus up to *R*, or plus up to Λ
when a pick waits for *E_g*. Λ must not be set below *R*. Neither register
changes a stamp, so no setting of them can make a departure nonconforming.
The latency, rate and utilization figures hold for the reset values of *R*
and Λ. With *R* below 120,000 ticks (24 cycles), packets can depart after
their *E*, and a queue or group then delivers less than its rate.

The wheel releases an entry only once its *E* is below the largest value of
``now`` + *R* reached since reset, so after *R* is lowered an entry can be
released up to the previous *R* ahead of its *E* until ``now`` + *R* passes
that value.

Scheduling
----------

Each queue has at most one entry in the block at a time. The entry of a packet
waits in the timing wheel until its eligible time is within *R* of ``now``,
then joins the heap of its class. An entry whose eligible time is already
within *R* of ``now`` when it is formed does not enter the wheel. The wheel
releases no entry before *E* − *R*, apart from the transition after *R* is
lowered given above, but under load it can release one later, and that delay
is not bounded. Each class heap orders its entries by due
date and then by insertion order. The dispatch unit picks from the heap of the
highest-priority class (class 0 first) that is neither paused nor empty.

A picked packet is presented with its stamp and departs at its handshake.
Packets of one queue depart in enqueue order, and each descriptor departs
exactly once.

Group parking
~~~~~~~~~~~~~

Parking only decides which entries sit in the heaps. Group conformance
holds by the stamp floor, so no parking rule can make a departure
nonconforming.

- An entry of an enabled group waits in the parked list of its group and class
  while its group cannot send it within *R*, or while older entries of that
  group and class are parked. Parked entries keep their due date and their
  tie order, and leave each list in the order they entered it.
- Whether the group can send an entry of class *c* within *R* is judged by
  its projected eligible time *E_p*, which is max(*E_g*, ``now``) plus the
  charges of the group's entries in class *c* and the classes above it
  (class 0 is the highest) that are not paused, that the limiter has sent to
  their heaps, and whose departures have not been processed. A full group
  counts as *E_g* = ``now``. The group can send the entry when *E_p* ≤
  ``now`` + *R*. Lower classes are left out, so a starved lower class never
  holds back a higher one.
- The charge of an entry is ⌈\ *w* · *I_s,g*\ ⌉ under the group contract
  active when the limiter sends it to its heap, whether it comes from the
  wheel or from its parked list. A command that goes back to its parked list
  gives up its charge, and one that a pause sends back to its heap keeps it.
- Each decision to send an entry takes *E_g*, the full flag and the charges
  as they stand together in one cycle, no earlier than the cycle in which the
  entry reached the limiter. A departure update is therefore seen with both
  its new *E_g* and its charge retired, or with neither.
- An entry that its group could send within *R* may still park when a
  parked head of the same group, in its class or a class above it, is sent
  in the cycle of its decision, when a return pass decides on a head of the
  same group in its class or a class below it in that cycle, when heads
  returned from its own list have not yet reached the scheduler, or when a
  commit of its group is applied while the entry is being admitted. A
  return pass then sends it a few cycles later.
- While an enabled group without a pending commit has a parked entry in an
  unpaused class with *E_p* ≤ ``now`` + *R*, a return pass of the group
  starts within 9 + 2 · *n* counted cycles, where *n* is the number of passes
  of other groups that the return pipeline takes in that time. A pass starts
  when the return pipeline takes its group. A cycle is not counted when the
  scheduler port refuses its offer, or takes another entry while a returned
  head waits, when the group's timer has come due (its wheel slot ends within
  ``now`` + *R*) and is still in the timer wheel, when a walk of the group
  sends one of its heads, or when a bounce of the group is on its way to its
  parked list. The bound is proved at the formal
  size (``make formal-group_return``, tasks ``pass`` and ``pass_events``).
- Group timers run on a wheel of their own, so group-limited traffic costs one
  queue-wheel drain per packet.
- Parked entries of a paused class stay parked. A pause of one class, or a
  low class starved by higher ones, never holds back another class of the
  group.
- No command of an enabled group is presented when, in the cycle before its
  presentation, the group was not full and (*E_g* − ``now``) mod 2^48 lay
  above Λ and below 2^43, with *E_g* taken after every earlier departure of
  the group and ``now`` and Λ of that cycle. Dispatch checks each command
  while it waits to be presented, and one that fails goes back to the head of
  its parked list with its due date and its tie order. It keeps the
  descriptor popped at its pick, which still counts toward the limits until
  its departure. Commands behind it are not held. So no command is presented with a
  stamp beyond the lookahead because of its group.
- A group commit is recorded in the cycle before its write response, so a
  ``GROUP_STATUS`` read after the response shows it pending or applied. It is
  applied once every command of the group picked up to the record cycle has
  departed or gone back. Such a command keeps the old generation and can
  still be presented after the response. Every command of the group picked
  after the record, up to and including the cycle of the switch, goes back
  at its load (to its parked list, or to its heap when its class is paused)
  and is never presented. A commit that disables a group sends its parked
  entries to their heaps in list order, and a later entry of the same list
  never reaches its heap ahead of them.
- A pending group commit is applied within 32 cycles from the later of its
  record and the departure update or return of the last command of its
  group picked up to the record cycle. These are at most the eight commands
  that dispatch holds at the record, and commands picked later never delay
  the switch, so the bound holds whatever the group's traffic. Every other
  group with a commit pending in that time can add 8 cycles, because commits
  are switched one at a time in turn. The switch writes in a cycle without a
  departure update, so the bound also needs departure updates to leave a
  free cycle in every 8 cycles. From the ``GROUP_COMMIT`` write handshake the
  bound is the wait for the record (30 cycles when the register port is
  free), the time dispatch takes to present or send back those commands,
  and the 32 cycles above. A stop or a stalled ``TREADY`` holds a presented
  command, and with it the switch.

Same-queue runs
~~~~~~~~~~~~~~~

The rules in this section are specified but not built yet. Today every
packet goes around the feedback loop (see ``doc/known_issues.rst``).

A queue can be served from one of 16 run registers, so that it sends its
packets closer together than the normal-path turnaround. A run packet is
picked from its run register instead of a class heap, and is presented with
the stamp rule above. Its *E* is exactly the value of the queue recurrence
from the real departure of the packet before it, so the conformance of the
queue and its group, the late rule and the counters are unchanged.

- A run starts at the pick of an entry when the queue holds at least one more
  packet at that pick, a run register is free, the group could send the next
  packet within *R*, and the recurrence would make the next packet eligible
  less than 80,000 ticks (16 cycles) after the later of the entry's *E* and
  ``now``, by both its peak and its bucket term. Otherwise the next packet
  takes the normal path.
- Every later packet of a run is a packet that was linked behind the one
  before it when that one was popped, so it takes no arrival terms. A run
  ends when its queue has no linked packet left, and the next packet is then
  activated or marked as usual.
- A run reads descriptors ahead without popping them. Each run packet is
  popped at its pick, as every other packet is, and its descriptor counts
  toward the depth limit, ``SHARED_LIMIT`` and ``DESC_IN_USE`` until its
  departure.
- Packets of a run depart in enqueue order, and packets of a run can be
  presented in consecutive cycles.
- A run packet competes with the heap roots by class first and due date
  second. On equal due dates a heap entry is picked first. The order between
  two run packets of one class with equal due dates is free.
- The due date *D*\ :sup:`r` of a run packet, used for this order and
  reported in TUSER, is computed before the departures of the earlier packets
  of its run are all known. For packet *k* of a queue,
  *D*\ :sup:`lo`\ :sub:`k` ≤ *D*\ :sup:`r`\ :sub:`k` ≤ *D_k*. *D_k* is the
  recurrence's due date. *D*\ :sup:`lo`\ :sub:`k` is the due date that the
  recurrence gives when it starts from the queue's state after the departure
  of packet *k* − 32 (from reset when there is none, and after the departure
  at which the queue's last commit was applied, if that is later) and lets
  each later packet up to *k* − 1 depart at its own eligible time, with no
  arrival terms. *D*\ :sup:`r` equals *D* for a queue whose packets each
  depart at their own *E*. TUSER *E* is always the recurrence's.
- A commit of a queue in a run ends the run. Packets of the queue picked up to
  the cycle in which the commit is offered keep the old generation. There are
  at most nine of them when the commit's write response returns (eight picked
  and one presented). ``QUEUE_STATUS.PENDING`` reads 1 until the departure of
  the last of them is processed. The next entry is then formed under the new
  generation, or, when the queue is empty, the commit is applied and
  ``PENDING`` clears. Neither a commit nor a ``QUEUE_STATUS`` read of a queue
  in a run waits for its packets to depart.
- A pause of the run's class follows the pause rule below, with one
  difference. A run packet picked before the pause and not presented by the
  cutoff does not go back to the class heap. It stays with its run, ahead of
  the queue's later packets, keeps its popped descriptor (which still counts
  toward the limits), and competes again with its due date when the pause ends.
- A run ends after 16 cycles in which its next packet was eligible within
  *R* and was not picked, unless it holds packets sent back by a pause, and
  the queue's next entry then waits in its heap or in the wheel like any
  other. Cycles in which the next packet is not yet within *R* are not
  counted.
- A global stop holds run packets as it holds other picks.
- A run ends when its group could not send the next packet within *R*, and
  when a run packet fails the group check at the output stage. The next entry
  is then admitted to the group limiter at the tail of its parked list. A run
  packet sent back by the group check, and the packets of its queue picked
  after it, keep their popped descriptors, which count toward the limits
  until they depart. A group commit also ends the runs of the group.
- Reset discards runs with every other entry.

Pause and stop
~~~~~~~~~~~~~~

``PAUSE_MAP`` maps each of the eight pause inputs to a class. A class is
paused while any pause input mapped to it is high. From the 16th cycle after a
pause input rises, no command of a class it pauses is newly presented. A
command already presented stays valid until its handshake. After a
``PAUSE_MAP`` write the cutoff follows the new map from the 16th cycle after
its write response, and either map can apply before then. While
``global_stop`` is high, no command is newly presented from the 16th cycle
after it rises.

A packet of a paused class that was picked before the pause, and has not been
presented by that cutoff, goes back to its class heap with its due date and
its place in the insertion order. Commands of other classes behind it are
presented as usual during the pause. The packet's descriptor was popped at the
pick and stays with the packet, so it is not popped again. It counts toward
the depth limit, ``SHARED_LIMIT`` and ``DESC_IN_USE`` while the packet waits,
as every descriptor does until its departure. Picks held by a
global stop wait in the block instead, because no class can be presented.

A packet that waited through a pause keeps its due date. Its next eligibility
is computed from its actual departure, and the stamp floor covers its group,
so no queue or group releases more than its burst tolerance after a pause. A
pause on one class never holds back another class of the same group.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - enqueue handshake to TVALID of an idle, eligible queue with a free
       wire. A queue is idle from the sixth cycle after the dispatch
       handshake of its last packet
     - 20 cycles or fewer
   * - picks
     - one per cycle sustained, 297.6 Mpps of 64-byte frames
   * - normal-path turnaround, handshake of packet *k* to the first cycle in
       which packet *k+1* of a backlogged, eligible queue can be presented,
       for a packet enqueued two or more cycles before that handshake
     - 16 cycles or fewer
   * - handshake of packet *k* to TVALID of packet *k+1* enqueued from one
       cycle before to five cycles after that handshake
     - 26 cycles or fewer
   * - pause and stop reaction
     - 16 cycles
   * - link utilization when the configured rates sum to the link rate or more
     - 99.5 % or more
   * - delivered rate of a backlogged queue over any 10,000 of its packets
     - within 0.01 % of its setting

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - enqueue and pop on one queue in the same cycle
     - serialized with the pop first: on a one-descriptor queue the pop
       empties it and the enqueue finds it empty, so the new packet is
       activated as the first packet after idle
   * - enqueue against a descriptor of the same queue that has been picked
       and not yet departed (waiting for presentation, or sent back by a
       pause or a group check)
     - the descriptor counts toward the depth and shared limits until its
       dispatch handshake. An enqueue handshaken in that cycle or earlier
       counts it, and one handshaken later does not
   * - arrival on a queue whose previous packet has been picked but not yet
       departed or processed
     - the arrival is marked, and the departure's processing forms the new
       entry with the rules above, so the result does not depend on the order
   * - commit against packets in flight
     - the packet in flight keeps its generation and products, the commit
       applies at the next entry formation
   * - register access against traffic on the same queue
     - a field write changes only the shadow. A commit takes effect for
       enqueue checks no later than the cycle of its write response, and for
       contract arithmetic as stated above
   * - two commits of the same queue
     - applied in order, a pending one replaced by the later one
   * - reset, or the init sweep, against a transfer
     - no port accepts a transfer until ``STATUS.READY`` is 1. A transfer
       offered earlier is held by the master until then
   * - ``pfc_pause`` or ``global_stop`` against a presented command
     - the command stays valid and departs at its handshake

Reset
-----

The block has one clock domain and one reset. One cycle with ``rst_n`` low
resets the block. Reset clears all control state
and starts an init sweep over the per-queue and per-group RAMs, which takes
``NUM_QUEUES`` cycles plus a few. ``s_axis_enq_tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low in every cycle in which
``rst_n`` is low, the first one included, and stay low until the sweep ends
and ``STATUS.READY`` reads 1. ``m_axis_disp_tvalid`` is low in every cycle in
which ``rst_n`` is low and stays low until the sweep ends, so every command
taken gets its departure report.
``m_axis_rej_tvalid``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low from the
first clock edge with ``rst_n`` low until the sweep ends. A reject or a
response that is valid in the first cycle of a reset is taken if its ready is
high, because it answers a transfer the block has finished.
A reset in mid-traffic discards every descriptor and entry. The host must
treat handles in flight at reset as lost, and an AXI4-Lite access taken
before the reset and not yet answered gets no response.

After reset every queue is disabled, has depth limit 0 and generation 0,
every group is disabled, and every counter is zero.

Registers
---------

Registers are 32 bits wide at byte addresses. Writes with ``wstrb`` other
than 0xF are answered SLVERR and change nothing. Reads and writes of
unmapped addresses are answered SLVERR, with read data 0. An address that is
not a multiple of four is answered SLVERR, with read data 0, and changes
nothing. Writes to read-only registers are ignored and answered OKAY. Reads
of write-only registers return 0. Unused bits read 0. Write data bits outside
a register's fields are ignored, and every range check compares the field.

Every access is answered within 64 cycles of the later of its address
handshake (for a write, of its address and data handshakes) and the first
cycle of the response of the transaction served before it.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - 0x0000
     - ``ID``
     - RO
     - 0x43420100
   * - 0x0004
     - ``NUM_QUEUES``
     - RO
     - build parameter
   * - 0x0008
     - ``NUM_GROUPS``
     - RO
     - build parameter
   * - 0x000C
     - ``NUM_CLASSES``
     - RO
     - build parameter
   * - 0x0010
     - ``NUM_DESCRIPTORS``
     - RO
     - build parameter
   * - 0x0020
     - ``STATUS``
     - RO
     - [0] ``READY``, init sweep ended
   * - 0x0024
     - ``OVERHEAD``
     - RW
     - [7:0] per-packet overhead in bytes, reset 0
   * - 0x0028
     - ``RELEASE_LEAD``
     - RW
     - [31:0] *R* in ticks, reset 160,000
   * - 0x002C
     - ``LOOKAHEAD``
     - RW
     - [31:0] Λ in ticks, reset 240,000
   * - 0x0030
     - ``PAUSE_MAP``
     - RW
     - [3p+2:3p] class paused by input p. Reset maps input p to class
       p · ``NUM_CLASSES`` / 8. A class of ``NUM_CLASSES`` or more is refused
       with SLVERR
   * - 0x0034
     - ``SHARED_LIMIT``
     - RW
     - [16:0] descriptors, reset ``NUM_DESCRIPTORS``. A larger value is
       refused with SLVERR
   * - 0x0038
     - ``DESC_IN_USE``
     - RO
     - descriptors enqueued and not yet departed. A read includes every
       accepted enqueue and every departure whose handshake came at least 64
       cycles before its address handshake, and none after its data handshake
   * - 0x0040
     - ``IRQ_STATUS``
     - RW1C
     - sticky bits: [0] ``LATE`` late departure, [1] ``REJECT`` descriptor
       rejected, [2] ``COMMIT_REFUSED``
   * - 0x0044
     - ``IRQ_ENABLE``
     - RW
     - [2:0], reset 0. ``irq`` is high while any enabled status bit is set

A write of a global register takes effect within four cycles after its write
response, and ``PAUSE_MAP`` as stated under "Pause and stop". ``OVERHEAD``
should only be changed while no packet is queued, because the wire length is
fixed when an entry is formed.

Queue window
~~~~~~~~~~~~

The queue window reads and writes the shadow configuration of the queue in
``QUEUE_SELECT``. The shadow of every queue is all zeros after reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - 0x0100
     - ``QUEUE_SELECT``
     - RW
     - [15:0] queue. A value of ``NUM_QUEUES`` or more is refused with SLVERR
   * - 0x0104
     - ``QUEUE_SUSTAIN_LO``
     - RW
     - *I_s* [31:0]
   * - 0x0108
     - ``QUEUE_SUSTAIN_HI``
     - RW
     - [7:0] *I_s* [39:32]
   * - 0x010C
     - ``QUEUE_PEAK_LO``
     - RW
     - *I_p* [31:0]
   * - 0x0110
     - ``QUEUE_PEAK_HI``
     - RW
     - [7:0] *I_p* [39:32]
   * - 0x0114
     - ``QUEUE_BURST``
     - RW
     - [24:0] *B* in bytes
   * - 0x0118
     - ``QUEUE_CONTROL``
     - RW
     - [0] enable, [6:4] class, [24:16] group. A disabled queue rejects new
       descriptors (reason 2) and still sends those it holds
   * - 0x011C
     - ``QUEUE_LIMIT``
     - RW
     - [16:0] depth limit in descriptors
   * - 0x0120
     - ``QUEUE_COMMIT``
     - WO
     - any write commits the selected queue's shadow
   * - 0x0124
     - ``QUEUE_STATUS``
     - RO
     - [0] ``PENDING`` commit waiting for the next entry formation,
       [15:8] contract generation

A queue commit is refused with SLVERR, and ``IRQ_STATUS.COMMIT_REFUSED`` is
set, when *I_p* > *I_s*, either interval is outside 64.0 to 12,800,000.0, *B*
is above 2^24, the class is ``NUM_CLASSES`` or more, the group is
``NUM_GROUPS`` or more, or the limit is above ``NUM_DESCRIPTORS``. The write
response of an accepted queue commit comes 36 cycles after the later of its
write handshakes, or 35 cycles after the first cycle of the response of the
transaction served before it if that is later. An operation of the same
queue in flight delays it by up to seven cycles, and a scrubber visit that
has waited 256 cycles by one cycle, or by eight when it visits the same
queue. The commit is in effect for the queue's state by its write response,
so a packet enqueued in any cycle after the response is presented within the
latency of an idle, eligible queue.

Group window
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - 0x0200
     - ``GROUP_SELECT``
     - RW
     - [15:0] group. A value of ``NUM_GROUPS`` or more is refused with SLVERR
   * - 0x0204 to 0x0214
     - ``GROUP_SUSTAIN_LO`` to ``GROUP_BURST``
     - RW
     - as in the queue window
   * - 0x0218
     - ``GROUP_CONTROL``
     - RW
     - [0] enable
   * - 0x0220
     - ``GROUP_COMMIT``
     - WO
     - any write commits the selected group's shadow
   * - 0x0224
     - ``GROUP_STATUS``
     - RO
     - [0] ``PENDING`` commit recorded and not yet applied, [15:8] contract
       generation of the selected group

A group commit is refused with SLVERR, and ``IRQ_STATUS.COMMIT_REFUSED`` is
set, for the interval and burst reasons of a queue commit. The write response
of a group commit comes 31 cycles after the later of its write handshakes, or
30 cycles after the first cycle of the response of the transaction served
before it if that is later.

Counters
~~~~~~~~

Each queue has three counters, read and cleared through the counter window
for the queue in ``COUNTER_SELECT``:

- Conforming bytes (64 bits). Every departure of the queue adds its wire
  length *w* in bytes.
- Drops (32 bits). Every rejected descriptor of the queue adds one, for
  reasons 2 to 5. A descriptor rejected for reason 1 has no queue.
- Late departures (32 bits). Every departure of the queue that is late by the
  rule of the queue recurrence adds one.

The counters wrap modulo 2^64 and 2^32. The init sweep after reset clears
every counter, and ``STATUS.READY`` reads 1 only after it.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Content
   * - 0x0300
     - ``COUNTER_SELECT``
     - RW
     - [15:0] queue, reset 0. A value of ``NUM_QUEUES`` or more is refused
       with SLVERR
   * - 0x0304
     - ``COUNTER_BYTES_LO``
     - RO
     - bits 31:0 of the selected queue's byte counter. The read captures
       bits 63:32 of the same count
   * - 0x0308
     - ``COUNTER_BYTES_HI``
     - RO
     - bits 63:32 captured by the last read of ``COUNTER_BYTES_LO``, 0 after
       reset until the first such read
   * - 0x030C
     - ``COUNTER_DROPS``
     - RO
     - drops of the selected queue
   * - 0x0310
     - ``COUNTER_LATE``
     - RO
     - late departures of the selected queue
   * - 0x0314
     - ``COUNTER_CLEAR``
     - WO
     - any write clears the three counters of the selected queue

A byte count read as ``COUNTER_BYTES_LO`` followed by ``COUNTER_BYTES_HI`` is
one consistent 64-bit value, even if the counter changes between the two
reads. A change of ``COUNTER_SELECT`` does not change the captured word.

The port event of a byte count or a late departure is the dispatch handshake
of the packet, and the port event of a drop is the enqueue handshake of the
descriptor. Counting lags behind the port events, so reads and clears are
ordered against them with a margin of 64 cycles:

- A read returns a count that includes every byte count and drop whose port
  event came at least 64 cycles before the read address handshake, and no
  event whose port event came after the read data handshake.
- A clear splits the events of each of the three counters, in the order of
  their port events, into earlier ones that are cleared and later ones that
  are counted. No event is counted twice. Every byte count and drop whose
  port event came at least 64 cycles before the later of the two write
  handshakes is cleared, and every event whose port event came after the
  write response is counted.

A late departure is counted once the queue state table has processed it, with
no bound from its dispatch handshake. A read includes it, and a clear cuts
it, only from that point, so a late departure whose dispatch handshake came
long before a read or a clear can still be missing from the read, or be
counted after the clear.

The cut of a clear can fall at a different point for each of the three
counters, because drops and late departures reach the counters over paths of
different length.

A read or clear of the counter window is answered within 16 cycles, whatever
the traffic and however often the counters are accessed. The 16 cycles run
from the later of two cycles: the address handshake of the read (for a clear,
the later of its address and data handshakes), and the first cycle of the
response (RVALID or BVALID) of the transaction served before it. Transactions
are served one at a time, so the second cycle only matters for one that
waited behind another. When a read and a write both wait, the read is served
first if the last transaction served was a write, and the write first
otherwise. A counter access never holds the enqueue stream or any other port.

Interrupt
---------

``irq`` is a level output, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero,
and updated one cycle after the status changes.

``REJECT`` is set no later than 64 cycles after the enqueue handshake of the
rejected descriptor, and ``COMMIT_REFUSED`` by the first cycle of the refused
commit's SLVERR response. ``LATE`` follows the rule of ``COUNTER_LATE``
("Counters"): it is set once the queue state table has processed the late
departure, with no bound from its dispatch handshake.
