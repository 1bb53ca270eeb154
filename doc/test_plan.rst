Test plan
=========

Camelback-TM is verified at two levels. The hardest units have testbenches
of their own, and a top-level testbench drives the ports of ``cbtm_top`` with
the C reference model (``dv/model``) and the C policer (``dv/policer``)
called over DPI. Both are written from ``doc/interface.rst``. Expected values
come from the model, from the policer, or from a short calculation in the
bench for a queue whose contract makes the recurrence simple, and never from
the design. Every test is a target of ``make test`` and runs on a fixed seed.

Top-level testbench
-------------------

The bench in ``dv/top`` is built three times:

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - Use
   * - reduced
     - ``rtl/cbtm_reduced.f``
     - most directed and random tests
   * - wrap
     - reduced, with ``NOW_AT_RESET`` 40,000,000 ticks before the wrap
     - tests that cross the wrap of the time base
   * - default
     - ``rtl/cbtm.f``
     - full sizes, throughput, utilization and scale

The checks below run on every test, whatever it drives:

- AXI4-Stream rules on the reject and dispatch streams (TVALID held, TDATA
  and TUSER stable until the handshake), and no output valid in reset or in
  the init sweep.
- The departure report. Reports are matched in order to the dispatch
  handshakes, each within one cycle of its handshake, and must carry the
  handshake's queue and *a* = max(*p*, ``now``) with ``now`` of the handshake
  cycle. The bench accepts a delay of 0 or 1 cycles, fails a run that mixes
  the two, and prints the delay it saw in the ``SUMMARY`` line.
- No frame starts before the previous one ends on the wire.
- The model checks every presented command (handle, length, class, group,
  generation, *E*, *D*, stamp floor), the order within each class (see
  below), every reject reason, and that each accepted descriptor departs
  exactly once. It also checks that no entry's *E* lies more than 2 *L*
  after its formation.
- The policer checks every departure against the queue and group contracts.
  The bench fails the run unless the policer saw every departure.
- No command of a paused class or under ``global_stop`` is newly presented
  from the 16th cycle after the input rose.
- At the end, ``IRQ_STATUS`` and ``irq`` are compared with what the model and
  the bench saw, and the three counters of every queue that had an enqueue
  handshake are read over AXI4-Lite and compared with the model's counts.
  The scan stops after 20 mismatches, which already fail the run.
- A cycle watchdog fails the run when nothing moves while descriptors are
  outstanding.

Descriptor limits
-----------------

The model counts a descriptor toward its queue's depth limit and toward
``SHARED_LIMIT`` from its enqueue handshake to its dispatch handshake, as the
specification does, whether it waits in its queue, has been picked, or was
sent back by a pause or a group check. An enqueue in the cycle of a dispatch
handshake still counts the departing descriptor. The counts in the enqueue
cycle are therefore exact, except for earlier descriptors whose reject may
still come. A depth or shared reject is allowed only when the count with
those descriptors reaches the limit, and an accept only when the count
without them stays below it.

Order checks
------------

The model keeps every waiting entry in a ready set of its class from the
cycle by which the block must have put it in its heap. That cycle is the
latest of the enqueue handshake, the previous handshake of the queue and
*E* − *R*, plus 38 cycles (20 cycles enqueue to TVALID, 16 cycles
turnaround, a fine wheel slot and rounding) plus Λ. Cycles in which a
command waits for TREADY are not counted. When a command is presented, an
entry in the ready set is judged against it as follows:

- a waiting entry of a higher class is an error,
- in the same class, a waiting entry with an earlier due date, or the same
  due date and an earlier ready cycle, is an error.

An entry is judged only if its class was not paused or stopped within the
last order window (54 cycles plus Λ, 102 cycles at reset) and it has
waited less than 2^46 ticks. The walk stops after 1,024 entries that
cannot be judged.

The same entries bound the wait of an idle link. When nothing has been
presented or departed for an order window plus two maximum frames (238
cycles), which covers a wire booked up to Λ by the last pick, and an entry
that would be judged waits, the model reports it. The check runs every 16
cycles.

An entry of an enabled group can legally wait parked, so the model decides
from the ports when the group has let every entry of a class through. It
charges each formed entry of the group ⌈*w* · *I_s,g*⌉, with the largest
sustained interval among the active contract and the recorded commits, from
the earliest cycle in which the entry can leave the wheel (*E* − *R* less
two fine slots) until its departure. The group is open for class *c* while

    max(*E_g*, ``now``) + charges of classes 0 to *c* ≤ ``now`` + *R*

and an entry of the group is judged like any other once its group has been
open for its class for a whole order window, with no commit recorded and not yet seen
applied, no commit applied within the window, and *E_g* within ``now`` + Λ
over the window, so that no command of the group can have bounced. The
condition takes the charges of every entry that can have reached the
limiter, paused classes included, so it never counts fewer than the block
holds.

While the group is not open, the model still checks the order of its parked
lists. A list leaves in the order it entered, and a returned entry keeps its
due date and tie order, so an entry of the same group and class that surely
reached the limiter before the presented one could, and has an earlier or
the same due date, must be presented first. An entry surely reached the
limiter only if its *E* − *R* had passed by its enqueue and its queue's last
handshake, because it then skips the wheel and arrives within an order window
of the later of the two. The wheel's release is not bounded
(``doc/interface.rst``, "Scheduling"), so an entry that can have waited there
gives no arrival bound. The rule is waived while a command of the group can
have bounced, and for an order window after a commit of the group.

Release lead and lookahead writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write of ``RELEASE_LEAD`` or ``LOOKAHEAD`` takes effect within four cycles
after its response, and the wheel keeps releasing up to the largest
``now`` + *R* reached (``doc/interface.rst``, "Release lead and
lookahead"). The model takes each write at its response and keeps both
values for the four cycles after it. It handles a write as follows:

- Every *R* in force since reset is kept with its response cycle. The
  earliest cycle in which an entry can leave the wheel, which starts its
  group charge and bounds its place in a FIFO or list order check, is the
  earliest under any of them.
- A lowered *R* delays every entry still in a ready set by the difference,
  and an entry formed within 20 cycles of the write no longer counts as
  having skipped the wheel. A raised *R* counts the group charges that can
  now reach the limiter.
- Every group is judged again under the new *R*.
- A raised Λ delays every entry still in a ready set by the difference.
  After a lowering, the earlier Λ holds for the order window and the bounce
  window until that much time has passed, because the wire can still be
  booked up to it.

The parking check below takes the larger Λ until five cycles after a
write's response.

Group commits
~~~~~~~~~~~~~

A group commit is recorded in the cycle before its write response and
applied once the commands of the group picked up to the record have departed
or gone back. The model learns the apply
from the group generation in TUSER, or from a ``GROUP_STATUS`` read that
shows it. The apply cycle matters only when the debt limit clamps the
bucket point, and the model then takes the first cycle that explains the
stamp, between the later of the write handshake and the group's last
departure, and the presentation. A commit recorded while the previous one
is certainly pending replaces it, which the model knows only while a
command of the group presented before the earlier write handshake is still
presented. Otherwise it takes the earlier commit as applied.

``GROUP_STATUS`` reads are checked as follows:

.. list-table::
   :header-rows: 1

   * - Situation at the read
     - Allowed value
   * - every recorded commit seen applied
     - ``PENDING`` 0, generation of the last applied commit
   * - a command of the group presented since before the first unseen
       commit's write handshake is still presented
     - ``PENDING`` 1, generation before that commit
   * - otherwise
     - any ``PENDING``, a generation between the applied one and the last
       recorded one. A read of ``PENDING`` 0 with the last generation
       applies the commits in the model

A command that bounces keeps its descriptor, which still counts toward the
limits until it departs (see the descriptor limits above).

Parking tests
~~~~~~~~~~~~~

The ``top_park`` tests add one check of their own. A command of a group
whose *E_g* lies more than Λ ahead must go back to its parked list, so a
presentation fails the run when its stamp lies more than Λ beyond ``now``
and above max(``wire_free``, ``now``, *E_q*), which means that its group
raised it. A stamp can also pass Λ by ``wire_free`` alone, behind a frame
whose own stamp lay near Λ. Such stamps are counted on the summary line and
do not fail the run. The group rate shares of ``top_park_s5`` and ``top_park_over`` (99 %
of the sustained group rate over the window) show that the group is not
held back. They are no accuracy measurement, because the requirements set
the 0.01 % figure for queues only.

Same-queue runs
~~~~~~~~~~~~~~~

A packet may be a run packet when it was enqueued no later than the
presentation of the packet before it, so that it was linked at that
packet's pop, and either the peak term of the packet before lies within 16
cycles (⌈\ *P_p*\ ⌉ below 80,000 ticks) or the packet before may itself have
been a run packet. The second case is there because a run, once started,
takes every linked packet whatever its length. Every other packet keeps the
exact check of *E* and *D*. For a packet that may be a run packet the model applies the
rules of the specification ("Same-queue runs"):

- TUSER *E* is checked exactly against the recurrence from the real
  departure before.
- The reported due date must lie from *D*\ :sup:`lo` to *D*. The model keeps
  the queue state before each of the last 32 departures of a queue, with the
  products and *E* of the departed entry, and replays the departures after
  the window start (32 packets back, or the departure at which the last
  commit applied) at their own *E* without arrival terms. A replay that
  starts from a full bucket takes the packet's own *E* for its first step.
  When every replayed packet did depart at its own *E*, the check stays
  exact.
- The order checks take the reported due date of the presented packet and
  the recurrence's due date of each waiting entry. The latter is never below
  the *D*\ :sup:`r` the entry may report, so an earlier waiting due date still
  proves a wrong order. A FIFO tie is not judged when both packets may be run
  packets, and the parked-list order of a group is not judged against a
  packet that may be a run packet, because the specification does not order
  run packets against parked entries.
- After a commit of a running queue, packets under the old generation are
  accepted while the commit waits behind them, at most nine of them from the
  write response on, and each must have been enqueued by the cycle of that
  response. The model applies the commit at a departure and takes it back
  when the next packet still carries the old generation.

The run tests in ``dv/top/cbtm_tb_run.svh`` and
``dv/top/cbtm_tb_run_plan.svh`` use the reduced build. The first nine each
drive one fast queue of 64-byte frames, alone on the link during its rate
windows and backlogged throughout. A window is 10,000 packets, the figure of
the specification, and counts their wire bytes over the time from the
departure of the first to the departure of the one after the last. It is
given a quarter more cycles than the sustained interval needs. Every window
fails when its rate misses the target, and also when no packet of the queue
is presented within 16 cycles of the handshake before it, which only a run
can do.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Traffic
     - Checks beyond the common ones
   * - ``top_run_line_rate``
     - 200 Gb/s, *I_p* = *I_s* = 64.0, *B* = 0
     - rate within 0.01 % over 10,000 packets, and at least one packet
       presented in the cycle after the handshake before it
   * - ``top_run_pause``
     - 100 Gb/s in class 0 with depth limit 16, six pauses of 40 to 400
       cycles on inputs 0 and 1, a class 3 queue loaded during each pause
     - rate within 0.01 % before and after every pause, two descriptors
       beyond the depth limit rejected during each pause, the class 3 queue
       departs during the pause
   * - ``top_run_stop``
     - 100 Gb/s in class 0 beside a second 100 Gb/s queue of class 1, four
       stops of 40 to 400 cycles
     - ``DESC_IN_USE`` read under the stop equals the descriptors outstanding
       at the ports, rate within 0.01 % after every stop
   * - ``top_run_commit``
     - 100 Gb/s with 48 descriptors queued, committed to 50, 80 and
       100 Gb/s while it runs
     - ``QUEUE_STATUS`` polled from the write response: pending with the old
       generation only before the first entry of the new one is presented,
       applied with the new generation, and no old-generation handshake
       after that read. At most nine old-generation departures after the
       write response, none after a new-generation one, rate within 0.01 %
       under every contract
   * - ``top_run_reset``
     - 100 Gb/s, reset three times at a random point of the run with TREADY
       high 70 to 90 % of cycles
     - ``DESC_IN_USE`` 0 and ``QUEUE_STATUS`` 0 after the sweep, the queue
       backlogged at the reset, rate within 0.01 % before every reset and
       after the last one
   * - ``top_run_idle``
     - 100 Gb/s in class 1, three rounds of eight jumbo frames of class 0
     - the queue waits more than 16 cycles between two presentations in every
       round, rate within 0.01 % after every round
   * - ``top_run_group``
     - 100 Gb/s alone in group 1 at 50 Gb/s, then the group at 150 Gb/s,
       then back at 50 Gb/s
     - 99 % of the group's sustained rate while the group binds (the share
       used by the parking tests), rate within 0.01 % of the queue's own
       setting while the group is at 150 Gb/s
   * - ``top_run_commit_held``
     - 100 Gb/s with 48 descriptors queued, committed to 50, 100, 80 and
       100 Gb/s, twice with TREADY held low from a presentation of the queue
       and twice with class 0 paused, each hold kept until the write
       response, then committed twice under one hold (50 then 100 Gb/s held,
       80 then 50 Gb/s paused)
     - the checks of ``top_run_commit``, and while the hold lasts the write
       response returns within 400 cycles, ``QUEUE_STATUS`` reads pending
       with the old generation and ``DESC_IN_USE`` equals the descriptors
       outstanding. At least one old-generation departure after the write
       response, because the held packets were picked before the commit.
       After two commits the generation is one higher and the rate is the
       second contract's
   * - ``top_run_park``
     - two 100 Gb/s queues of class 1 in group 2 at 150 Gb/s, the first
       alone and then both backlogged for two rounds of 30,000 cycles, then
       two rounds of four jumbo frames from a class 0 queue of the group
       while the first queue runs
     - 99 % of the group's sustained rate while both are backlogged, both
       queues depart then, no stamp beyond the lookahead during the jumbo
       rounds, rate of the first within 0.01 % while alone and after each
       round
   * - ``top_run_burst``
     - 400 frames loaded under a stop into a queue with *I_s* = 128.0,
       *I_p* = 64.0 and *B* = 8,400 bytes and kept backlogged up to 10,250
       frames, a second backlog as soon as it drains and a third after
       1,000 idle cycles
     - the peak rate within 0.01 % over frames 2 to 150 of the first and
       third backlogs and the sustained rate over the 10,000 frames from
       frame 250 of every backlog, at least two frames presented in
       consecutive cycles at the peak rate, which the model checks as every
       other command
   * - ``top_run_slots``
     - fourteen 14 Gb/s queues of class 0, then five 25 Gb/s queues of
       class 0 beside four 15 Gb/s queues of class 3, which is then paused
       for 8 ms while a 50 Gb/s queue of class 2 and a 1 Gb/s queue of
       class 1 with a 200 Gb/s peak and a 100-frame burst are loaded
     - every queue's rate within 0.01 % over 10,000 packets, the 1 Gb/s
       queue from its 250th departure, after its burst
   * - ``top_run_limits``
     - four 30 Gb/s queues of class 3 with ``QUEUE_LIMIT`` 4, offered one
       descriptor beyond it, five pauses of class 3, then ``QUEUE_LIMIT`` 8
       under a ``SHARED_LIMIT`` of 10 with five more pauses
     - every accept and reject by the model, ``DESC_IN_USE`` equal to the
       descriptors outstanding in each pause and never above
       ``SHARED_LIMIT``, two descriptors per queue beyond the limits
       rejected in each pause, depth and shared rejects both seen, and the
       rate of each queue within 0.01 % before each pause of the first part
   * - ``top_run_due_date``
     - a 200 Gb/s queue with *B* = 0 in a 100 Gb/s group, single frames of
       a class 0 queue whose *D* lies 20,000 ticks after its *E*, TREADY
       held for 200 cycles three times on the group's queue, then two
       40 Gb/s queues of class 1 with one contract beside it and TREADY
       held once more on one of them
     - order and reported *D* bounds of every command by the model, the
       rate of the two class 1 queues within 0.01 %, and the count of their
       commands with equal *D* printed

