Known issues
============

This list holds every test that fails today, every target that is missed,
every feature that is not built yet and every weakness found by review or by
probes. Failing tests stay in ``make test``. ``dv/known_failures.txt`` names
them so that ``scripts/run_tests`` reports them as known failures instead of
failing the run. The test logs of a run are kept in ``build/logs/all.log``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Reason
   * - ``top_r1_rate``
     - The lone 100 Gb/s queue of 64-byte frames goes around the 16-cycle
       feedback loop between two of its packets, because the shipped builds
       keep the run slots at zero, so it delivers a small share of its rate. The 63, 20 and
       4 Gb/s cases meet the target.
   * - ``top_rate_fast_short``, ``top_rate_r2``, ``top_rate_s2``
     - A lone queue whose packet interval is shorter than the 16-cycle
       turnaround is capped at one packet per turnaround, because the shipped
       builds keep the run slots at zero: 64 and 256-byte frames at 200, 100 and 50 Gb/s
       miss the rate by 11.68 % (50 Gb/s, 256 bytes) to 93.28 % (200 Gb/s,
       64 bytes). A 100 Gb/s queue of 64-byte frames beside 1,000 backlogged
       100 Mb/s queues of its class sends one packet per 16.4 cycles
       (−86.89 %), and a lone 200 Gb/s queue of 256-byte frames in the
       default build −77.92 %. Each case is printed on its own MEASURE line.
   * - ``top_park_s3``
     - 512 groups at 400 Mb/s with 16 backlogged 30 Mb/s queues each reach
       98.39 % utilization and 292.83 Mpps (targets 99.5 % and 297.6 Mpps).
       The model reports no error.
   * - ``top_park_s3_burst64``, ``top_park_s3_burst64_small``
     - Over-rate groups offered one 64-byte frame per cycle, with depth
       limit 4, reach 99.95 % and 297.38 Mpps (512 groups, so only the
       packet rate is missed) and 98.39 % and 292.82 Mpps (64 groups).
       Every departure conforms and the model reports no error.
   * - ``top_group_util_4x50g_peak50``
     - Four enabled 50 Gb/s groups of 64-byte frames with a group peak of
       50 Gb/s keep the link 39.88 % busy, against 99.5 %. The cause is
       traced in ``doc/architecture.rst`` ("Groups at the link rate
       (planned)"), and no fix is kept. A copy that holds up to eight
       commands back in dispatch, with the pass rule of G7, reached 84.84 %.
   * - ``top_run_line_rate``, ``top_run_pause``, ``top_run_stop``,
       ``top_run_commit``, ``top_run_reset``, ``top_run_idle``,
       ``top_run_group``
     - These tests judge same-queue runs at the ports, and no run starts
       because the shipped builds keep the run slots at zero. Every rate window of a fast
       queue of 64-byte frames sees one packet per turnaround and no packet
       presented within 16 cycles of the handshake before it. At 200 Gb/s
       (``top_run_line_rate``) 3,749 of 10,000 packets depart within the
       60,000 cycles of the window (−93.28 %). At 100 Gb/s every window of
       the pause, stop, reset and idle tests misses by −86.56 %, and the
       commit test misses by −73.12 % at 50 Gb/s and −83.20 % at 80 Gb/s.
       The queue alone in a 50 Gb/s group reaches 19.55 % of the group rate,
       and −90.23 % of its own rate once the group is raised to 150 Gb/s.
       The pause, stop, commit, reset and group checks of these tests pass on
       the RTL as it stands.
   * - ``top_run_commit_held``, ``top_run_park``
     - These tests judge runs that meet a held port, a pause and a parking
       group, and no run starts because the shipped builds keep the run slots
       at zero.
       The held queue misses by −86.56 % at 100 Gb/s, −73.12 % at 50 Gb/s
       and −83.20 % at 80 Gb/s. Its commit checks pass: in each of the six
       held cases the write response returned under the hold, 36 cycles
       after the write handshake, ``QUEUE_STATUS`` read pending with the old
       generation, and exactly one old-generation packet departed after the
       response. The two cases that commit twice under the hold end with the
       generation one higher. In ``top_run_park`` an entry of an enabled
       group goes around a 22-cycle loop, so the first queue alone misses
       its 100 Gb/s by −90.23 %, and the two queues together reach 13.03 %
       of the group's 150 Gb/s, so the group never has to park them. The
       jumbo rounds do hold the first queue back, for 624 and 637 cycles,
       and every stamp stays within the lookahead.
   * - ``top_run_burst``, ``top_run_slots``, ``top_run_limits``,
       ``top_run_due_date``
     - No run starts in the shipped builds, so queues above 13.44 Gb/s of
       64-byte frames miss their rates by −4.00 % (14 Gb/s) to −93.28 % (the
       burst at its peak). In the burst test only about 1,910 of the 10,250
       frames of a backlog depart within its cycle limit, so its sustained
       windows are not measured. The limit, ``DESC_IN_USE``, order and
       due-date checks pass.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Figure
     - Target
     - Best measured
     - Measured by
   * - Rate accuracy of a lone backlogged queue whose packet interval is
       under 16 cycles (64 and 256-byte frames at 50 to 200 Gb/s)
     - within 0.01 %
     - −11.68 % to −93.28 %, capped by the turnaround (no same-queue run)
     - ``make test-top_r1_rate``, ``test-top_rate_fast_short``,
       ``test-top_rate_r2``, ``test-top_rate_s2``
   * - Link utilization with 512 over-rate groups (S3)
     - 99.5 %
     - 98.39 % (292.83 Mpps)
     - ``make test-top_park_s3``
   * - Link utilization with over-rate groups offered one 64-byte frame
       per cycle (depth limit 4)
     - 99.5 %, 297.6 Mpps
     - 99.95 %, 297.38 Mpps (512 groups), 98.39 %, 292.82 Mpps (64 groups)
     - ``make test-top_park_s3_burst64``,
       ``test-top_park_s3_burst64_small``
   * - Link utilization with enabled groups of 64-byte frames whose rates
       sum to the link rate
     - 99.5 %
     - 39.88 % (four 50 Gb/s groups, peak 50 Gb/s). Four 50 Gb/s groups
       with a peak of 200 Gb/s reach 100.00 %
       (``make test-top_group_util_4x50g_peak200``)
     - ``make test-top_group_util_4x50g_peak50``
   * - Worst setup slack at 320 MHz, slow corner, full size
     - 0 ps or more
     - −499.0 ps at 668 endpoints of the group limiter on ``e8b46f8``
       (return −499.0 ps, remainder −78.2 ps, park −58.8 ps), −593.0 ps
       on ``74b6de2``, and ``0f81286`` met it by +38.4 ps
     - ``make synth``
   * - Line and branch coverage
     - 90 %
     - lines 91.1 % (603 of 662 points), branches 99.2 % (923 of 930) on
       the run of ``doc/test_plan.rst``, register block 67.6 % of lines,
       not in CI
     - ``make coverage``
   * - Run time of ``.ci/run``
     - half an hour (aim), 35 minutes on 8 cores and well inside 120 minutes
       on 2 cores
     - 1,885 s on 8 cores in the CI run of ``e8b46f8``, passed (over
       the half-hour aim, within 35 minutes), on 2 cores inside 120
       minutes on an earlier tree, not measured on the present one
       (``doc/test_plan.rst``, "Measured CI runs")
     - ``.ci/run``

Not built yet
-------------

- Same-queue runs in the shipped builds. The slot control is wired through
  dispatch to the top level, but the shipped builds keep the slot count at
  zero (``RUN_SLOTS_BUILT``), so a lone fast queue of small frames is capped
  by the 16-cycle turnaround (design review R2, S2).
- With the slots in use (``make test-runs-NAME``), the tests below were run
  on ``8a05bb8`` and again later (the present column). The rows of
  ``top_run_line_rate``, ``top_r1_rate``, ``top_rate_fast_short``,
  ``top_park_classes``, ``top_reset_near_pick`` and ``top_s4_group_rate``
  are from the chain shift and the urgent-read rule of rows W12 and W13, or
  from ``0f81286``. The row of ``top_run_slots`` is from the idle count of
  row W14, and ``top_r8_one_class`` and ``top_park_r2`` read the same with
  and without it. Every other row was measured on ``550003b`` with the
  10,000-packet windows of ``doc/test_plan.rst``. The run tests of that run
  show no model error, policer violation or checker stop, and their only
  bench errors are the packet counts of windows cut at their cycle limit
  (the 14 Gb/s queues of ``top_run_slots`` and the 40 Gb/s pair of
  ``top_run_due_date``). The nine reduced-build tests ``top_smoke``,
  ``top_random_reduced``, ``top_pause``, ``top_reset``, ``top_timely``,
  ``top_rejects``, ``top_commit_waiting``, ``top_paused_pick`` and
  ``top_latency_group`` pass on ``8a05bb8``, and ``top_smoke`` and
  ``top_park_classes`` on the chain shift. On ``e8b46f8`` the rows of
  ``top_run_line_rate``, ``top_r1_rate``, ``top_rate_fast_short``,
  ``top_rate_s2``, ``top_park_classes``, ``top_park_r2``,
  ``top_r8_one_class`` and ``top_run_slots`` read as in the present column,
  and ``top_smoke`` passes. Every other top-level test was run with the
  slots in use on ``e8b46f8`` as well. Of the tests that pass with the
  slots at zero, ``top_group_util_4x50g_peak200`` (74.85 %),
  ``top_group_util_1x200g`` (70.27 %), ``top_group_util_1x150g_classes``
  (three group-list errors) and ``top_group_commit_traffic`` (four order
  errors) fail with them, and ``top_group_util_4x50g_peak50`` stops on the
  location checker near cycle 20,003. In each group case the packet linked
  behind a run start waits 200 to 650 cycles at the ports.

  .. list-table::
     :header-rows: 1
     :widths: 24 30 23 23

     * - Test
       - Figure (target)
       - ``8a05bb8``
       - present
     * - ``top_run_line_rate``
       - rate error (0.01 %)
       - −62.37 % (111.99 Mpps)
       - 0.0000 % (297.62 Mpps), passes
     * - ``top_r1_rate``
       - 100 Gb/s, 64 bytes (0.01 %)
       - −52.96 %
       - −46.23 %
     * - ``top_rate_fast_short``
       - 200 and 100 Gb/s, 64 bytes (0.01 %)
       - −71.15 %, −39.91 %
       - −62.93 %, −34.24 %
     * - ``top_rate_s2``
       - 100 Gb/s, 64 bytes (0.01 %)
       - −58.05 %, no model error
       - −51.77 %, no model error
     * - ``top_park_classes``
       - group rate share (0.99)
       - 0.7168, no model error
       - 1.0000, passes
     * - ``top_park_r2``
       - 64-byte link utilization (99.5 %)
       - 53.76 % (160.00 Mpps), one priority error
       - 87.85 % (261.48 Mpps), 35 parked-list, one priority and
         two EDD errors
     * - ``top_r8_one_class``
       - 64-byte picks (297.6 Mpps)
       - not run
       - 202.32 Mpps (67.97 %)
     * - ``top_reset_near_pick``
       - model errors
       - pass
       - pass, on the six keys
     * - ``top_s4_group_rate``
       - model errors
       - pass
       - pass, on the six keys
     * - ``top_run_slots``
       - fourteen 14 Gb/s queues, 15 Gb/s of class 3 before and after the pause (0.01 %)
       - −51.52 %, −1.06 %, −3.80 %
       - 0.0000 %, −0.0013 % to 0.0000 %, −0.0005 % to 0.0000 % with the
         idle count of row W14 (before it −25.05 % to −25.92 %, −15.52 % to
         −15.99 %, −2.02 % to −2.49 %). The 1 Gb/s queue of the paused phase
         reads +0.010001 %, a conforming queue after a lag (below)
     * - ``top_run_limits``
       - 30 Gb/s, limit 4 (0.01 %)
       - −3.52 % to −5.96 %
       - −3.78 % to −4.66 %
     * - ``top_run_burst``
       - peak rate, sustained rate over 10,000 frames (0.01 %)
       - −62.73 %, −25.51 %
       - −41.85 %, +0.645 % (second backlog 0.000 %)
     * - ``top_run_due_date``
       - 40 Gb/s pair (0.01 %)
       - −23.72 %, −23.65 %
       - −31.98 %, −31.90 %
     * - ``top_run_park``
       - 100 Gb/s alone, group share (0.01 %, 0.99)
       - −24.75 %, 0.8610
       - +0.010001 %, 0.9972 and 0.9484, after the rounds 0.000 % and
         −0.019 %, met after the jumbo rounds
     * - ``top_run_pause``, ``top_run_reset``
       - 100 Gb/s in every window (0.01 %)
       - −24.75 %
       - +0.010001 % in every window, but the last of ``top_run_pause``
         (0.000 %)
     * - ``top_run_stop``
       - 100 Gb/s in every window (0.01 %)
       - −24.75 % (−24.68 % after)
       - +0.010001 %, 0.000 % after every stop
     * - ``top_run_commit``
       - 100 Gb/s, then three contracts (0.01 %)
       - −24.75 %, then met
       - +0.010001 %, then met
     * - ``top_run_commit_held``
       - seven cases (0.01 %)
       - −24.75 % in cases 0, 2, 4 and 5, −0.04 % in case 3
       - +0.010001 % in case 0, met in the other six (+0.005 % at most)
     * - ``top_run_idle``
       - 100 Gb/s before and after starvation (0.01 %)
       - −24.75 % before, 0.00 % after
       - +0.010001 % before, 0.000 % after
     * - ``top_run_group``
       - group share, 100 Gb/s raised (0.99, 0.01 %)
       - 1.0000, −24.75 %
       - 1.0000, +0.005 %, passes

  On ``8a05bb8`` a lone run stalls for 11 cycles after every 7 packets at
  200 Gb/s and at 100 Gb/s with a line-rate peak, and for 4 to 8 cycles in
  a period of 32 cycles with the peak at 100 Gb/s. A 100 Gb/s run that
  starts after its queue has gone idle once meets its rate. The stalls of
  a lone run and the class 1 starvation of ``top_park_classes`` are traced
  and fixed (rows W12 and W13). The three causes below were narrowed at the
  ports on ``0f81286``, and all three are the RTL's by the specification.
  The first is the one that row W13 fixes:

  - Picks fall to one every second cycle while many queues of one class
    are backlogged, late and have room in their buckets, although E lies
    far behind ``now`` and the stamps equal ``now``. Each pick can start a
    run whose packet then loses by due date to the late roots, and no run
    packet is presented. ``top_park_classes`` (seed 199) is in this state
    from cycle 7,300, so class 0 takes every pick and class 1 starves.
    ``top_park_r2`` (seed 181) is in it from cycle 26,649 of its 64-byte
    phase, and ``top_r8_one_class`` shows it without groups.
  - In ``top_run_slots`` (seed 347) the fourteen 14 Gb/s queues come round
    every 43 cycles with 18 presentations, mostly two cycles apart, and
    the link idles for 10 cycles once per period while every queue waits
    with E 22 to 35 cycles behind ``now``. No run packet is presented.
  - In ``top_park_r2`` the next packet of queue 251 (class 3, group 4),
    linked at its predecessor's handshake in cycle 51,226, is presented in
    cycle 51,480, after 186 commands of classes 4 to 7, while group 4 could
    send it within *R* (its projection at most 106,216 ticks ahead of
    ``now`` from cycle 51,277).

  On ``550003b`` the following were narrowed at the ports. The first five
  are the RTL's by the specification:

  - A lone 100 Gb/s run with a line-rate peak presents its ninth packet
    6.25 cycles after its *E* once per run start (``top_run_pause``,
    seed 239, cycle 475), beyond its τ, so a window that holds that
    departure reads −0.019 % (``top_run_park``, after its second round).
  - At the line-rate peak (``top_run_burst``, seed 337) a run presents 12
    packets in consecutive cycles and then nothing for 10 cycles, so frames
    2 to 150 miss the peak rate by −41.85 %. The burst credit left over
    makes the 10,000 frames from frame 250 read +0.645 %.
  - The 100 Gb/s queue of ``top_rate_s2`` (seed 199) is passed by slow
    queues with later due dates, and about 30 % of the cycles present
    nothing while its next packet is eligible (for example cycles
    100,134 to 100,142). Its slot has no head key or no descriptor in
    most of those cycles while the queue holds descriptors in the store,
    and with one key it is picked at most every second cycle (row W15 of
    ``doc/design_review.rst``).
  - In ``top_park_r2`` (seed 181) the entry of queue 144 passes the earlier
    entry of queue 160 in the parked list of group 3, class 0, in cycle
    26,934, one of 35 such errors of the model's parked-list rule.
  - ``top_r8_one_class`` (seed 37) picks 202.32 Mpps with one class and no
    groups. From cycle 605,000 two presentations and four empty cycles
    take turns, broken by streaks of consecutive ones, while thousands of
    late entries wait.
  - In ``top_run_due_date`` (seed 353) the class 0 run of the group-limited
    queue 80 books the wire 15 to 34 cycles ahead at its group's *E_g*, and
    the 40 Gb/s pair of class 1 (τ = 0) departs up to 10.75 cycles after
    its *E* behind it (cycle 30,019). This is the gap of "Groups at the
    link rate" in ``doc/architecture.rst``, which the specification does
    not yet forbid, and it costs the pair −32 %.

- A conforming queue can miss the rate figure of the specification
  ("Latency and throughput": the delivered rate over any 10,000 of its
  packets within 0.01 % of its setting). A window that starts on a
  departure lagging its bucket point by τ or more gets one burst back, so a
  queue with a burst of one frame reads +1/9,999 (+0.010001 %) over 10,000
  packets. In the run tests with the slots in use, the ninth departure
  after a run starts lags its *E* by 31,240 ticks, and most windows start
  there and read +0.010001 %. The windows keep the 0.01 % bound.
- The specification may not promise the rate of ``top_run_limits`` under a
  depth limit of 4, because a run can pick up to Λ ahead and its popped
  descriptors count toward the limit. The test keeps its 0.01 % check until
  this is decided.
- The run slots lack the shared restart file per block, rewinds at a pause
  and the run charges in the group limiter's *E_p* of the plan, and no synthesis run has
  timed the same-cycle load of a run packet. The list is under "Slot control
  as built" in ``doc/architecture.rst``.
- The layout of the reduced build by layout blocks (``doc/architecture.rst``,
  "Layout blocks of the reduced build"). ``make synth`` reports the cells of
  every block and the slack across every block boundary, but no layout run
  takes a block as a macro yet, so no boundary path has been timed with real
  wires.
- A commit never shortens the wait of an entry that is already formed. The
  specification bounds that wait by 2 *L*, which is about 9.8 s at 1 Mb/s.
- ``make coverage`` is not in CI, because it takes about 35 minutes with
  three jobs, and the cover points of the top-level bench are not merged
  across tests.
- ``make pnr`` and the gate-level check from X in Icarus. The dispatch
  command RAM (8 x 533) and the route FIFO banks of the queue state table
  (12 x 251) have no matching ASAP7 macro shape yet.

Weaknesses
----------

Design
~~~~~~

- An activation of an enabled group is admitted early only when the
  admission pipeline has room in the cycle of its read, and it gives way
  when the merge register already waited a cycle for the previous one. Its
  entry then takes the merge and the five admission stages, and reaches
  TVALID 25 cycles after its enqueue handshake instead of 19. No test
  loads the pipeline enough to measure how often this happens.
- The early admission lane keeps a claim flag per queue (8,192 flops in the
  default build) to drop the copy of a claimed entry that the route still
  hands to the limiter. The copy costs no merge slot, but the test on the
  route FIFO's output (a 13-bit select of the flags) lies on the path from
  the calculator's result register through the route's output bypass into
  the merge, which has not been timed in the whole design.
- A queue commit's write response waits a fixed five cycles after the queue
  state table takes the commit, so every queue commit, pending ones too,
  answers five cycles later than before. The count rests on the calculator
  latency and the two-cycle enqueue path of the descriptor store, and must
  change with either. An enqueue in the response cycle itself is not
  covered by ``top_commit_latency``, because the bench's model orders it
  before the commit.
- The counter RAMs are held twice, so that register accesses have a read
  port of their own (about 1 Mbit more in the default build), and the six
  8,192 × 1 clear-epoch RAMs match no ASAP7 macro shape.
- A late departure is counted, and sets ``IRQ_STATUS.LATE``, only once the
  queue state table has processed it, which has no bound from its dispatch
  handshake because the feedback can wait for the write path and for entry
  credit.
- A counter clear does not cut the three counters at one common point,
  because drops and late events reach the counters later than departures, so
  the specification states the clear rule per counter.
- While a held scheduler entry has to make way and inserts keep arriving in
  its class, the scheduler's insert port can drop every other cycle (0.75
  entries per cycle in the worst case of ``make test-sched_reduced``).