Every top-level test also has a target ``test-runs-NAME`` that builds and
runs it with the run slots in use (``CBTM_RUNS_ON``) under ``build/runs``.
These targets are not part of ``make test``. The run tests above but
``top_run_line_rate``, with ``top_rate_s2``, ``top_park_r2`` and
``top_r8_one_class``, were run this way on ``550003b`` with the
10,000-packet windows, and their figures are in ``doc/known_issues.rst``
("Not built yet").

A rate window starts and ends on departures. When the first departure of
a window lags its bucket point, the queue catches up by at most τ, so it
reads above its rate by up to τ / (*n* · *P_s* − τ) over *n* packets. With a
burst of one frame and 10,000 packets that is +0.010001 %, which fails the
0.01 % bound although every departure conforms (``doc/known_issues.rst``).

The bench prints the presentations and handshakes of one queue with
``+TRACE_QUEUE=N``, or of every queue with ``+TRACE_ALL``, from cycle
``+TRACE_FROM`` for ``+TRACE_CYCLES`` cycles (200 unless given). The trace
changes no check.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``calc``
     - conformance calculator against a C reference on random operands and
       directed cases (idle queue after the init sweep, sparse packets,
       commits)
   * - ``calc_debt_window``
     - the debt clamp at commit near the edge of the ahead window (R9)
   * - ``desc_store``, ``desc_store_reduced``
     - descriptor store: reject reasons in check order, depth and shared
       limits, limit and commit changes, reset and the sweep, one enqueue and
       one pop per cycle (R8), head releases with their links and reads of
       queued descriptors mixed with enqueues, ``more`` saturating at 31, and
       the second link, run number and valid bits of every read against the
       model, with a random count behind at or below the true one and
       enqueues in the cycle of the read (R11). TREADY is checked low in
       every reset cycle, and an enqueue is on offer as ``rst_n`` falls
       while ``sys_ready`` is still 1 (L14)
   * - ``dispatch``
     - dispatch, group limiter and wire unit with scripted picks: stamp
       floor, group recurrence, group commits under traffic (S4), one group
       at line rate with 64-byte frames (R2), and bounced commands that
       reach the scheduler again charged under the contract in force at
       their send. No entry of an enabled group reaches the scheduler
       while a lower bound of the *E_p* its decision saw lies more than one
       cycle of ticks beyond ``now`` + *R*. The bound is the lowest excess
       over the entry's stay, each taken with *E_g* as of the departure
       updates and with the charges of the entries of its list that left
       ahead of it. A directed walk after a held commit sends 16 heads of
       one group whose charges reach *R* before the list is empty
   * - ``group``
     - group limiter alone in the reduced build, with stand-ins for the
       scheduler (random TREADY), dispatch (pick-time lookups, departure
       updates from the group recurrence, bounces and pause returns), the
       register block (commits, ``GROUP_STATUS``) and the time base. Every
       entry leaves on ``to_sched`` exactly once with its entry, tie stamp
       and descriptor, disabled groups pass in input order with charge 0,
       and the charge is ⌈\ *w* · *I_s*\ ⌉ of the active contract. Within a
       group and class, entries leave in list order and a bounced entry
       leaves ahead of later admissions. No entry leaves while a lower bound
       of its class's *E_p* stays beyond ``now`` + *R*, counting the charges
       of entries of its list that admission sent ahead of it even while
       they wait in the limiter's output, and a group whose
       upper bound of *E_p* for its highest waiting class is within *R*
       returns an entry within 64 + 8 · ``NUM_GROUPS`` cycles. Parked entries
       of a paused class stay parked, a resumed class gets its head back with
       dispatch frozen (S5), and class 0 is sent while a starved class 1
       holds charges beyond *R*. In a 150 Gb/s group whose class 0 asks for
       96 Gb/s, and then 91.2 Gb/s, of 64-byte frames while class 1 stays
       backlogged, class 0 must get 99 % of its demand and both classes
       together 99 % of the group's rate over 12,000 cycles. In
       ``group_disable_drain`` a group with entries parked in two classes is
       disabled under traffic. No new entry may pass an entry parked before
       the switch, and the parked entries must leave in less than a tenth of
       the time their old contract would take. Directed cases offer an entry from eight
       cycles before to four cycles after, or resume a class with a parked
       head from eight cycles before to six cycles after, a departure update
       that raises *E_g* as it retires the departed
       charge, so the entry must stay parked whatever state the limiter reads.
       The same cases run after a reset, so that the update also clears the
       full flag, and an entry is offered around two updates in consecutive
       cycles, a small charge and then a large one. A class 1 entry parked
       behind the charge of a class 0 jumbo frame of a group with a burst
       tolerance must come back within 64 + 8 · ``NUM_GROUPS`` cycles of its
       *E_p* coming within *R*, although the jumbo's departure raises *E_g*
       by its peak term only. Twelve class 1 entries parked behind a class
       0 jumbo are opened by a pause of class 0 while the scheduler port
       refuses, so the first walk fills the return FIFO, and once the port
       takes heads again the group checker's count for the next pass must
       stay within 9 (``+phase=heads_waiting`` runs this case alone).
       A group with a class 0 send waiting in the admission FIFO behind a
       refusing port parks a class 1 entry and is held by admission, while
       the parked entries of fifteen other groups move the round-robin
       pointer past it. Once its send leaves, it must be the next group the
       return pipeline takes (``+phase=held_take``).
       An entry offered once ``GROUP_STATUS`` shows applied a commit that
       takes the burst tolerance away from a group in debt must stay parked,
       and entries parked under one contract and sent after a commit must
       carry the charge of the new one. Sixteen groups whose buckets lie
       behind ``now`` are committed back and forth for a whole scrub sweep,
       and a lookup must then read full. Pending commits
       are checked through ``GROUP_STATUS`` and ``rsp_pending``, are applied
       only once no lookup of the group made without the commit pending is
       outstanding, count once when
       replaced, and a disable drains the parked entries in list order.
       Every lookup is answered three cycles after its check with the
       expected fields, and ``group_commit_ready`` stays high after the init
       sweep. A reset that leaves the merge register on the last group, whose
       charge words hold one tick more retired than added, must pass the
       group checker (admission reads that group in the sweep's last cycle).
       Reset in traffic, and returns per cycle
       with every group over its rate (printed, not judged)
   * - ``group_seeds``
     - the ``group`` bench with seeds 2 to 11, one log per seed
   * - ``group_charge_timer``
     - the ``group`` bench with ``+phase=charge_timer`` alone. A class 1
       entry parks behind a class 0 charge of 24 cycles while *E_g* lies
       ahead of ``now`` within *R*. The timer that the failing return pass
       sets from the charges must not lie after the model's *E_p*, and the
       entry must come back within 1,000 cycles.
   * - ``group_lead_raise``, ``group_late_timer``, ``group_recharge_timer``
     - the ``group`` bench with ``+phase=lead_raise``, ``late_timer`` or
       ``recharge_timer`` alone, each a way for a group to come within *R*
       with no event of its own. A write raises *R* above charges that
       exceeded the old *R*. A departure at the peak rate moves *E_g* by half
       the charge it retires, below a timer set from the charges. A commit
       cuts the charge of a parked head, and the pass that sends it sets its
       timer from the stored charge. In each case the group checker's wait
       for a return pass must stay within 9 counted cycles, and the parked
       entry must leave within 24 cycles of the model's *E_p* coming within
       *R*.
   * - ``group_short_resets``, ``group_short_resets_seeds``
     - the ``group`` bench on seed 1, and on seeds 2 to 11, with twelve
       resets of one to four cycles that start zero to two cycles after a
       pick, so the lookup pipeline is cleared under a pick (L16)
       (``GROUP_SEEDS`` in ``dv/group/test.mk``)
   * - ``group_model``
     - the ``group`` bench around a behavioural limiter in ``dv/group``,
       written from the specification, which shows that the bench passes a
       limiter that follows the rules
   * - ``group_model_faults``
     - nineteen deliberate test faults in that behavioural limiter (listed in
       ``dv/group/test.mk``), each of which the bench must fail
   * - ``qstate``, ``qstate_calc``, ``qstate_default``
     - queue state table: arrival against a packet in flight with the hold
       varied from 0 to 20 cycles (R4), pending and replaced commits,
       stalled outputs, the scrubber, with a calculator model or the real
       calculator
   * - ``qstate_rate``
     - activations and feedbacks at one op per cycle (R6)
   * - ``qstate_run_back_to_back``
     - run feedbacks of one queue in every cycle and every second cycle, with
       commits, status reads and scrubs of the queue between, final
       feedbacks and run-end ops, the run status driven by the bench and the
       exact lane modelled with ``dv/calc/calc_ref.c``: written state, entries
       and late events against the reference, commit and status waits of
       seven cycles at most, the scrub skip
   * - ``run_chain``
     - run chain step alone, 2,000,000 cycles across the 48-bit wrap: loads
       of full buckets, TDT at ``now`` and one fraction either side, TDT
       2\ :sup:`40` behind, *S* and *E* at the window edges, τ = 0 and the
       largest τ, then random contracts, products, group bounds and holds:
       *S̃*, *Ẽ*, *Ẽ* − τ, the departure bound, *D̃* and the three gates
       against ``dv/run/run_ref.c`` in every cycle, and the checker's
       carried-register invariants
   * - ``run_rank``
     - run slot ranking alone, 200,000 cycles of random offers, classes and
       due dates with frequent ties: best slot, class and *D̃* against
       ``dv/run/run_ref.c``, lower slot first on a tie
   * - ``run_ring``
     - run slot ring alone with its part of the ring RAM (the wrapper's
       simulation model), 400,000 cycles against a model of one queue's
       list and of the store's reads (links and second links with their
       valid bits from ``read_behind`` and from enqueues in the access
       cycle), with enqueue and pick rates that change every 5,000 cycles,
       one phase in four at the line rate (an enqueue, a read, a pick and a
       departure in every cycle the ring allows), refill grants withheld at
       random except after a pick, departures, rewinds, runs that end at an
       empty queue or at random, and stale links for descriptors with
       nothing behind them: every read target still in the queue,
       ``read_behind`` never above the descriptors behind it, picks in queue
       order with sent-back ones first, release links, next lengths and
       products (head and look-up port, entries from the last picked one to
       six ahead) against the model, reads taken straight from a response, a
       streak of at least eight reads and of at least 32 picks in consecutive
       cycles, refill words both loaded and dropped, RAM writes of an earlier
       run dropped, the ring full for part of the run, the checker's pointer
       order, and every valid window entry equal to the last RAM write of its
       index (checker)
   * - ``run_keys``
     - a run slot's keys alone, 200,000 cycles of pushes, pops and clears
       within the depth, with eligible times around the lead: head due date,
       close flag, lead test and count against a queue of the pushed keys in
       every cycle
   * - ``wheel``, ``wheel_reduced``
     - timing wheel: entries due on arrival and at the edge of the lead,
       several entries per slot, reset with an entry on offer
   * - ``wheel_coarse``
     - entries past levels 0 and 1 with ``now`` accelerated, so that level-2
       slots pass (R7)
   * - ``wheel_lead``
     - ``RELEASE_LEAD`` written to a random value up to 1,000,000 ticks every
       100 to 800 cycles for 150,000 cycles while entries wait, a third of
       them between the new horizon and the old one. No release before the
       largest ``now`` + *R* since reset, and the release bound from the
       lead in force (L17)
   * - ``wheel_lead_spike``
     - ``RELEASE_LEAD`` raised to 600,000 to 3,000,000 ticks and lowered to
       200,000 or less 1 to 12 cycles later, while nodes wait 0.5 to 2.2
       million ticks ahead in level 0 and 9 to 60 million ticks ahead in
       level 1. 80 rounds with sixteen level-0 nodes and a reset just after
       a raise, then 120 rounds with three level-0 nodes that pause up to
       400 cycles, so level 0 is often empty. No release before the largest
       ``now`` + *R* since reset (L23)
   * - ``sched``, ``sched_reduced``, ``sched_rate``
     - class heaps against a reference: due-date and insertion order, reset,
       back-to-back extracts from one class (R8)
   * - ``regs``
     - register block on both builds. Readies are checked low in every reset
       cycle, and a read, a write and their response readies offered in the
       first reset cycle are answered after the sweep (L14). Counter reads
       wait behind a queue commit whose BREADY comes one to three cycles
       after BVALID (L15)
   * - ``policer``
     - the policer's directed cases and a random cross-check against a
       reference on an unwrapped time line
   * - ``top_model_selftest``
     - the reference model's self-test