- Heap levels 1 to 4 stay in flops in the default build (7,260 bits per
  class), read without a register, although only the root needs registers
  for timing.
- A heap replace keeps its carried item after comparing it with the child
  winner alone, so heap order relies on keys within a class being unique
  and ordered under the modular compare. Tie stamps are unique because the
  group limiter stamps at most one entry per cycle.
- The reduced heap RAMs (2 to 32 × 222 bits, 10 per heap) match no ASAP7
  macro shape, so the layout flow would need five 32 × 46 macros for each.
- The group projection ignores the burst tolerance, so a group never has
  more than *R* of charges (at *I_s*) in heaps and in flight, and a group
  with burst room cannot catch up.
- A return pass that loses its stage 3 slot to a walk step of another
  group goes back to the request set and is taken again later.
- The return take keeps a place for every element of its six-stage
  pipeline beside an 8-entry return FIFO, so one or two heads that lose the
  scheduler insert to admission stop it. This and the shared insert limit
  all three S3 tests (row L33 of ``doc/design_review.rst``).
- Picks follow due dates whatever the time at which each entry's group can
  send, and dispatch presents in pick order, so four 50 Gb/s groups with
  *I_s* = *I_p* and 64-byte frames keep the wire 39.88 % busy
  (``make test-top_group_util_4x50g_peak50``). Same-group commands leave
  gaps, the wire runs up to 47 cycles ahead, every *E_g* follows it beyond
  *R* and admission starves. Bouncing at the load (38.65 %), sending back to
  the heap (58.9 %), the gap fill G4/G5 (37.32 %) and holding commands in
  dispatch (78.04 %, and 84.84 % with the pass rule of G7, row G6 of
  ``doc/design_review.rst``) were tried on copies and not kept.
- A dispatch hold must keep a group's picks in flight (picked, held,
  presented, departing or returning) at 15 or fewer, because the group
  limiter counts them in four bits for the commit switch. A copy with eight
  held and eight picked let the count wrap, and the ``dispatch`` bench saw a
  commit switch under held commands and stamps below *E_g*.
- Returned picks, even one waiting for its retire slot, hold the merge
  ahead of the route FIFO, so a run of bounces delays new entries without
  bound (row D5 of ``doc/design_review.rst``). The parked-list stops that
  followed in a bounce copy are not traced.
- No test delays a claimed copy past its queue's next activation on the
  product, so the hold of that early op is checked only by the claim
  assertions of ``cbtm_group_admit_checker``.
- A walk takes a refresh of its group state only in a cycle that takes no
  pass, so while other groups keep the return take busy it still ends on
  the room of an older read. Found by reasoning, not measured.
- In ``top_group_util_1x150g_classes`` class 1 gets 32.51 Gb/s of the
  group's 149.99 Gb/s although class 0 alone asks for more than the group's
  rate. A class 0 walk that reaches its tail with room left moves the start
  class to class 1, and that walk runs on its room while new class 0 entries
  park. Strict priority holds among the entries in the heaps only. The test
  reports 1,880 late departures, which its over-committed configuration
  allows, and no policer violation. ``top_park_classes`` and
  ``top_group_class_share`` report 1,380 and 1,436 late class 1 departures.