The ``group`` bench sees the limiter only at its ports, so some rules are
checked through bounds and some not at all:

- Whether an entry is parked is inferred from the projected eligible time.
  The bench computes a lower bound of *E_p* for the rule that an entry must
  park, and an upper bound for the rule that it must return. An entry near
  either bound is not judged. For two cycles after a departure update the
  lower bound is the smaller of the states before and after it, each with
  its own charges. With two updates of a group in that window the state
  before them is counted without the retired charges.
- The upper bound counts the charges of paused classes, so a paused class
  above the waiting one can hide a missed return.
- The return bound is applied only to groups with τ = 0 in random traffic,
  because with a burst tolerance *E_p* can fall faster than the timer armed
  from it. The directed case of a bursty group applies it after one such
  fall.
- An entry already taken from its list may still wait at the output, so the
  order, pause and pending checks allow it 16 cycles.
- The charge of an entry sent within 8 cycles of a commit may follow either
  contract.
- The commit bound of the specification is checked at ``GROUP_STATUS``
  reads: 32 cycles after the later of the commit and the departure or
  return of the last pick of the group looked up without it pending, and 8 more for every other group whose commit was pending at some time
  from the commit to the read.
- Timer arming, the return request set and the single read of a head in the
  return pipeline (P1) are seen only through their effect on ``to_sched``.