- Every departure update of a group with parked entries and no timer, or a
  timer set from the charges, starts a return pass, and most of them fail.
  Under heavy parking these passes take return pipeline slots from passes
  that would send. Not measured on its own.
- A group whose timer from the charges is stale is passed again after every
  pass that wants a timer, until that timer fires (up to *R* later), and
  admission parks its new entries while it is in a pass. Not measured on
  its own.
- Classes of a group whose lists both stay non-empty take turns at the
  group's return passes. With the scheduler port ready in 75 % of cycles
  the "class share" case of ``group`` (``+share_ready=75``) gives class 0
  67.6 of its 96 Gb/s and the group 118.2 of 150 Gb/s. Found by a probe.
- A heap entry that EDD keeps from being picked holds back its group's parked
  entries, including ones with earlier due dates, until it departs, because
  its charge stays in the projection.
- A returned head whose charge changed at its send, because a commit of its
  group came after its admission, ends its walk, and the group needs a new
  pass for the next head. This costs one pass per list after such a commit.
- A commit switch writes in a cycle without a departure update, and waits
  while the scrubber visits its group, whose write also waits for such a
  cycle. The specification's commit bound therefore assumes that departure
  updates leave a free cycle in every 8 cycles, and no test checks whether
  its traffic meets that condition or runs longer trains of departures.
- In the run slot build a run packet whose lookup saw a pending group commit
  is not sent back, departs uncounted and can write old-contract group state
  over the switch. Found by reasoning, the shipped builds have no run slots.
- The specification gives no cycle figure for the time dispatch takes to
  present or send back the commands picked before a group commit's record,
  so the bound from the write handshake has no single number.
- Dispatch checks a waiting command in every cycle, not only at its load, so
  during a long output stall it can bounce a command that would have been
  within the lookahead once the output freed. A bounce waits while the
  presented command belongs to the same group, so during a long TREADY stall
  the commands behind it wait too.
- ``words_to_next`` in ``cbtm_wheel_scan`` writes ``distance[BIT_W-1:0]``
  into a ``JUMP_W``-bit variable, which is out of range below 2,048 slots per
  level although the build check accepts 128. The formal task reads the
  sources with ``-Wno-range-oob``. Found by slang.
- The scan point of wheel level 0 rests at the start of its 64-slot word, so
  it can trail the horizon by up to 63 fine slots plus one jump, and entries
  within that distance of level 0's span go to level 1 instead. Found by
  reasoning. A stream of commits into words that a jump would skip moves the
  scan one word per two cycles.
- The wheel takes an entry's queue field, cut to the node width, as its node
  number. Only a checker assertion catches an entry at or beyond
  ``NUM_NODES``.
- With 2,048 slots per level in the reduced build, level 0 covers only 2^22
  ticks, so most entries there cascade through level 1.
- A commit held by an op of its own queue (up to seven cycles) holds the
  single commit port, and with it later commits of other queues. While a
  parked activation takes the lane, new activations are decided one cycle
  later.
- The full flag of a queue matches unbounded arithmetic only while no entry
  waits more than 2^46 ticks and none is formed more than 2^40 ticks after
  its packet's arrival. The old clamp stays for a queue with an entry out,
  which is reached only after 20 to 154 s. Found by reasoning.
- The dispatch unit test reaches a full group bucket only through a state
  written into the RAM model, and no top-level test sends a whole 16 MiB
  group burst.
- A burst of picks returned by a pause takes the group merge ahead of the
  direct and wheel inputs for up to about nine cycles per pause.
- A new entry of a disabled group that waits in the merge register for the
  drain of its list holds every other input of the merge as well, so
  entries of other groups wait about one cycle per entry drained. The wait
  adds a non-empty flag and thirteen list compares to the merge's fast
  select, which has not been synthesized. Found by reasoning.
- When the next command belongs to the enabled group of the command that
  departs in the same cycle, the stamp of the departure outcome is taken from
  the group's peak end and bucket terms and *E_q*, without one cycle from
  now. A peak end at the far edge of the ahead window would then count as
  behind, and the stamp could fall behind ``now``. Found by reasoning. It
  cannot be reached in the full design, where eligible times stay within the
  largest debt limit (2^42.8 ticks) of ``now``, and no test covers it.
- The descriptor store's depth and shared-limit checks count a popped
  descriptor until dispatch reports its departure, but its number goes back
  to the free list at the pop. Nothing checks at the top level that every
  popped descriptor is reported exactly once, other than the conservation
  assertion of the store's checker (in use equals linked plus popped and not
  departed).
- A release response of the descriptor store carries zero in ``next_len``
  and the record fields, because a release reads neither RAM. The store does
  not guard a read of a descriptor that has left its queue, so a reader must
  keep the descriptor linked until the read is taken (the checker asserts
  it).
- The scrubber of the queue state table sees a run slot one cycle late, so a
  queue whose slot becomes active in the cycle before a scrub grant is
  scrubbed as any queue with entry-out set. A commit or status read waits at
  most seven cycles for the write path, and an urgent scrub of another queue
  in the cycle it becomes free would make it eight, and one of the same queue
  15 (neither seen in a test).
- Run feedbacks hold activations of their queue like any op in flight, so a
  packet that arrives during a run waits until the final feedback is
  written.
- A late run departure is taken by a shift of the chain only for an
  ungrouped slot whose chain step of that packet restarted the bucket. A
  queue held at its sustained rate with a burst of one frame or more keeps a
  point in its bucket at every step, so each of its late departures still
  restarts the chain. In ``top_run_slots`` these restarts were not what cost
  the rate (row W14).
- The idle count of row W14 lets a slot stay up to about 31 cycles after
  its last pick, so more than 15 runs started within 31 cycles by queues
  whose next packet is not yet within *R* can hold every slot, and a fast
  queue beside them then takes the normal path. No test covers it.
  ``top_r8_one_class`` (202.32 Mpps) and ``top_park_r2`` (87.85 %, 38
  model errors) read the same with and without the rule.
- In runs-on ``top_r8_one_class`` (seed 37, cycles 597,360 to 619,850)
  picks wait for feedback credit, not for a slot. A root is offered in
  every one of the 22,490 cycles, and 14,217 heap picks and two run picks
  are made. 8,260 cycles lack credit and 11 are held for ``head_stall``.
  8,253 runs start and end with a run-end op, and 1,432 picks that could
  start a run find all 16 slots held and take the normal path. The queue
  state table's write path, one op per cycle, then carries 14,217
  departure feedbacks and 8,249 run-end ops in the window.
- ``top_r1_rate`` and ``top_rate_fast_short`` keep at most six and eight
  descriptors of their fast queue in the block. With the slots in use the
  100 Gb/s queue of ``top_r1_rate`` reaches −46.23 %, and the 200 and
  100 Gb/s queues of 64-byte frames of ``top_rate_fast_short`` −62.93 % and
  −34.24 %. In ``top_rate_fast_short`` the run never ends. At 200 Gb/s it
  makes one pick per three cycles and its slot has no head key in a third of
  the cycles, and eight descriptors cover only 8.6 cycles from enqueue to
  departure, against five from pick to TVALID alone, so the queue is empty
  in the block much of the time. At 100 Gb/s most departures are late and
  restart the chain (counted by a debug bind that is not in the project).
  By the specification these depths are not a backlog. A descriptor
  enqueued at the departure of the one six or eight places ahead of it
  must depart within 12.9 cycles (100 Gb/s, six) or 8.6 cycles (200 Gb/s,
  eight), and the specification gives no enqueue-to-TVALID time under 20
  cycles, so the benches are to keep at least 32. Part of the loss may
  still be the read-ahead of row W15 of ``doc/design_review.rst``, which
  was not counted in these two tests.
- A run packet loaded in the cycle of its predecessor's departure takes
  *E* and *S* from the exact lane of that departure, and the stamp maximum
  has a fifth candidate for it. ``top_run_line_rate`` with the slots in use
  loads such packets, but neither path has been synthesized, because the
  shipped builds keep the run slots at zero.