- A lookup may report full whenever ⌈\ *S_g*\ ⌉ + τ is behind ``now``. It
  must report full once ⌈\ *S_g*\ ⌉ + τ has been behind for a scrub sweep
  and 64 cycles, which the bench checks only while it knows *S_g* exactly,
  from a departure update and then commits with τ = 0 on both sides. The
  floor clamp of the scrubber is not reached.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Build
     - Covers
   * - ``top_smoke``
     - reduced
     - 16 queues in every class, mixed lengths
   * - ``top_random_reduced``
     - reduced
     - every queue, random contracts, groups, pauses, stops, backpressure on
       both output streams, commits on busy queues, a refused commit, bad
       descriptors. Feed depth 6 against limits of 6 to 12, so rejects stay
       below 10 % (checked)
   * - ``top_random_rejects``
     - reduced
     - the same with feed depth 12 and ``SHARED_LIMIT`` at 7 per queue, so
       most descriptors are rejected for reasons 4 and 5 (checked)
   * - ``top_random_default``
     - default
     - the random test on 1,024 queues
   * - ``top_rejects``
     - reduced
     - every reject reason, reject stream stalled, enqueue backpressured
   * - ``top_reset``
     - reduced
     - reset in mid-traffic, a write and a read offered in the first cycle
       after reset
   * - ``top_counters_live``
     - reduced
     - counters read under traffic with the model's ordering interval, the
       64-bit byte count from a low then a high read, clears under traffic
       and while quiet, a refused ``COUNTER_SELECT``, writes to read-only
       counters, drops of reasons 2 to 4, late departures from long pauses
   * - ``top_eligible_flag``
     - reduced
     - arrivals from 40 cycles before to 400 cycles after the queue's stored
       eligible time, checked as *E* = *D* = max(stored, *A*)
   * - ``top_rate_cut``
     - reduced
     - rate cut and rise on a backlogged lone queue with every departure gap
       checked exactly, then a cut with a spent burst beside other classes
   * - ``top_burst_full``
     - reduced
     - 1 Mb/s, 16 MiB bucket, 200 Gb/s peak, after two commits on the idle
       queue: 2^24 wire bytes at line rate right after reset, then three
       packets at the sustained rate, each *E* and *a* from the bench's
       recurrence
   * - ``top_burst_wrap``
     - wrap
     - the same across the wrap of the time base
   * - ``top_commit_waiting``
     - reduced
     - commit to a rate 1,000 times faster while the queue's entry waits
       1,182,208,000 ticks in the wheel, then while an entry waits in the heap
       of a paused class
   * - ``top_paused_pick``
     - reduced
     - class 0 paused while a command waits for TREADY, alternately a class 0
       command and a command of another class, other classes must keep
       sending. The bench cannot see whether a class 0 pick waits behind the
       held command, so each round only makes that likely
   * - ``top_wrap_slow``
     - wrap
     - three slow queues with packets on both sides of the wrap, every gap
       checked exactly
   * - ``top_one_slot``
     - default
     - 8,192 entries due in one 2,048-tick slot, most of them formed past
       wheel level 0, sent in formation order with 99.5 % utilization or
       more
   * - ``top_scale_256_c4``, ``top_scale_256_c8``, ``top_scale_1024_c4``,
       ``top_scale_1024_c8``, ``top_scale_8192_c4``, ``top_scale_8192_c8``
     - default
     - the given number of backlogged queues in four or eight classes,
       utilization 99.5 % or more, then pauses, stops and TREADY
       backpressure. With four classes, queues use classes 0 to 3 and
       ``PAUSE_MAP`` sends input *p* to class *p* / 2
   * - ``top_r1_rate``
     - reduced
     - delivered rate of a lone backlogged queue over 10,000 or 2,000 packets
   * - ``top_r3_group_classes``
     - reduced
     - a starved and then a paused low class of a group, the high class runs
   * - ``top_r4_inflight``
     - reduced
     - enqueue while the previous packet is in flight, TREADY held 0 to 20
       cycles
   * - ``top_r5_sparse``
     - wrap
     - sparse packets on idle queues across the wrap, no late departure
   * - ``top_r6_empty``
     - default
     - every packet finds its queue empty, all 8,192 queues, throughput and
       utilization
   * - ``top_r7_wheel_level1``
     - default
     - every entry formed past wheel level 0
   * - ``top_r8_one_class``
     - default
     - all queues backlogged in one class with 64-byte frames, 297.6 Mpps
   * - ``top_r9_debt_clamp``
     - reduced
     - rate rise and burst cuts after a spent 16 MiB burst
   * - ``top_r10_stalled_commit``
     - reduced
     - commits while the queue's command is held at the output
   * - ``top_s4_group_rate``
     - reduced
     - group rate cut and rise under traffic
   * - ``top_s6_stamp_hold``
     - reduced
     - stamp one cycle ahead at presentation, TREADY held 10 cycles
   * - ``top_latency``
     - default
     - enqueue to TVALID of an idle eligible queue, 20 cycles or fewer
   * - ``top_latency_group``
     - reduced
     - the same for two queues of an enabled group, 60 packets one at a
       time, then 1,200 packets of 16 queues in four open groups (100 Gb/s
       contracts, under 20 Gb/s offered to each), one packet every 3 to 10
       cycles on a queue with nothing out for 24 cycles, so that the packets
       before it are still in flight and update their group. Every packet is
       a sample and must reach TVALID within 20 cycles of its enqueue
       handshake. 24,000 cycles
   * - ``top_commit_latency``
     - reduced
     - eleven queues each enqueued 1 to 11 cycles after its commit response,
       TVALID within 20 cycles and departure at *E* (the response cycle itself
       is not covered, because the bench's model orders an enqueue before a
       commit response of the same cycle)
   * - ``top_counter_load``
     - reduced
     - 192 queues at 200 Gb/s in all classes with 64-byte frames at full
       load and ``LOOKAHEAD`` at its largest value (0xFFFFFFFF), with drops of
       reasons 2 and 3. Picks run at one per cycle until the wire is booked
       about 220 cycles ahead, where the release lead holds the queues back,
       and at the line rate after that, so the counters see a departure, and
       soon a late departure, in most cycles. With that lookahead the order
       window outlasts the run and no order is judged. The three counters of
       a busy queue are read every few cycles and cleared every third time.
       Every value is checked against the model's ordering interval, and
       every counter read or clear must be answered within 16 cycles of the
       later of its address handshake and the previous response. The wait
       from VALID is printed. 16,000 cycles of load, the first access after
       300, and 37,800 cycles with the counter scan at the end (listed in
       ``dv/known_failures.txt``)
   * - ``top_pause_limits``
     - reduced
     - 16 class 0 queues with a depth limit of 2 are filled under a stop.
       The first command is held by TREADY while picks gather behind it,
       class 0 is paused and the command is let go. ``SHARED_LIMIT`` is set
       to the descriptors in use plus 0, 1 or 2, ``DESC_IN_USE`` must read
       the descriptors enqueued and not departed, and then every class 0
       queue and some idle class 1 queues get one more descriptor, each
       accepted or rejected (reasons 4 and 5) as the model decides. Twelve
       rounds with 64-byte or mixed frames, 9,400 cycles (listed in
       ``dv/known_failures.txt``)
   * - ``top_group_commit_traffic``
     - reduced
     - a group of 64 backlogged 10 Gb/s queues with 64-byte frames alone on
       the link, at 20 Gb/s, takes a commit every 3,500 cycles: 25 Gb/s,
       10 Gb/s, disabled, 20 Gb/s, 25 Gb/s, 10 Gb/s. ``GROUP_STATUS`` is
       polled until it shows the commit applied, the switch point is the
       first command under the new group generation in TUSER, and the group
       must deliver 99 % of its contracts (the old one up to the switch, the
       new one after it, the line rate while disabled) over 2,000 cycles
       before the commit and from the commit to 2,000 cycles after the
       switch, the share used by the parking tests. The contracts stay below
       the 36 Gb/s of 64-byte frames that one group can return today (see
       ``top_park_r2``). The model checks each stamp and the policer each
       departure. Every switch must also meet the commit bound of the
       specification, counted from the later of the record and the departure
       update or return of the last command of the group picked up to the
       record, with those commands followed at the limiter's ports, and no
       such command may be in flight at the switch. 37,200 cycles
   * - ``top_group_class_share``
     - reduced
     - group 7 at 150 Gb/s (*B* 20,000 bytes) with 64 queues of 3 Gb/s
       (*B* 3,000 bytes, depth limit 16), even queues in class 0 and odd ones
       in class 1, every queue kept full with 64-byte frames by one enqueue
       per cycle to the next queue with room. Over 12,000 cycles of
       departure time after 6,000 of warm-up the group must deliver 99.5 %
       of its rate, class 0 99.5 % of the 96 Gb/s of its queues, and class 1
       the group rate less the class 0 rate measured in the same window, less
       0.5 % of the group rate, because a starved lower class must not be
       held back by the higher one
       (``doc/interface.rst``, "Group parking"). The 99.5 % is the link
       utilization target applied to the group's rate
   * - ``top_group_util_4x50g_peak50``, ``top_group_util_4x50g_peak200``,
       ``top_group_util_1x200g``
     - default
     - link utilization of enabled groups of 64-byte frames whose rates sum
       to the link rate, 99.5 % over 15,000 cycles after 5,000 of warm-up,
       every queue kept full by one enqueue per cycle to the next queue with
       room. Four groups 100 to 103 at 50 Gb/s (*B* 10,000 bytes) with eight
       12 Gb/s queues each (300 to 307, 332 to 339, 364 to 371, 396 to 403,
       *B* 5,000 bytes, classes 0 and 1 in turn), with the group peak at
       50 Gb/s and then at 200 Gb/s, and one group 150 at 200 Gb/s with 64
       class 0 queues 900 to 963 of 7.25 Gb/s (*B* 3,000 bytes)
   * - ``top_group_util_1x150g_classes``, ``top_group_util_50g_classes``
     - default
     - delivered rate of one over-rate group 150 (*I_p* 64.0) of 64-byte
       frames, whose queues (*I_p* 64.0, *B* 3,000 bytes, depth limit 16)
       are in classes 0 and 1 in turn, so that each class alone asks for
       more than the group's rate. Every queue is kept full by one enqueue
       per cycle to the next queue with room. The wire bytes of the group's
       departures over 10,000 cycles of departure time after 4,000 of
       warm-up must reach 99.5 % of the group's rate, the link utilization
       target applied to the group. The first test has the group at
       150 Gb/s (*B* 20,000 bytes) with 64 queues 900 to 963 of
       5.6875 Gb/s, the second at *I_s* 256.0 (50 Gb/s, *B* 16,142 bytes)
       with eight queues 900 to 907 of 13.5 Gb/s
   * - ``top_reset_readies``
     - reduced
     - with the block ready, queue 3 configured and the streams idle,
       ``rst_n`` goes low for four cycles, and later for one, in the cycle in
       which a ``STATUS`` read, an ``OVERHEAD`` write of 5 and an enqueue to
       queue 3 (handle 0xCAFE0001) are offered with every ready of the bench
       high. No ``s_axis_enq_tready``, ``s_axil_awready``, ``s_axil_wready``
       or ``s_axil_arready`` may be high at an edge with ``rst_n`` low, and a
       handshake there counts as taken by the master. After the sweep the
       read must read ``READY``, the write must be answered and read back,
       and the enqueue must be rejected with reason 2, since reset disables
       every queue
   * - ``top_counter_behind_commit``
     - reduced
     - eight 20 Gb/s queues of 64-byte frames keep the counters moving while
       24 queue commits are written, each with AW and W offered together.
       A read of ``COUNTER_LATE`` or ``COUNTER_BYTES_LO`` is offered 0 to 5
       cycles after the commit's write handshake, and ``BREADY`` rises 1, 3,
       12 or 30 cycles after ``BVALID`` of the commit. Each value is checked
       against the model's interval, and each counter read must be answered
       within 16 cycles of the later of its address handshake and the first
       ``BVALID`` cycle. At least one read address must be taken while a
       commit response waits
   * - ``top_reset_near_pick``
     - reduced
     - 32 queues of 64-byte frames keep a pick in every cycle, four of them
       in an enabled 20 Gb/s group that never limits them. ``rst_n`` goes
       low for 1 to 4 cycles, starting 1 to 4 cycles after the first TVALID
       cycle of a command, 16 resets in all. After each the block is
       configured again and must make 400 handshakes in 600 cycles. The
       bound checkers stay on
   * - ``top_release_lead_lowered``
     - reduced
     - 24 queues of 64-byte frames at 0.5 to 5 Gb/s (*B* = 0), so entries
       wait in the wheel, with ``LOOKAHEAD`` at 2,000,000 and
       ``RELEASE_LEAD`` written from 1,000,000 to 100,000 and back, three
       times. The new lead is taken as in force four cycles after the write
       response. A presentation is judged when its entry cannot have left
       the wheel under the old lead before then (its *E* lay more than the
       old lead ahead of ``now`` then, or the queue's previous packet
       departed after it), and its *E* must then lie no more than the new
       lead ahead of ``now`` (``doc/interface.rst``, "Scheduling": the wheel
       releases no entry before *E* − *R*)
   * - ``top_release_lead_spike``
     - default
     - ``LOOKAHEAD`` 4,000,000, queues 6100 to 6115 with 64-byte frames at
       0.5 to 2 Gb/s and 6116 to 6119 with 1,500-byte frames at 100 Mb/s
       (*B* = 0, three descriptors each). 40 rounds in which
       ``RELEASE_LEAD`` is raised to 600,000 to 3,000,000 and lowered to
       200,000 or less 0 to 12 cycles after the raise's write response.
       With *R* taken as the higher value until four cycles after a
       lowering's response, every presented *E* lies at or below the largest
       ``now`` + *R* since reset, and the end of the wire passes it by no
       more than Λ plus one 1,500-byte wire time (L23)
   * - ``top_group_random_lead``, ``top_group_random_lead_wrap``
     - reduced, wrap
     - 8 to 48 queues (depth limit 4 to 8) in 1 to 6 groups, at least one of
       them enabled, with frames of 64 to 9,216 bytes (half of them 64 bytes)
       offered round robin to queues below their limit for 40,000 cycles.
       Every 50 to 650 cycles one of these is written: a queue commit of
       new rates and burst, a group commit of new rates and burst, a pair of
       ``RELEASE_LEAD`` (120,000 to 4,000,000) and ``LOOKAHEAD`` (at least
       the larger of *R* and 240,000) writes that keeps Λ ≥ *R*, or a phase of
       ``m_axis_disp_tready`` high in 20 to 80 % of cycles. Pauses of
       classes and global stops come at random beside them. No commit
       changes a queue's group or class or a group's enable. The group
       checker's return-pass assertion, the model and the policer judge
       the run, with the parking check on. At least 200 departures and 10
       ``RELEASE_LEAD`` writes must be seen. The wrap form starts the time
       base 8,000 cycles before its wrap. A run to its end takes about 4 s
       (reduced) and 2 s (wrap) of simulator CPU time
   * - ``top_turnaround``
     - default
     - normal-path turnaround, 16 cycles or fewer. The median over eight
       25 Gb/s queues of one class sharing the link by due date, and then
       the largest of every sample of a lone 200 Gb/s queue of 64-byte
       frames, in class 0 and in the lowest class. A lone-queue sample runs
       from a handshake to the first TVALID cycle of the queue's next
       packet, and is taken when that packet was enqueued two or more cycles
       before the handshake
   * - ``top_utilization``
     - default
     - 1,024 queues, mixed lengths, 99.5 % utilization
   * - ``top_pause``
     - reduced
     - random pauses and stops, a remapped pause input
   * - ``top_timely``
     - reduced
     - a configuration that passes the admission test has no late departure
   * - ``top_slow_wheel_wrap``
     - wrap
     - a 1 Mb/s queue with an entry in wheel level 2 that comes due after the
       wrap, and a 10 Mb/s queue across the wrap
   * - ``top_park_s1``
     - reduced
     - two queues of a 1 Mb/s group (peak 1 Mb/s, *B* = 0) get a packet in
       successive cycles beside 32 class 0 queues of 10 Gb/s at full load.
       The second packet must not be presented during the 40,000-cycle
       utilization window (99.5 % or more), and departs no earlier than
       *E_g*, 215,040 cycles after the first
   * - ``top_park_s3``
     - default
     - 512 groups at 400 Mb/s, each with 16 backlogged queues of 30 Mb/s in
       every class, 64-byte frames, 297.6 Mpps and 99.5 % utilization over
       24,000 of 32,000 cycles. The run, with the 8,704 commits before it,
       takes about 2.5 minutes of wall time
   * - ``top_park_s3_burst64``, ``top_park_s3_burst64_small``
     - default
     - groups 0 to 511 at 400 Mb/s, then groups 0 to 63 at 3.2 Gb/s, each
       enabled with *I_p* 64.0 and *B* 2,000 bytes. Queues 16·\ *g* to
       16·\ *g* + 15 are in group *g* at 30 Mb/s, then 240 Mb/s, with
       *I_p* 64.0, *B* 1,000 bytes, class (queue mod 4) and depth limit 4.
       One 64-byte frame is offered per cycle, round robin, to the next
       queue that holds fewer than four descriptors. Over 60,000 cycles
       after 20,000 (512 groups), or 15,000 after 8,000 (64 groups), the
       link must reach 99.5 % and 297.6 Mpps. The simulator runs take
       340 s and 44 s of CPU time
   * - ``top_park_r2``
     - default
     - four groups at 50 Gb/s, 64 backlogged queues of 4 Gb/s each, 99.5 %
       utilization with 64-byte frames and then with 64 to 1,518 bytes
   * - ``top_park_s5``
     - reduced
     - a 20 Gb/s group with four 10 Gb/s queues in class 0 and four in class
       2. With class 0 paused, the group still delivers 99 % of its rate
       over 30,000 cycles, and class 0 does not depart
   * - ``top_park_over``
     - default
     - a 20 Gb/s group of 1,000 queues of 1 Gb/s in all classes. Delivered
       group rate 99 % or more, and at least 100 presentations checked
       under the group list rule
   * - ``top_park_classes``
     - reduced
     - a 150 Gb/s group (*B* = 20,000 bytes) of 64 backlogged 3 Gb/s queues
       with 64-byte frames, even queues in class 0 and odd ones in class 1.
       Over 12,000 cycles after 6,000 of warm-up the group delivers 99 % of
       its rate and class 0 99 % of its 96 Gb/s, so class 1 gets the rest,
       with every checker on
   * - ``top_park_events``
     - reduced
     - a 5 Gb/s group of sixteen 2 Gb/s queues beside a disabled group, with
       random pauses and stops, a 3,000-cycle stop with entries parked, a
       group commit while a command of the group is held by TREADY (write
       response during the hold, ``GROUP_STATUS`` pending with the old
       generation, then applied), and a reset in mid-traffic with a
       ``GROUP_SELECT`` write and a ``GROUP_STATUS`` read in the first cycle
       after it
   * - ``top_rate_fast_short``
     - reduced
     - rate accuracy of a lone queue with 64 and 256-byte frames at 200, 100
       and 50 Gb/s, six cases in turn
   * - ``top_rate_fast_long``
     - reduced
     - the same with 1,500 and 9,216-byte frames
   * - ``top_rate_10g``, ``top_rate_1g``
     - reduced
     - the same at 10 and at 1 Gb/s with all four lengths
   * - ``top_rate_r2``
     - default
     - rate accuracy of a lone 200 Gb/s queue of 256-byte frames
   * - ``top_rate_s2``
     - default
     - rate accuracy of a 100 Gb/s queue of 64-byte frames beside 1,000
       backlogged 100 Mb/s queues of its class
   * - ``top_rate_slow_jumbo``
     - wrap
     - a 1 Mb/s jumbo-frame queue at its full contract, one gap of 23.6
       million cycles with the entry beyond wheel level 1 and across the wrap