- A chain restart waits while more than eight picked packets of its slot
  are undeparted, and a slot stops after 14 picks with a restart marked
  (``doc/architecture.rst``, "Slot control as built"). The step of a picked
  packet without the floor at ``now`` is not covered by the ``run_chain``
  bench, which steps with the floor only. The count against the
  specification's lower bound of the run due date is by reasoning, and the
  model checks the bound.
- A slot short of entries takes every second cycle from head pops until it
  holds eight (row W6), so heap picks can lose up to eight cycles to each
  run that starts and then loses its picks. A run-end op that meets a
  departure delays the departure feedbacks behind it by one cycle each,
  up to four, until a cycle without a departure (row W7). In runs-on
  ``top_rate_s2`` ``head_stall`` held 2,838 heap picks in 44,600 cycles,
  and the run-end ops of ``top_r8_one_class`` are counted above.
- The descriptor store's ``head_stall`` flop gates dispatch's pop request
  and ``picked.ready`` through one gate. The path has not been synthesized.
- The run chain holds 1,851 flops, against about 520 in the plan. With the
  rings in RAM the run slot unit holds 95,053 flops as mapped by
  ``make synth-unit UNIT=cbtm_run_slots UNIT_FILELIST=rtl/cbtm_runs.f``,
  where row R12 of ``doc/design_review.rst`` counted about 57,000
  (``doc/synthesis.rst``, "Run slot flops").
- In that run the unit meets timing with +16.3 ps at its worst output
  (``best_due``) and +125.8 ps between registers (the group bound into
  ``op_tau_ceil_group`` of a chain), so the ranking output and the chain's
  operand stage have little room left.
- The ring RAM of the run slots (256 × 185 in the default build) has no
  ASAP7 macro shape, and needs the wrapper change of row H3 of
  ``doc/design_review.rst``.
- A packet that is already linked behind the previous packet of its queue at
  that packet's pop takes no arrival terms, so the specification leaves open
  which rule applies to a packet enqueued between the pick and the
  presentation of its predecessor.

Verification
~~~~~~~~~~~~

- ``group_disable_drain`` also bounds the drain after the switch by a tenth
  of the old contract's time plus 64 cycles. The specification states no
  drain time, so that bound is the bench's own.

- In the dispatch bench, placing the flagged-pop phase ahead of "Commit
  while traffic runs" shifts the random stream, and that phase then reports
  two write mismatches of group 4. The flagged-pop phase runs last, and the
  mismatches are not traced.
- A copy of the return side whose class row is cut to the start class
  before the take (not kept) fired the group checker's send check ("return
  sent a head of group 22 class 3 with E_p − now beyond R") about seven
  cycles after class 2 was resumed in a group bench phase. Not run on the
  present RTL, not traced.
- In ``top_group_commit_traffic`` class 0 takes the whole rate of group 9,
  so its class 1 entries stay parked for about 11,000 cycles before the
  disabling commit. The model's EDD check passes because the drain serves
  class 1 first and new entries of the group wait until it ends.

- ``top_group_class_share`` opens its window at once, so the departures of
  its first cycles that were handshaken before it opened, up to Λ ahead,
  are not counted. Its rates may read up to about 0.4 % low. Found by
  reasoning. The two-class group rate tests start watching 200 cycles
  before their window.
- ``top_run_due_date`` prints how many commands of its two class-1 queues
  carry the TUSER *D* of the other's last command but does not require one.
  The shipped build shows none, so the equal-due-date case may not be reached.
- The ``dispatch`` check of sends against *R* cannot see the decision
  cycle, so it takes the lowest projection over the entry's stay. A parked
  entry whose stay had room and whose list sent nothing ahead of it is
  judged by that room, and a late decision beyond *R* of such an entry
  passes unseen. Found by reasoning.
- The first phase of ``top_latency_group`` sends 60 packets one at a time
  with lengths up to 9,216 bytes through a group of 100 Gb/s with a
  2,000-byte burst, 150 to 250 cycles apart, which is faster than the group
  sends jumbo frames (236 cycles each). A packet then finds its group not
  eligible within *R*, parks and is presented shortly before *E_g*. This is
  the 64-cycle sample measured before the early admission lane (queue 40 at
  cycle 1,422 with seed 3, *E_g* 55.7 cycles ahead of ``now`` at its
  admission, presented 2.7 cycles before *E_g*). With the early lane the
  timing of that run moves and no sample of the phase exceeds 19 cycles,
  but another seed can meet the same case, which is not a latency of an
  idle, eligible queue.
- After a group commit the dispatch stand-in of the ``group`` bench takes
  *S_g*, *E_g* and the full flag from the first lookup under the new
  generation, as dispatch does, and the bench does not check that lookup.
  The ``group`` bench therefore does not check the limiter's commit
  conversion, which ``dispatch`` checks on the state that each commit
  writes. Directed phases wait on an upper bound of *E_g* that includes the
  raise by a commit that cuts the burst.
- The model's group list rule judges a list only against entries whose
  *E* − *R* had passed by their enqueue and their queue's last handshake,
  which skip the queue wheel. The wheel can release an entry long after
  *E* − *R* (419 cycles in ``top_park_s3``), so a list order broken behind a
  released entry is not caught. The EDD, priority and idle checks still take
  every entry as ready an order window after *E* − *R*, so a lagging wheel
  outside a parking group would show there as false errors. Found by
  reasoning, and no test has shown it.
- The model cannot see which packets are run packets, so it treats a packet
  as a possible run packet when it was enqueued by the presentation of the
  packet before it and that packet's peak term lies within 16 cycles, or
  that packet may itself have been a run packet. A chain of linked packets
  behind one fast start is therefore judged loosely for as long as the
  queue stays backlogged, and the self-test's misordered ideal block
  reports 242 errors. It reported 247 before the chain was added and 246
  before the list rule left out entries that may wait in the wheel. Such a
  packet has its due date judged from *D*\ :sup:`lo` to *D* unless every
  packet of the window departed at its own *E*. A FIFO tie between two
  possible run packets is not judged, and the parked-list order of a group
  is not judged against a possible run packet.
- After a commit of a running queue the model accepts up to nine packets
  under the old generation, each enqueued by the cycle of the write
  response. It cannot see the pick of a packet, so a packet picked after the
  commit was offered, but enqueued before its response, passes. A second
  commit offered while the first still waits is handled by the replacement
  rule in the model. ``top_run_commit_held`` drives it behind a held
  command and behind a pause, and with the slots in use the held cases
  meet nine old-generation packets after the response.
- A queue commit whose write response comes within 16 cycles after a
  departure that applied an earlier pending commit is taken by the model as
  pending behind the next packet. The block may still be processing that
  departure, and may then let the new commit replace the pending one, so
  that the next entry is formed under it with the generation grown by one
  only. The model then reports *E* and *D* errors for the queue's later
  packets (``top_group_random_lead`` at seed 22, queue 126 from cycle
  31,289). The fixed seeds do not meet it.
- In the shipped builds no run starts, so there ``top_run_commit_held``
  meets one old-generation packet per held commit. With the slots in use
  the three stall cases meet exactly the nine that the bound allows and
  the three pause cases one, so a run that keeps its packets through a
  pause is not seen to hold more than one.
- A replay for *D*\ :sup:`lo` that starts from a full bucket (the first
  packet after reset) takes that packet's own *E* for its first step,
  because the specification's rule needs a stored eligible time there.
- The model does not simulate the scrubber. Under the full-bucket rule the
  scrubber has no visible effect, except for an entry that waits more than
  2^46 ticks, which is neither modelled nor tested.
- The model's order check leaves some entries unjudged where the
  specification lets them wait: entries of a class paused, or of any class
  while ``global_stop`` was high, within 54 cycles plus the lookahead;
  entries of an enabled group within that window after a departure or
  commit of the group, or while another entry of the same group and class
  waits; entries that waited more than 2^46 ticks or lie behind 1,024
  unjudged entries; and FIFO ties whose two heap joins may fall in the same
  window.
- The model's 2 *L* check assumes that an entry is formed within 20 cycles of
  the later of its enqueue handshake and the previous departure handshake.
  The specification gives no formation bound.
- Drop-counter reads with undecided rejects are checked exactly only at the
  end of a test.
- The model's counter check takes every late departure whose dispatch
  handshake came 64 cycles before a read's address handshake as counted, a
  bound the specification does not give. ``top_counters_live``,
  ``top_counter_load`` and ``top_counter_behind_commit`` read
  ``COUNTER_LATE`` under traffic with that check, so a design that meets the
  specification can fail them when a feedback waits longer.
- ``COUNTER_BYTES_HI`` is checked at the top level only to read 0 and to keep
  its captured value, because no run reaches 2^32 bytes. The counter wrap
  and high-word tests in ``dv/regs`` set counter words through a testbench
  write into the RAM model.
- A burst after a long idle (134 s to refill at 1 Mb/s) is not simulated at
  the top level, and the 1 Mb/s jumbo-frame queue at its full contract
  (``top_rate_slow_jumbo``) runs two frames only. ``top_commit_waiting`` uses
  a 64-byte waiting packet.
- ``wheel`` never has a commit land in a word that a jump skips. Only
  ``wheel_coarse`` covers that case. ``wheel_groups`` runs only the default
  test phases with 512 nodes.
- The collision measurement of the queue state table runs only with the
  stand-in calculator, and its full-bucket case only with the real one
  (``qstate_calc``).
- The dispatch bench does not see the cycle in which the group limiter
  decides a send, so it accepts the charge of an entry under any contract of
  its group that was active from the entry's arrival at the limiter to its
  offer to the scheduler. For the same reason it accepts the bucket point
  written by a group commit when it matches the conversion with the ``now``
  of any cycle from the commit handshake to the write.
- The dispatch test's stand-in scheduler offers entries in script order, so
  priority between classes and due-date order are not checked there. It
  also replaces the group limiter's ``rsp_pending`` with its own and hands
  the limiter its own flag back with returns and departure updates, so the
  pending flags that dispatch carries are not checked there, and only its
  random-traffic phase sends picks through the limiter with nonzero charges.
- The directed cases of the ``group`` bench for a missed write of the group
  state (an entry offered, or a class resumed, from eight cycles before to
  four or six cycles after a departure update, and an entry offered once
  ``GROUP_STATUS`` shows a commit applied) pass on the RTL that showed the
  hazard in review, so the bench has not shown that hazard at the ports.
- The dispatch stand-in of the ``group`` bench keeps its own *S_g* and
  *E_g*, which no commit conversion reaches, and its bounce carries that
  *E_g* even for a full group. A directed phase that waits for its group to
  become eligible after random traffic can therefore offer an entry while
  a commit has left *E_g* far ahead. With seed 1 on the line before the
  return side armed every timer, "stale admission read" failed this way
  (group 5, *E_g* 22.3 M ticks ahead at cycle 17,127).
- The ``group`` unit bench infers parking from bounds of the projected
  eligible time and does not judge entries near the bounds. Its return bound
  is checked only for groups with τ = 0, its order, pause and pending checks
  allow 16 cycles of wait at the limiter output, and it checks the commit
  bound without checking the condition on free departure cycles.
- The model allows a parked entry one order window (102 cycles) to return,
  because the specification gives no figure. EDD among entries of a group
  that is not open (every over-rate group and every group below 6.72 Gb/s)
  is not checked, an entry waiting behind a higher class has no wait bound,
  and ``GROUP_STATUS`` is checked strictly only while a command of the group
  is held.
- The rate accuracy tests use whole-tick intervals and ``OVERHEAD`` 0, so
  fractional intervals (only ``top_r1_rate``) and a nonzero overhead are not
  covered there, and the slow cases measure fewer than 10,000 packets (the
  counts are in ``doc/test_plan.rst``).
- Verilator records no hit for an ``if`` or ``case`` arm that leaves a
  function with ``return``, so 55 coverage points stay uncovered whatever the
  tests do, most of them in the register and field decoders of the register
  block.
- No test of the coverage set reaches the stale and cut commit cases and the
  held commit write of ``cbtm_group_commit``, or the cancel of the group
  scrubber.
- Coverage is counted per module, so a point hit in one FIFO, skid buffer or
  RAM wrapper counts for every instance, and logic that only the default
  build elaborates is measured by the unit tests alone.
- The descriptor store unit bench learns descriptor indices from the store's
  own responses, because it cannot model the free-list order, so without the
  bound checker a wrong link is caught only when a later response names the
  same descriptor.
- The ``more`` saturation at 31 cannot be reached at the formal size (four
  descriptors), so only the unit bench covers it, and the formal harness
  checks the handle of a read response but not its length.
- No mutant row covers the release, read or ``more`` logic of the
  descriptor store. Only the formal planted faults do.
- ``qstate_run_back_to_back`` drives run status and exact feedbacks from the
  testbench, with the exact lane modelled by ``dv/calc/calc_ref.c``, and the
  stand-in calculator builds of the queue state table send no exact
  feedbacks.
- Descriptor store proofs are bounded at 13 cycles and never reach the wrap
  of the free-list RAM. The queue state table has no formal proof.