``top_counter_load``, ``top_pause_limits``, ``top_latency_group`` and
``top_group_commit_traffic`` take 1 to 6 s of wall time each with the ``make
test`` build. Their load is kept to what each rule needs: the access bound
and the limits are met or missed within a few hundred cycles of load, the
latency test needs its 1,000 samples, and the commit test a commit every
3,500 cycles with 2,000 cycles of rate measurement on each side.

Rate accuracy
-------------

The delivered rate of a queue is measured from the departure times *a* of
its consecutive packets. A window of *n* packets spans *n* + 1 departures,
and its rate is the wire bytes of the first *n* packets divided by the time
from the first to the last of those departures. Wire bytes are counted as the
contracts count them (frame bytes + 20 + ``OVERHEAD``, with ``OVERHEAD`` at
0). The error is taken against 2^16 / *I_s* bytes per tick, and each case
prints its own ``MEASURE`` line and fails on its own against the
requirement's 0.01 %.

In ``top_rate_fast_short``, ``top_rate_fast_long``, ``top_rate_10g``,
``top_rate_1g`` and ``top_rate_r2`` the cases run one after another, each on
a queue of its own that is alone on the link:

- *I_s* is set from the rate, *I_p* at twice the rate (at most 200 Gb/s), and
  *B* is one frame.
- The bench keeps up to eight descriptors queued and sends exactly the
  packets of the case, so the queue stays backlogged to the end of the window
  and is empty before the next case starts.
- The first four departures are left out. The burst is spent by the third.
- The window holds 10,000 packets. Where they would take more than about
  710,000 cycles, the window is cut to the packets that fit in 150,000
  cycles, to keep the run time of the tests near four minutes.

The five rates are 64, 128, 256, 1,280 and 12,800 ticks per byte. Every
sustained product is then a whole number of ticks, so a queue that sends each
packet at its eligible time measures an error of exactly zero. Fractional
intervals are measured by ``top_r1_rate``.

``top_rate_s2`` sets queues 0 to 999 to 100 Mb/s with *I_p* = *I_s* and queue
1,000 to 100 Gb/s, all in class 0 with 64-byte frames, so the rates sum to the
line rate. The fast queue is measured over 10,000 packets once the first
packets of the slow queues have left. All queues are preloaded under
``global_stop``, so the first packet of each queue is late, as the model
expects.

``top_rate_slow_jumbo`` runs a 1 Mb/s queue of 9,216-byte frames at its full
contract (*I_s* = *I_p* = 12,800,000.0, *B* = 0) in the wrap build. Its bucket
is full after reset, so its first frame is expected to leave at *A*. The entry
of the second frame is formed at that departure with *E* 1.18e11 ticks ahead.
That is beyond what wheel levels 0 and 1 reach in either build (2^35 ticks in
the default build), and past the wrap of the time base. The test checks that
each frame leaves at its *E*, that the second *E* is the first departure plus
9,236 · 12,800,000 ticks, and that the second frame leaves after the wrap. The
model and the policer check both departures. One gap takes 23.6 million
cycles, so the test sends two frames. The first frame is enqueued right
after the commit response, and it leaves 15,000 ticks after its *E*
(see the results below).

Results
~~~~~~~

The errors are signed, negative where the queue ran slow.

.. list-table::
   :header-rows: 1
   :widths: 28 14 20 38

   * - Case
     - Packets
     - Error
     - Make target
   * - 200 Gb/s, 64 B
     - 10,000
     - −93.28 %
     - ``make test-top_rate_fast_short``
   * - 200 Gb/s, 256 B
     - 10,000
     - −77.92 %
     - ``make test-top_rate_fast_short``
   * - 100 Gb/s, 64 B
     - 10,000
     - −86.56 %
     - ``make test-top_rate_fast_short``
   * - 100 Gb/s, 256 B
     - 10,000
     - −55.84 %
     - ``make test-top_rate_fast_short``
   * - 50 Gb/s, 64 B
     - 10,000
     - −73.12 %
     - ``make test-top_rate_fast_short``
   * - 50 Gb/s, 256 B
     - 10,000
     - −11.68 %
     - ``make test-top_rate_fast_short``
   * - 200 Gb/s, 1,500 B
     - 10,000
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 200 Gb/s, 9,216 B
     - 1,264
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 100 Gb/s, 1,500 B
     - 10,000
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 100 Gb/s, 9,216 B
     - 629
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 50 Gb/s, 1,500 B
     - 1,922
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 50 Gb/s, 9,216 B
     - 312
     - 0.000000 %
     - ``make test-top_rate_fast_long``
   * - 10 Gb/s, 64 B
     - 10,000
     - 0.000000 %
     - ``make test-top_rate_10g``
   * - 10 Gb/s, 256 B
     - 10,000
     - 0.000000 %
     - ``make test-top_rate_10g``
   * - 10 Gb/s, 1,500 B
     - 380
     - 0.000000 %
     - ``make test-top_rate_10g``
   * - 10 Gb/s, 9,216 B
     - 58
     - 0.000000 %
     - ``make test-top_rate_10g``
   * - 1 Gb/s, 64 B
     - 693
     - 0.000000 %
     - ``make test-top_rate_1g``
   * - 1 Gb/s, 256 B
     - 207
     - 0.000000 %
     - ``make test-top_rate_1g``
   * - 1 Gb/s, 1,500 B
     - 34
     - 0.000000 %
     - ``make test-top_rate_1g``
   * - 1 Gb/s, 9,216 B
     - 2
     - 0.000000 %
     - ``make test-top_rate_1g``
   * - R2: lone 200 Gb/s, 256 B, default build
     - 10,000
     - −77.92 %
     - ``make test-top_rate_r2``
   * - S2: 100 Gb/s, 64 B, beside 1,000 queues at 100 Mb/s
     - 10,000
     - −86.89 %
     - ``make test-top_rate_s2``
   * - 1 Mb/s, 9,216 B, full contract, departures against *E*
     - 2
     - both at *E*
     - ``make test-top_rate_slow_jumbo``