- The planted fault ``free_direct_kept`` of ``make formal-faults`` is not
  caught: task ``bmc`` passes with it, on ``9ef0be0`` as well, so the
  direct hand-over of a freed descriptor is not reached within 13 cycles.
- The second link of a read is checked only where the reader's count
  behind is at or below the true count, as the bench and the proof assume.
  No test drives a reader that counts too many.
- The wheel proof is bounded at 20 cycles with 128 slots per level, where no
  entry that came through a cascade can leave, so FIFO order across cascades
  is not proved. It assumes the one-entry rule, holds reset for the first
  cycle only, runs one start time and release lead, and checks its progress
  bound (12 cycles) only for an entry alone in the wheel. Two probe faults
  (the release forward removed, every drained list ended at its head) are
  not caught within 20 cycles, and the payload check and progress bound have
  no concurrent form in the simulation checker.
- The group limiter proofs reach a return send only in their last cycle.
  The return-side proofs take admission, departures, bounces, commits and
  the port as free inputs, with one rate, and are bounded at 14 to 19 cycles
  (``doc/formal.rst``), so the drain of a list by a disabling commit is not
  known to be reached.
- A held group that the pointer passed, or whose last admission send was
  charged at most *R*, goes ahead of the round-robin order once it is
  ready. Groups that keep being held in this way can delay the others,
  which the *n* term of the return-pass bound allows but which is not fair.
  Found by reasoning.
- The charge rule of the held take only estimates whether a pass can find
  room. A held group charged above *R* that still has room waits for its
  turn, and a light one that has none costs a pass. No unit case covers
  the rule, only the top-level figures of row L30 in
  ``doc/design_review.rst``.
- The round-robin skip of a group held by admission is caught only by the
  take order check of the ``held_take`` case. On a copy with the fix taken
  out the group checker's return-pass bound did not fire, because every
  pass of another group adds 2 to it.
- The group checker takes retired charges from the update port, so a
  departure that retires a charge other than its entry carried is caught
  only when a class charge goes below zero. A check against the charges of
  the entries in the heaps fired in ``dispatch``, whose entries reach
  dispatch without the limiter, so it is not in the checker.
- ``run_chain`` checks the chain alone. The slot around it (which packet
  is stepped, restarts from the exact registers, two chains for the next two
  packets) is not built, and the bench keeps *S* and *E* within
  2\ :sup:`43` − 2\ :sup:`38` of ``now`` and the group bound within
  2\ :sup:`42`, inside the window of the specification. Two one-line faults
  applied by hand to copies of the chain (``<`` for ``<=`` in the horizon
  test, ``>`` for ``>=`` in the restart peak test) were not caught, because
  both change only ties whose outcomes are equal.
- ``run_ring`` drives one ring with a model of one queue and a store that
  answers every read in exactly two cycles. The pick side follows dispatch's
  limit of nine popped commands, but no real dispatch or descriptor store is
  attached, and its second links follow the rules of ``doc/architecture.rst``
  ("Reading ahead"), not the store's RTL. The ring withdraws a second read
  of its last entry that was not taken when that entry is picked, which a
  store that holds requests until they are taken must allow. Its refill
  grants are drawn at random, so the refill arbiter of ``cbtm_run_reads``
  is exercised only by the top-level tests with the slots in use.
- Verilator inlines every testbench task into one coroutine of about 22 MB
  of C++. That file is now compiled at ``-O0`` (``dv/top/coroutine.mk``),
  which takes the reduced and wrap builds from over 15 minutes of CPU time
  to under 4, measured on a loaded machine (``doc/test_plan.rst``, CI run
  time). The default build still spends about 17 minutes of CPU time in its
  other generated files at ``-Os``, and which file sets that time was not
  found.
- The per-cycle time of ``top_rate_slow_jumbo`` goes to the DUT logic, the
  class heaps and the sampled values of the bound checkers. The test
  coroutine and the model take under 1 % of it, so its run time is set by
  the DUT and its checkers over the 23.6 million cycles of its gap. A
  default-build test was not profiled.
- A mutant row beside the tests runs under ``nice -n 10`` and can wait long
  for a core. Its time-out counts CPU time, but its 80-minute wall-clock
  limit can still end a row on a machine kept busy by other work, which
  fails the mutant run.
- Tests without a row in ``dv/test_times.tsv`` count as the longest in the
  scheduler and start ahead of measured long tests. Every test of
  ``make test`` but ``group_charge_timer``, ``wheel_lead_spike``,
  ``top_release_lead_spike``, ``top_group_util_1x150g_classes`` and
  ``top_group_util_50g_classes`` has a row, and the rows of the
  run tests added last and of the tests that had none were measured at a
  load average of 21 to 36. The rows of the same-queue run tests were
  measured with 2,000-packet windows and a 2 ms pause in ``top_run_slots``,
  so they are short of the present run times.

Timing
~~~~~~

- The shipped builds keep the run slots at zero, so the run lane of
  dispatch's stamp (the queue terms of a run packet) is constant in
  ``make synth`` and its timing has not been measured.
- The full-size design misses timing by 499.0 ps in the group limiter
  (``make synth`` on ``e8b46f8``). The charge of admission's send of the
  cycle still reaches the return pass's stage 4 adders late
  (``doc/synthesis.rst``, "Full size").
- The run slot unit of the reduced build with four slots (``make
  synth-unit UNIT=cbtm_run_slots UNIT_FILELIST=rtl/cbtm_runs.f
  UNIT_PARAMS=SLOTS=4``) meets timing between registers (+440.1 ps), but
  its descriptor read request (``read_desc``) misses the output delay by
  321.9 ps. The 16-slot unit has not been synthesized since the start test
  was split.
- ``best_due`` meets the output delay (+109.9 ps on the 4-slot netlist),
  but dispatch compares it with the root's due date through a 48-bit
  subtraction in front of the pick, a path that no run has timed.
- ``make synth-unit`` times a unit with its inputs driven by flops
  (``syn/cbtm_unit.sdc``), which holds only while the parent drives them
  from flops. The run ranking fails by 977.5 ps with the top-level input
  delay, and the substitution of a picked slot's next key in front of it is
  not in the measured path. The chain's loop slack (+611.5 ps) was taken by
  hand on the netlist of the target.
- The timing figures of ``doc/synthesis.rst`` come from ``make synth``
  without placement, wire load or clock tree. Paths that start at a RAM
  read port are optimistic, because the macro stand-in has one
  clock-to-output figure for every shape.
- ``make synth`` starts parts in order of file size, which does not track
  synthesis time.