The capped cases send one packet per 16-cycle turnaround (13.4 Gb/s of 64-byte
frames, 44.2 Gb/s of 256-byte frames), because same-queue runs are not built.
The fast queue of ``top_rate_s2`` sends one packet per 16.4 cycles (13.1 Gb/s).
The second frame of ``top_rate_slow_jumbo`` leaves exactly at its *E*,
118,220,800,000 ticks after the first departure. The capped tests are listed
in ``dv/known_failures.txt``.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Corner case
     - Tests
   * - time wrap between two packets of a slow queue
     - ``top_wrap_slow``, also ``top_slow_wheel_wrap`` and ``top_burst_wrap``
   * - a packet arriving while its queue's eligible flag is set
     - ``top_eligible_flag``, and ``top_r6_empty`` at full load
   * - a rate cut on a backlogged queue
     - ``top_rate_cut``, also ``top_r9_debt_clamp`` and
       ``top_r10_stalled_commit``
   * - thousands of queues coming due in one fine slot
     - ``top_one_slot``
   * - a 1 Mb/s jumbo-frame queue spanning the coarsest level
     - ``top_rate_slow_jumbo`` for one gap, also ``top_slow_wheel_wrap`` and
       ``wheel_coarse``
   * - burst tolerance after reset, after a commit and across the wrap
     - ``top_burst_full``, ``top_burst_wrap``
   * - commit against a waiting entry
     - ``top_commit_waiting``, ``top_r10_stalled_commit``
   * - a paused pick
     - ``top_paused_pick``
   * - counters under traffic
     - ``top_counters_live``, and the end-of-test read in every test
   * - 256 to 8,192 queues, four or eight classes, default build
     - the six ``top_scale`` tests

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Tests
   * - R1
     - ``top_r1_rate``, ``top_rate_fast_long``, ``top_rate_10g``,
       ``top_rate_1g``
   * - R2
     - ``dispatch``, ``top_rate_r2``, ``top_rate_fast_short``, ``top_r1_rate``
       (100 Gb/s case), ``top_park_r2``
   * - R3
     - ``top_r3_group_classes``, ``top_paused_pick``
   * - R4
     - ``top_r4_inflight``, ``qstate``
   * - R5
     - ``top_r5_sparse``, ``calc``
   * - R6
     - ``top_r6_empty``, ``qstate_rate``, ``top_eligible_flag``
   * - R7
     - ``top_r7_wheel_level1``, ``wheel_coarse``, ``top_one_slot``
   * - R8
     - ``top_r8_one_class``, ``sched_rate``, ``desc_store``
   * - R9
     - ``top_r9_debt_clamp``, ``calc_debt_window``, ``policer``
   * - R10
     - ``top_r10_stalled_commit``, ``top_commit_waiting``
   * - S1
     - ``top_park_s1``
   * - S2
     - ``top_rate_s2``, which fails because the run registers are not built
   * - S3
     - ``top_park_s3``
   * - S5
     - ``top_park_s5``
   * - S4
     - ``top_s4_group_rate``, ``dispatch``
   * - S6
     - ``top_s6_stamp_hold``, and the stability and departure report checks
       of every run
   * - P1
     - the order and exactly-once checks of the model in every parking test.
       The group unit test with requests on every trigger in one cycle is
       not written
   * - P2
     - ``top_park_s1``
   * - P3
     - ``top_park_events`` (commit while the group's command is held), with
       the policer on every departure
   * - P4
     - ``top_park_s3``, ``top_park_r2``

Cover points
------------

The top-level bench samples these covergroups, and ``dv/top/cover_summary``
prints the bins each run hit and missed:

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_reject``
     - reason 1 to 5
   * - ``cg_dispatch``
     - class 0 to ``NUM_CLASSES`` - 1, length 64, 9,216 and between, queue at
       1 Mb/s and at 200 Gb/s
   * - ``cg_pause``
     - each class paused
   * - ``cg_stall``
     - enqueue, reject and dispatch streams backpressured
   * - ``cg_commit``
     - commit of an idle queue and of a queue with packets out

The bins are not merged across tests, and no run fails for a missed bin.

Coverage
--------

We measure line and branch coverage of the RTL in ``rtl/`` with
Verilator's ``--coverage-line``. ``make coverage`` rebuilds the tests listed
below with that option in build directories of its own under
``$(BUILD)/coverage``, so the binaries of ``make test`` are left alone. It
merges the data files with ``verilator_coverage`` and writes:

- ``$(BUILD)/coverage/summary.txt``, with lines and branches per unit and per
  file and the totals against the 90 % target,
- ``$(BUILD)/coverage/annotated/``, every RTL source with the count of each
  point.

The run takes over half an hour (see the results), so it is part of neither
``make test`` nor the CI run.

Verilator 5.052 places two kinds of point:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Kind
     - Placed on
   * - line
     - the body of every always block and function, every case item, the
       first arm of an ``if`` ... ``else if`` chain, and every arm of a chain
       that ends in ``else``
   * - branch
     - both arms of a lone ``if`` and of the last ``if`` of a chain without a
       final ``else``, counting the ``else`` that is left out, and both arms
       of every ``?:``

A point is covered when its count is one or more. Counts are kept per module,
and a source position reached through several instances, builds or benches
is counted once. ``scripts/coverage_summary`` checks its totals against
``verilator_coverage --report summary``. The run fails when a tool is
missing, a test fails, a data file is missing or a line of
``verilator_coverage`` output cannot be parsed. A figure below 90 % is printed
against the target and does not fail the run.

Test set
~~~~~~~~

- Every top-level test of the reduced build except ``top_r1_rate`` and
  ``top_rate_fast_short``, which fail today (25 tests).
- The unit tests ``desc_store``, ``desc_store_reduced``, ``qstate``,
  ``qstate_calc``, ``qstate_default``, ``qstate_rate``, ``sched``,
  ``sched_reduced``, ``sched_rate``, ``wheel``, ``wheel_reduced``,
  ``wheel_coarse``, ``wheel_groups``, ``dispatch``, ``regs`` on both builds,
  and the four ``calc`` tests.

Left out of the set:

- ``group`` and ``dispatch-window-edge``, which were left out while they
  failed and have not been measured for coverage since, and ``group_model``,
  which replaces the limiter by a behavioural model.
- The wrap and default builds of the top-level bench, for run time. Each is
  another build of the whole design, and the default-build tests run 1.5 to
  2.5 minutes each without coverage. Logic that only the default build
  elaborates is measured by the unit tests that use it.

Exclusions
~~~~~~~~~~

Only two folders are left out of the figures:

- ``rtl/chk/``, the checkers, which are bound into the design for its
  assertions and are not taped out,
- ``dv/``, the benches, models and stand-ins.

No region of the shipped RTL is excluded or waived.

Results
~~~~~~~

Measured with ``make coverage`` on commit ``cdf2550`` of main. Units are
being changed on other branches, so the figures hold for that commit only.
The run took 35 minutes with three jobs on a machine shared with other
builds.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - ``calc``
     - 48/48 (100.0 %)
     - 46/46 (100.0 %)
   * - ``desc_store``
     - 39/39 (100.0 %)
     - 56/56 (100.0 %)
   * - ``dispatch``
     - 46/46 (100.0 %)
     - 114/114 (100.0 %)
   * - ``group``
     - 140/142 (98.6 %)
     - 234/238 (98.3 %)
   * - ``qstate``
     - 86/87 (98.9 %)
     - 126/126 (100.0 %)
   * - ``regs``
     - 117/173 (67.6 %)
     - 137/138 (99.3 %)
   * - ``sched``
     - 55/55 (100.0 %)
     - 74/76 (97.4 %)
   * - ``wheel``
     - 56/56 (100.0 %)
     - 86/86 (100.0 %)
   * - ``wire``
     - 8/8 (100.0 %)
     - 22/22 (100.0 %)
   * - ``top``
     - 1/1 (100.0 %)
     - 2/2 (100.0 %)
   * - shared (FIFO, skid buffer, RAM wrapper)
     - 7/7 (100.0 %)
     - 26/26 (100.0 %)
   * - total
     - 603/662 (91.1 %)
     - 923/930 (99.2 %)

Of the 59 line points and 7 branch points never hit:

- 55 are arms that return from a function: 54 on lines with ``return``
  (27 in ``cbtm_regs.sv``, 25 in ``cbtm_regs_shadow.sv``, 2 in
  ``cbtm_sched_heap.sv``) and the saturation arm of the limit field in
  ``cbtm_regs_shadow.sv``. Most are the register and field decoders and the
  held-count decode of the heap. The write arms of the same fields are all
  hit, so we read these as the counting limit below and not as untested
  logic, but the annotated sources cannot show which of them ran.
- 7 are ``default`` items of a case that already names every value of its
  enum or state (``cbtm_regs.sv`` and ``cbtm_regs_shadow.sv`` twice each,
  ``cbtm_qstate.sv``, ``cbtm_group_scrub.sv`` and ``cbtm_group_commit.sv``).
- 4 are in the group limiter. No test of the set records a new commit of a
  group after its commit was selected for applying (``apply_stale``), picks
  or departs the group after that selection (``apply_cut``), holds the
  commit in its write state with the write not taken, or writes a group
  while the scrubber works on it (``cancel`` in ``cbtm_group_scrub.sv``).

Limits of the measurement
~~~~~~~~~~~~~~~~~~~~~~~~~

- Verilator 5.052 records no hit for an ``if`` or case arm that leaves a
  function with ``return``, even when the arm runs. On a small example an arm
  taken four times was counted zero. The summary lists these points per file,
  and they count as not covered.
- Counts are kept per module, so a point hit in one instance of a shared
  module (a FIFO, for example) counts for all its instances.
- Continuous assignments carry no line point, only the branch points of their
  ``?:`` operators. Code in a generate branch that no build of the set
  elaborates has no points at all. The summary lists the files without points
  (the package, the interfaces and ``cbtm_ram_1rw.sv``, which no unit
  instantiates).
- ``dispatch`` runs its bench twice in one directory, so the data of the run
  with the pop answered after two cycles is overwritten and only the run with
  three cycles counts.
- No toggle, expression or FSM coverage is taken, and the cover points of the
  top-level bench are still read per test.

CI run time
-----------

``make ci`` runs in the steps below, and every job count comes from
``nproc`` through ``JOBS``, whose default it is:

- ``make lint`` and ``make elab`` side by side.
- With fewer than four cores, ``make formal`` alone. The proof engines have
  wall-clock time limits, and with the tests beside them on two cores the
  descriptor store proof could run past its limit. It ran past its 300 s in
  ``make formal JOBS=2`` on the shared cores of this machine at a load
  average near 18, and took 58 s on a free core in the CI run below. A
  failure here is kept, and ``make ci`` reports it and fails after the tests
  have run.
- The simulator builds that the tests need, by ``scripts/run_tests
  --builds-only``, alone, because the three top-level builds at once take
  most of the memory. A build that fails here is tried again, and reported,
  by the test that needs it.
- ``make test`` and ``make mutants`` side by side, and with four cores or
  more ``make formal`` beside them. The last part of the tests is a few long
  simulations that leave cores idle, and the mutant pool fills them. It runs
  below the tests (nice 10 on two cores, see "Priorities" for wider
  machines), so while the tests keep every core busy its jobs get about a
  tenth of a core each. Each mutant row runs in a process
  group of its own inside the session of ``make ci``. A new session would
  get a scheduler autogroup of its own at nice 0 on Linux, and the rows would
  then take an equal share of the cores from the tests. The three sby files
  run side by side, and sby runs the tasks of one file side by side itself.
- The statistics of the compiler cache, for the record.

Each of the three is a make goal of its own (``ci-test``, ``ci-formal``,
``ci-mutants``), so a failure of any one fails ``make ci`` once the others
have finished. ``make test``, ``make formal`` and ``make mutants`` alone run
as before, with every core.

CI stops after 120 minutes, and machines have 2 to 8 cores.

Priorities
~~~~~~~~~~

On four cores or more the early test (see "Scheduling") and the proofs run
at nice 0. Lint, elaboration, the builds and the tests run at nice 10
(``CI_NICE`` in the Makefile) and the mutant pool at nice 19. The Linux
scheduler weighs a nice-0 process about nine times a nice-10 one and
balances the cores by that weight, so the early test keeps a core of its own
beside the builds and the tests, and the proofs, whose engines have
wall-clock time limits, share the cores only with it and take them ahead of
the tests. No step is left out or shortened. On two cores nothing starts
early, the tests run at nice 0 and the mutant pool at nice 10.

Compiler cache
~~~~~~~~~~~~~~

Every Verilator C++ compile goes through ccache when it is installed, and
``.ci/run`` installs it. The Makefile sets ``OBJCACHE`` for the Verilator
makefiles and keeps the cache in ``build/ccache`` (``CCACHE_DIR``), so it
works with an empty ``HOME`` and starts empty on a clean clone. The base
folder (``CCACHE_BASEDIR``) is the top of the tree, and paths below it are
hashed relative to the compile folder. A mutant copy under
``build/mutants/<id>`` compiles in a folder of the same shape as the bench
built by ``make test``, so the two share every object whose source is the
same. ``scripts/run_mutants`` sets the same two variables when it is started
without make.

Every test build runs Verilator with ``--output-groups 0``. By default
Verilator joins its output files into as many compile units as there are
jobs, so a mutant row, built with one job, had one unit that always
differed from the unchanged bench. With the groups turned off each output
file is compiled on its own. The ``dispatch`` bench took 82 s of CPU time
to build with one job and the groups off, its Verilator runtime objects
coming from the cache, against 96 s with the groups on and an empty cache.
A build with two jobs then took every object from the cache of the build
with one job (``make build/dispatch/Vcbtm_dispatch_tb``, on the loaded
shared machine).

A row still compiles every file that its fault changes. Verilator places
the logic of every module of a unit bench in the one root class, and its
scheduler orders the statements of that class anew, so a one-line fault
changes one or more of the root files. In a trial with the default split
(``scripts/run_mutants --ids m28,m36``), ``m28`` changed one of the six root
files and took 19 s of CPU time, and ``m36`` changed five and took 103 s,
against 103 and 107 s before. 68 % of the compiles of the trial, the
unchanged run among them, came from the cache, and both rows were killed as
before. With ``--output-split 4000`` the cold build took 107 s instead of
82 s, and ``m36`` changed eleven files and took 115 s, so the split was left
at its default.

In the two-core CI run below, 1,144 of the 2,480 compiles came from the
cache. 1,049 of the compiles belong to the builds outside the mutant copies,
most of them first builds on the clean clone, and 1,433 to the 42 copies of
the mutant pool (counted by their object files). The hits of each part were
not counted apart.

Scheduling
~~~~~~~~~~

``scripts/run_tests`` gives every test target to one make run with
``nproc`` jobs, longest first. The length of a test is its CPU time plus that
of the simulator builds it waits for, both from ``dv/test_times.tsv``. A test
with no row in that file counts as the longest, so a new test starts first
until the file is regenerated.

Make does not start goals strictly in the given order. A goal whose
simulator build waits for a prerequisite is passed over until make has
started every later goal, which in the first preflight of this scheme left
the wrap build, and so ``top_rate_slow_jumbo``, behind every unit build. The
script therefore runs make three times into one log: the shared
prerequisites of the builds (``test-prerequisites``, the model library),
then the simulator builds that the ordered tests need, in the tests' order,
and then the tests. The builds of a test are the prerequisites of its goal
under the build folder, taken from make's own database (``make -pq``), so a
test with no row in the times file has its build made early too. The
top-level builds start at once and the unit builds fill the other cores.
Tests whose bench is built inside their own recipe (``regs`` and the
``qstate`` tests) build it when they run.

``top_rate_slow_jumbo`` simulates 23.6 million cycles of the wrap build,
about 1,030 s of CPU time (see "Measured CI runs") and far longer than any
other test, so on four cores or more ``make ci`` starts it ahead of lint with ``scripts/run_tests
--early-start``. That makes its build and runs the test in the background
(``build/early``). The later builds leave that build out and wait for it,
because the other wrap tests share it, and ``make test`` skips the test,
waits for its exit status and adds its log to ``build/logs/all.log``.

``dv/test_times.tsv`` is generated by ``scripts/time_tests``. It builds every
simulator with a make run of its own, then runs every test target alone, and
keeps the wall time, the CPU time (user and system, of make and everything it
waited for) and the load average of each step. It is refreshed with
``scripts/time_tests``, or for some tests with their names, and
``--merge`` takes in the rows of a run written to another file.

``scripts/run_mutants`` puts the unchanged runs of each test and the mutant
rows in one pool of ``nproc`` cores and judges the rows once all have run.
The unchanged runs come first, longest first by the same file, and then the
rows in the same order. A row waits until the unchanged run of its test has
ended, so that its build finds the objects of the unchanged bench in the
cache, and a free core goes to the waiting job that comes first in this
order. Each row builds only the test named in its row, on one reduced
configuration where that test kills it (see ``doc/mutants.rst``). Because a
row beside the tests can wait a long time for a core, its 20-minute time-out
counts the CPU time of its processes, with an 80-minute wall-clock limit
behind it.

``scripts/time_tests`` builds at most one top-level configuration at a time,
because each takes several GB, and lets the unit builds run beside it. It
runs the tests longest first by their earlier rows, and a test with no row
right after the longest one named.

Top-level build
~~~~~~~~~~~~~~~

The initial block of ``cbtm_tb`` calls the test tasks, and Verilator inlines
every task into the one coroutine that runs them. That coroutine lands in a
single generated file of about 22 MB (``Vcbtm_tb_cbtm_tb__0.cpp``), which at
the default ``-Os`` compiles for many minutes on one core after the other
files are done. Verilator 5.052 keeps no task out of line that touches
module variables (``no_inline_task`` stops with ``IMPURE``), so the
coroutine cannot be split by task without rewriting the bench.
``dv/top/coroutine.mk`` now builds every generated file over 4 MB at
``-O0``, without the precompiled header, which is made at ``-Os`` and is
refused at any other level. The coroutine only sequences the stimulus. Each
configuration is still built once, and ``-j`` from ``JOBS`` lets Verilator
compile its output files in parallel (the output groups are off, see
"Compiler cache"). In the wrap build, which runs the
longest tests, the other generated files and the Verilator runtime are
compiled at ``-O2`` instead of the Verilator default of ``-Os``, and the
precompiled header is made at the same level (``TOP_OPT_wrap`` in
``dv/top/test.mk``). The reduced and default builds stay at ``-Os``, because
their tests are short beside their build. The wrap build took 424 s of CPU
time at ``-O2`` and ``JOBS=2`` (``scripts/time_tests --build-jobs 2``, load
average 21) against 227 s at ``-Os`` and ``JOBS=1`` in the earlier
measurement (load average 16), and about 110 s of each is Verilator and the
coroutine file.

Where the cycles go
~~~~~~~~~~~~~~~~~~~

We profiled ``top_rate_slow_jumbo`` with ``perf record -F 499 -g`` over the
first 90 to 100 s of the simulator run, well past the first departure, so
nearly all samples fall in the idle gap that sets its length. The bench's
always blocks are inlined by Verilator into the same functions as the DUT
logic, so the two are counted together.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Part
     - ``-Os`` (% of samples)
     - ``-O2`` (% of samples)
   * - DUT logic and bench always blocks, except the class heaps
     - 32.0
     - 44.6
   * - class heaps of the scheduler
     - 18.8
     - 21.4
   * - sampled values for the assertions of the bound checkers
     - 20.8
     - 13.7
   * - array copies and clears (``VL_ZERO_W``, ``memmove``, NBA queues)
     - 20.3
     - 10.3
   * - Verilator scheduler, runtime and kernel
     - 5.1
     - 5.2
   * - test coroutine (the ``-O0`` file)
     - 0.5
     - 0.7
   * - C model and policer (DPI)
     - 0.1
     - 0.2
   * - other
     - 2.3
     - 3.7

The test coroutine and the model are not where the time goes, so neither
moving bench work out of the ``-O0`` file nor skipping model calls in idle
cycles would shorten the test noticeably. At ``-Os`` the compiler leaves
the word-clearing helper of wide signals out of line, which is most of the
array row. Run side by side on the same machine, ``top_burst_wrap`` took
32.6 s of user time from the ``-Os`` build and 24.4 s from the ``-O2`` build,
with byte-identical ``sim.log`` (apart from the time lines) and
``coverage.dat``, and so did ``top_r5_sparse`` and ``top_wrap_slow``.

The figures below were measured on the 8-core machine while it was shared
with other builds (load average 15 to 30), so CPU times are higher than on
an idle machine and wall times much higher.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - Step
     - CPU (s)
     - Measured by
   * - coroutine file alone, ``-Os``
     - over 937, stopped unfinished
     - the compiler process of a ``JOBS=1`` build of the reduced bench
   * - coroutine file alone, ``-O0``
     - 81 (user)
     - the same compile command at ``-O0``, by ``/usr/bin/time``
   * - Verilator itself, reduced and default
     - 22 and 36
     - the ``verilator_bin`` process
   * - reduced build with ``dv/top/coroutine.mk``
     - 217
     - ``JOBS=1`` build, Verilator and the make run it starts
   * - wrap build with ``dv/top/coroutine.mk``
     - 227
     - ``scripts/time_tests --build-jobs 1``
   * - default build with ``dv/top/coroutine.mk``
     - 1,216
     - ``JOBS=1`` build, Verilator and the make run it starts

The reduced and wrap builds went from well over 15 minutes of CPU time to
under 4. The default build still spends about 17 minutes of CPU time on its
other generated files at ``-Os``. These figures were measured with one
output group holding all of them at ``JOBS=1``. The builds with the groups
off, where each of the 140 generated files of the default build is compiled
on its own, were not measured alone. In the two-core CI run below the
default build took 585 s of wall time beside other builds.

Simulated time
~~~~~~~~~~~~~~

No test was shortened. The test that sets the CI time is
``top_rate_slow_jumbo``, whose length is the one gap of the 1 Mb/s
jumbo-frame queue that it measures. The default-build tests run windows set
for their utilization and rate measurements (10,000 packets, or the windows
of the parking tests), and on eight cores they end well before
``top_rate_slow_jumbo``, so a shorter run would not shorten CI. The setup of
``top_park_s3`` (8,704 commits over AXI4-Lite before its window) is the
largest run time spent outside a measurement window and could be sent
faster.

Measurements
~~~~~~~~~~~~

The table holds every row of ``dv/test_times.tsv`` at the time of writing
(``scripts/time_tests --table`` prints it). CPU time is user plus system time
of the make run and everything it waited for, and it is the figure to
compare, because every run was made on the shared 8-core machine at load
averages of 15 to 40, where wall time mostly measures the wait for a core.
The rows come from two measurements, and some tests have none yet:

- The earlier rows (load 13 to 24), by ``scripts/time_tests --jobs 1`` with
  one job per simulator build, before the wrap build moved to ``-O2``. The
  tests whose make run ended in a failure are the known failures of
  ``dv/known_failures.txt``, and every other test passed.
- The newer rows (load 16 to 37), by ``scripts/time_tests --jobs 2
  --build-jobs 2``: the wrap build at ``-O2`` and ``top_rate_slow_jumbo``
  from it, the reduced build and the reduced tests that had no row, and the
  unit builds that finished before the run was stopped. The calc bench build
  and its four tests were measured after its coroutine file moved to
  ``-O0``. ``top_group_commit_traffic`` is a known failure.
- No row yet for ``top_r8_one_class``, ``top_utilization``,
  ``top_r7_wheel_level1``, ``top_one_slot``, the six ``top_scale`` tests,
  ``top_rate_r2``, ``top_rate_s2`` (default build) and the unit tests other
  than calc. A default build would have taken over an hour of wall time at
  that load and was stopped, and the unit builds were not all done when the
  run had to end. The scheduler counts each of these tests as long as the
  longest measured one.
  The rows of 0 s for ``top_commit_latency`` and ``top_rejects`` come from
  the earlier run and were not checked.

.. list-table::
   :header-rows: 1
   :widths: 44 10 10 10 26

   * - Step
     - Wall (s)
     - CPU (s)
     - Load
     - Needs
   * - ``top_rate_slow_jumbo``
     - 3801
     - 944
     - 32.5
     - top/wrap/Vcbtm_tb
   * - ``build top/wrap/Vcbtm_tb``
     - 1162
     - 424
     - 21.0
     - -
   * - ``top_park_s3``
     - 866
     - 392
     - 19.3
     - top/default/Vcbtm_tb
   * - ``top_slow_wheel_wrap``
     - 753
     - 378
     - 16.3
     - top/wrap/Vcbtm_tb
   * - ``top_r6_empty``
     - 451
     - 307
     - 16.2
     - top/default/Vcbtm_tb
   * - ``build top/reduced/Vcbtm_tb``
     - 314
     - 286
     - 28.3
     - -
   * - ``top_random_default``
     - 444
     - 210
     - 16.1
     - top/default/Vcbtm_tb
   * - ``build group/Vcbtm_group_tb``
     - 648
     - 187
     - 29.9
     - -
   * - ``build group/Vcbtm_group_model_tb``
     - 326
     - 160
     - 36.9
     - -
   * - ``top_park_over``
     - 247
     - 140
     - 13.1
     - top/default/Vcbtm_tb
   * - ``build calc/Vcbtm_calc_tb``
     - 166
     - 87
     - 32.4
     - -
   * - ``build desc_store/default/Vcbtm_desc_store_tb``
     - 170
     - 77
     - 35.1
     - -
   * - ``top_rate_10g``
     - 149
     - 64
     - 15.6
     - top/reduced/Vcbtm_tb
   * - ``build desc_store/reduced/Vcbtm_desc_store_tb``
     - 130
     - 61
     - 30.2
     - -
   * - ``top_rate_fast_long``
     - 103
     - 49
     - 20.2
     - top/reduced/Vcbtm_tb
   * - ``top_park_r2``
     - 82
     - 39
     - 16.6
     - top/default/Vcbtm_tb
   * - ``top_rate_fast_short``
     - 100
     - 39
     - 19.6
     - top/reduced/Vcbtm_tb
   * - ``top_burst_wrap``
     - 85
     - 38
     - 16.2
     - top/wrap/Vcbtm_tb
   * - ``top_rate_1g``
     - 70
     - 30
     - 16.6
     - top/reduced/Vcbtm_tb
   * - ``top_burst_full``
     - 70
     - 27
     - 22.8
     - top/reduced/Vcbtm_tb
   * - ``top_r1_rate``
     - 58
     - 20
     - 18.4
     - top/reduced/Vcbtm_tb
   * - ``top_r10_stalled_commit``
     - 32
     - 12
     - 20.2
     - top/reduced/Vcbtm_tb
   * - ``top_random_rejects``
     - 28
     - 11
     - 20.7
     - top/reduced/Vcbtm_tb
   * - ``top_commit_waiting``
     - 25
     - 9
     - 24.4
     - top/reduced/Vcbtm_tb
   * - ``top_turnaround``
     - 17
     - 9
     - 16.8
     - top/default/Vcbtm_tb
   * - ``top_park_events``
     - 14
     - 8
     - 20.7
     - top/reduced/Vcbtm_tb
   * - ``top_park_s1``
     - 17
     - 8
     - 22.8
     - top/reduced/Vcbtm_tb
   * - ``top_random_reduced``
     - 18
     - 8
     - 17.6
     - top/reduced/Vcbtm_tb
   * - ``top_latency``
     - 15
     - 7
     - 17.0
     - top/default/Vcbtm_tb
   * - ``calc``
     - 15
     - 6
     - 29.2
     - calc/Vcbtm_calc_tb
   * - ``top_r9_debt_clamp``
     - 14
     - 5
     - 20.3
     - top/reduced/Vcbtm_tb
   * - ``top_wrap_slow``
     - 7
     - 4
     - 16.2
     - top/wrap/Vcbtm_tb
   * - ``build top/model/cbtm_model_test``
     - 17
     - 3
     - 36.9
     - -
   * - ``top_counters_live``
     - 7
     - 3
     - 22.1
     - top/reduced/Vcbtm_tb
   * - ``top_park_s5``
     - 5
     - 3
     - 21.4
     - top/reduced/Vcbtm_tb
   * - ``top_pause``
     - 10
     - 3
     - 20.4
     - top/reduced/Vcbtm_tb
   * - ``top_r3_group_classes``
     - 7
     - 3
     - 20.4
     - top/reduced/Vcbtm_tb
   * - ``top_rate_cut``
     - 8
     - 3
     - 22.2
     - top/reduced/Vcbtm_tb
   * - ``build top/model/libcbtm_model.a``
     - 5
     - 2
     - 21.0
     - -
   * - ``calc_full_bucket``
     - 8
     - 2
     - 29.2
     - calc/Vcbtm_calc_tb
   * - ``top_counter_load``
     - 4
     - 2
     - 16.5
     - top/reduced/Vcbtm_tb
   * - ``top_group_commit_traffic``
     - 3
     - 2
     - 16.5
     - top/reduced/Vcbtm_tb
   * - ``top_paused_pick``
     - 6
     - 2
     - 23.4
     - top/reduced/Vcbtm_tb
   * - ``top_r5_sparse``
     - 5
     - 2
     - 16.2
     - top/wrap/Vcbtm_tb
   * - ``top_reset``
     - 3
     - 2
     - 18.3
     - top/reduced/Vcbtm_tb
   * - ``top_s6_stamp_hold``
     - 5
     - 2
     - 20.1
     - top/reduced/Vcbtm_tb
   * - ``top_timely``
     - 4
     - 2
     - 20.4
     - top/reduced/Vcbtm_tb
   * - ``calc_random_chain``
     - 4
     - 1
     - 29.1
     - calc/Vcbtm_calc_tb
   * - ``top_eligible_flag``
     - 2
     - 1
     - 22.1
     - top/reduced/Vcbtm_tb
   * - ``top_latency_group``
     - 1
     - 1
     - 23.5
     - top/reduced/Vcbtm_tb
   * - ``top_pause_limits``
     - 1
     - 1
     - 16.5
     - top/reduced/Vcbtm_tb
   * - ``top_r4_inflight``
     - 5
     - 1
     - 20.4
     - top/reduced/Vcbtm_tb
   * - ``top_s4_group_rate``
     - 4
     - 1
     - 19.8
     - top/reduced/Vcbtm_tb
   * - ``top_smoke``
     - 3
     - 1
     - 17.6
     - top/reduced/Vcbtm_tb
   * - ``calc_debt_window``
     - 1
     - 0
     - 29.1
     - calc/Vcbtm_calc_tb
   * - ``top_commit_latency``
     - 0
     - 0
     - 16.2
     - top/reduced/Vcbtm_tb
   * - ``top_model_selftest``
     - 0
     - 0
     - 16.5
     - top/model/cbtm_model_test
   * - ``top_rejects``
     - 0
     - 0
     - 18.3
     - top/reduced/Vcbtm_tb

``make lint`` took 46 s of CPU time (85 s wall) and ``make elab`` 154 s
(305 s wall), both run one command at a time at a load average of 15. The
stream proofs (``make formal-stream``, three tasks) took 13 s of CPU time.
The descriptor store and wheel proofs were not run here. In the last CI run
on an idle machine the three sby files took about 12 minutes one after
another, and by the step times in ``doc/formal.rst`` the wheel proof is
most of that.

The mutant rows and unchanged runs were measured twice. The first column
is from ``scripts/run_mutants --jobs 2`` alone, before the compiler cache,
with the calc coroutine file still at ``-O2``: the 43 runs took 6,563 s of
CPU time, 2,521 s of it the five calc runs. The second is from the two-core
CI run below, with the cache, beside the tests at ``nice -n 10``, where the
wall time only measures the wait for a core. There the 43 runs took 2,223 s
of CPU time. The unchanged runs took their unit benches from the cache of
the simulator builds, so their time is mostly the test itself (the
``sched`` run, 361 s, is nearly all simulation). Both runs passed, with 31
rows killed and the two waived rows (m08, m35) surviving, and every row had
the same result in both. The calc build took 87 s of CPU time with its
coroutine file at ``-O0`` against 464 s at ``-O2``, both by
``scripts/time_tests --build-jobs 2``, and the output of ``make test-calc``
was the same line for line.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 18 18

   * - Row
     - Test
     - Result
     - CPU before (s)
     - CPU in CI (s)
   * - unchanged
     - ``calc``
     - passed
     - 492
     - 97
   * - unchanged
     - ``desc_store``
     - passed
     - 126
     - 128
   * - unchanged
     - ``desc_store_reduced``
     - passed
     - 80
     - 85
   * - unchanged
     - ``dispatch``
     - passed
     - 118
     - 133
   * - unchanged
     - ``qstate``
     - passed
     - 75
     - 104
   * - unchanged
     - ``regs_reduced``
     - passed
     - 42
     - 40
   * - unchanged
     - ``sched``
     - passed
     - 361
     - 361
   * - unchanged
     - ``sched_reduced``
     - passed
     - 173
     - 160
   * - unchanged
     - ``wheel_reduced``
     - passed
     - 71
     - 53
   * - m01
     - ``regs_reduced``
     - killed
     - 41
     - 21
   * - m02
     - ``regs_reduced``
     - killed
     - 38
     - 20
   * - m03
     - ``regs_reduced``
     - killed
     - 37
     - 21
   * - m04
     - ``regs_reduced``
     - killed
     - 33
     - 20
   * - m06
     - ``desc_store_reduced``
     - killed
     - 84
     - 77
   * - m08
     - ``desc_store``
     - waived
     - 130
     - 54
   * - m09
     - ``desc_store_reduced``
     - killed
     - 76
     - 11
   * - m10
     - ``desc_store_reduced``
     - killed
     - 77
     - 12
   * - m11
     - ``qstate``
     - killed
     - 67
     - 73
   * - m13
     - ``qstate``
     - killed
     - 61
     - 10
   * - m14
     - ``qstate``
     - killed
     - 62
     - 19
   * - m15
     - ``qstate``
     - killed
     - 55
     - 13
   * - m16
     - ``calc``
     - killed
     - 501
     - 9
   * - m18
     - ``calc``
     - killed
     - 475
     - 8
   * - m19
     - ``calc``
     - killed
     - 523
     - 16
   * - m20
     - ``calc``
     - killed
     - 530
     - 13
   * - m21
     - ``wheel_reduced``
     - killed
     - 71
     - 11
   * - m23
     - ``wheel_reduced``
     - killed
     - 72
     - 10
   * - m25
     - ``wheel_reduced``
     - killed
     - 73
     - 10
   * - m26
     - ``dispatch``
     - killed
     - 107
     - 26
   * - m28
     - ``dispatch``
     - killed
     - 103
     - 21
   * - m29
     - ``dispatch``
     - killed
     - 101
     - 21
   * - m30
     - ``dispatch``
     - killed
     - 109
     - 29
   * - m31
     - ``sched_reduced``
     - killed
     - 170
     - 153
   * - m32
     - ``sched_reduced``
     - killed
     - 161
     - 47
   * - m33
     - ``sched_reduced``
     - killed
     - 166
     - 42
   * - m34
     - ``sched_reduced``
     - killed
     - 166
     - 46
   * - m35
     - ``sched``
     - waived
     - 385
     - 41
   * - m36
     - ``dispatch``
     - killed
     - 107
     - 107
   * - m37
     - ``dispatch``
     - killed
     - 119
     - 27
   * - m38
     - ``dispatch``
     - killed
     - 117
     - 23
   * - m39
     - ``dispatch``
     - killed
     - 104
     - 32
   * - m40
     - ``dispatch``
     - killed
     - 104
     - 19


Measured CI runs
~~~~~~~~~~~~~~~~

We run ``.ci/run`` on a clean clone with an empty ``HOME`` (``env -i
PATH=$PATH HOME=$(mktemp -d) .ci/run``) and take the phase times from the
log.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Machine and commit
     - Total
     - Notes
   * - 8 cores, CI run of ``e8b46f8``
     - 1,885 s, passed
     - the CI run on a clean clone of main, no other load known.
   * - 8 cores, ``e67f0ed``
     - 3,235 s, passed
     - simulator builds 1,158 s after lint and elaboration, 104 passed and
       21 listed failures, 20 proofs PASS, mutants 31 killed and 2 waived.
       A second ``.ci/run``, the end of a full-size ``make synth`` and a
       ``make synth-unit`` ran beside it (load average up to about 25), so
       the figure says nothing of an idle machine.
   * - 8 cores, ``4b5b9b8``
     - 2,005 s, passed
     - simulator builds 707 s after lint and elaboration, ``make test``
       1,035 s with 103 passed and 22 listed failures, 18 proofs PASS,
       mutants 31 killed and 2 waived. A full-size ``make synth`` (three
       jobs) ran beside it for the whole run, so the figure is above that of
       an idle machine.
   * - 2 cores of 8, ``0e890ea``
     - 5,732 s, passed
     - lint and elaboration 149 s, proofs 293 s, builds 1,543 s, tests with
       the mutants beside them 2,926 s, mutant rows after them 819 s. Cores
       0 to 5 were busy with other work (load average 15 to 25). Inside
       the 120-minute limit, short of the one-hour aim. The present tree
       has not been run on two cores.

``top_rate_slow_jumbo`` needs about 1,030 s of CPU time (23.6 million
cycles). Before the priorities of "Priorities", it shared the cores at the
same nice value with the builds, the tests and the proof jobs, and took
2,807 s of wall time in the 8-core run on ``90035fe`` (3,100 s in all).
Callgrind counts about 194,000 instructions per simulated cycle, 34 % of
them copies made by the sampling of assertion values (about 75 KB four
times a cycle, two thirds of it the ``last_point`` and ``last_order``
arrays of the two wheel checkers).

Not checked
-----------

- Bits 63:32 of the byte counter. No queue passes 2^32 bytes in a run, so
  ``COUNTER_BYTES_HI`` is only checked to read 0 and to keep its captured
  value across a new selection. The wrap of the counters is not reached.
- The burst after a long idle. Refilling a 16 MiB bucket at 1 Mb/s takes
  134 s of block time. Only the bucket after reset, after commits and
  across the wrap is tested.
- More than one gap of a 1 Mb/s jumbo-frame queue at its full contract.
  Each gap is 1.18e11 ticks (23.6 million cycles), so
  ``top_rate_slow_jumbo`` simulates one.
- Rate accuracy over 10,000 packets where they take more than about 710,000
  cycles. Those windows are cut to 150,000 cycles (see the results table).
- The scrubber. The model does not simulate it, because with full buckets
  it has no visible effect except on an entry that waits in the block for
  more than 2^46 ticks, and no test reaches that. No test leaves a queue
  idle for the 2^45 ticks (7 million cycles) after which the scrubber acts
  on it, so a scrubber fault shows only if it changes a value it should
  have left alone.
- Order in the cases the model's order check leaves out: entries of a
  class paused or stopped within the last order window, and entries behind
  1,024 others the check cannot judge.
- Due-date order between entries of a group that is not open. A parked
  entry returns to its heap when a return pass reaches it, which the ports
  do not show, so a later entry of the group with an earlier due date can
  legally be served first, and so can an entry of another group. Only the
  order within one parked list is checked then. A group whose charges
  exceed *R* is never open, which covers every over-rate group and every
  group slower than 6.72 Gb/s, where one 64-byte entry is charged more
  than *R*.
- The return latency of a parked entry. The specification gives no
  figure, so the model allows an order window (102 cycles at reset) from
  the cycle in which the group could send the entry. A slower return is
  reported as an order error, and the specification then has to state the
  latency.
- How long an entry waits while other classes are served. An entry passed
  over by its own or a lower class is caught by the order check, and an
  entry left waiting on an idle link by the wait bound, but an entry that
  waits behind a higher class has no bound, because strict priority allows
  it.
- The apply cycle of a group commit beyond what the stamps and
  ``GROUP_STATUS`` show. A commit seen applied only through
  ``GROUP_STATUS`` is applied in the model at the read, so a debt clamp at
  an earlier cycle would give a stamp mismatch that the model does not
  resolve. No test clamps a group bucket that way.
- Replacement of a pending group commit when the model cannot tell whether
  the earlier one was applied. The tests write one group commit at a time.
- Same-queue runs, which are not built (S2).
- An entry that waits in a heap for more than 2^46 ticks.
- The 2 *L* bound for a 1 Mb/s contract. Only bounds of a few hundred
  thousand cycles are reached. The rules themselves break the bound after a
  large rate rise on a queue whose last frame was long and slow, because
  the stored eligible time keeps the old peak product, so
  ``top_commit_waiting`` gives the waiting packet a 64-byte frame.
- The wait for ARREADY or AWREADY of a counter access. The 16-cycle bound
  runs from the address handshake, so ``top_counter_load`` prints the wait
  from VALID but does not judge it. Nor is it checked that a counter access
  never holds the enqueue stream, because the bench cannot tell why
  ``s_axis_enq_tready`` is low.
- Departure reports in the handshake cycle. The RTL reports one cycle after
  the handshake, so the bench has matched reports only at a delay of 1.
