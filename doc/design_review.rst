Design review
=============

The plan was reviewed twice before and during design work. Reviewers who had
no part in the plan worked concrete cases through it and reported only faults
they could show with a failing case. Each row gives the case, its severity,
the fix or the reason for none, and the test or run that covers it. A test
name refers to a target of ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A lone 10 Gb/s queue with *I_p* = *I_s* and 1,500-byte frames is
       released when its slot ends and then crosses the pipeline, so each
       packet leaves about 48,000 ticks after *E* and the queue runs 2.4 %
       slow.
     - high
     - Release a lead *R* early and stamp *p* = max(``wire_free``, ``now``,
       *E_q*, *E_g*), so a packet leaves at exactly *E*.
     - ``top_r1_rate`` (63, 20 and 4 Gb/s cases with *I_p* = *I_s* and *B* = 0)
   * - R2
     - With one entry per queue and one token per group around a 13 to 17
       cycle loop, a 200 Gb/s queue of 256-byte frames delivers 59 Gb/s and
       four 50 Gb/s groups fill 36 % of the link.
     - high
     - No group token. Group conformance is held by the stamp floor, the
       group recurrence is updated between presentations, and a same-queue
       run serves a lone fast queue.
     - ``dispatch`` measures one group at the link rate with 64-byte frames (298.8 Mpps). The turnaround is now 16 cycles (``top_turnaround``), but the lone 200 Gb/s queue still needs the same-queue run, which is not built, so the 100 Gb/s case of ``top_r1_rate`` and ``top_rate_r2`` (−77.92 %) fail. Four 50 Gb/s groups at full load: ``top_park_r2``, which fails with 64-byte frames (85.7 %, a group returns one parked head per six cycles) and passes with mixed lengths
   * - R3
     - A group token held by a low-priority entry, or by an entry of a paused
       class, blocks the group's other queues without bound.
     - high
     - No token. An entry parks only while its group is ineligible, and
       parked lists of paused classes are skipped.
     - ``top_r3_group_classes``
   * - R4
     - An enqueue that arrives while the previous packet has been popped but
       not yet processed leaves the queue with no entry, or with two.
     - high
     - An entry-out flag and an arrival mark per queue. Enqueue and pop on one
       queue are serialized with the pop first.
     - ``top_r4_inflight``, and ``qstate`` with the hold varied from 0 to 20 cycles
   * - R5
     - Sparse packets of an idle queue are all judged late against the
       previous bucket point, so every packet raises ``irq``.
     - medium
     - Lateness is judged against max(*S_k* + τ, *E_k*), and an arrival
       raises *S* for the due date. The arrival time is the enqueue handshake
       plus the 19-cycle unobstructed latency to presentation, so a sparse
       packet that arrives just behind a jumbo frame of a higher class is not
       judged on its own pipeline latency.
     - ``top_r5_sparse`` (across the 48-bit wrap), ``top_timely``, ``calc``
   * - R6
     - 8,192 queues that each find their queue empty need three state events
       per packet against one per cycle, which caps the block at 107 Mpps.
     - high
     - The eligible flag is kept as a stored time, read by activations from a
       second copy of the state RAM.
     - ``top_r6_empty``, ``qstate_rate``
   * - R7
     - With every entry in wheel level 1, cascade and drain need 1.86 link
       RAM reads per cycle on one port, and the link RAM has no room for the
       entry payload.
     - high
     - A link RAM per level, an entry payload RAM, and a FIFO of released
       (head, tail) pairs.
     - ``wheel_coarse``, ``top_r7_wheel_level1``
   * - R8
     - Appending a descriptor, back-to-back heap extracts and parked-list
       updates each need two accesses to one RAM per cycle.
     - high
     - Separate descriptor data and link RAMs, heap sibling pairs in one
       word, separate parked head and tail RAMs.
     - ``top_r8_one_class``, ``sched_rate``, ``desc_store`` (one enqueue and one pop per cycle)
   * - R9
     - A commit that shrinks τ right after a 16 MiB burst keeps TDT, so *S*
       jumps far ahead, reads as behind, and releases a new burst at once.
     - high
     - Clamp the debt at commit, *S'* = min(*S* + τ − τ', ``now`` + *L'*),
       in the design, the model and the policer.
     - ``top_r9_debt_clamp``, ``calc_debt_window``, ``policer``
   * - R10
     - A commit between the pick and the feedback of a packet charges it
       under the new contract, so the next packet leaves too early.
     - medium
     - Products and the contract generation travel with the entry, and a
       commit of a busy queue waits for the departure to be processed.
     - ``top_r10_stalled_commit``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Two queues of a 1 Mb/s group are picked in successive cycles. Both pass
       the pick-time check against the same group state, and the second is
       presented 215,040 cycles in the future, which idles the link.
     - high
     - Charge the group provisionally at the pick and park a later pick that
       fails against that charge.
     - ``top_park_s1`` (100 % utilization, the second packet held until its group allows it), the dispatch checker on every run (no command presented with *E_g* beyond the lookahead)
   * - S2
     - A 100 Gb/s queue of 64-byte frames that shares its class with 1,000
       slow queues leaves the same-queue run after every packet and is
       capped by the 16-cycle turnaround at about 13 Gb/s.
     - high
     - Keep next packets that come due within the turnaround in a small set
       of registers that compete with the heap roots.
     - ``top_rate_s2``, which fails (−86.89 %) because the run registers are not built
   * - S3
     - 512 groups at 400 Mb/s, each with 16 backlogged queues, need a queue
       entry and a group timer from the wheel per packet, 1.86 drains per
       cycle against one.
     - high
     - A separate small wheel for the 512 group timers, drained in parallel.
     - ``top_park_s3``, which fails its utilization and packet rate targets (``doc/known_issues.rst``)
   * - S4
     - After a group rate cut, entries formed earlier still carry group
       products of the old rate, so the group sends 100 times too fast for
       74 ms, and the policer has no single point to switch the contract.
     - high
     - Entries carry the wire length only. The group limiter computes group
       products from its active contract at each departure, applies a group
       commit between two departures, and reports the group generation in
       TUSER.
     - ``top_s4_group_rate``, ``dispatch`` (group commits under traffic)
   * - S5
     - A returned head of a class that is then paused holds the group's only
       in-flight allowance, so the group's other classes wait for the pause
       to end.
     - medium
     - Limit returned heads per group and class, and return one for each
       unpaused class.
     - ``top_park_s5`` (the lower class keeps the group's rate with the higher one paused), ``group`` (paused-class phase)
   * - S6
     - The departure stamp in TDATA, defined at the handshake, changes while
       TVALID waits for TREADY, which breaks the AXI4-Stream rule.
     - medium
     - TDATA carries the stamp *p*, stable from presentation. The departure
       time *a* is reported with its queue on ``dep_valid``, ``dep_queue``
       and ``dep_time`` in the handshake cycle.
     - ``top_s6_stamp_hold``, and the stability check of the dispatch checker on every run

Review of the group parking plan
--------------------------------

The plan for group parking (``doc/architecture.rst``, "Group parking
(planned)") was reviewed once before its RTL, by a reviewer who got only the
requirements, the specification and that section. The plan above already
includes the fixes, and group parking is now built on it. The departures of
the built design from the plan are listed in its section.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A pick of group 0 re-requests the group while a return pass on it is
       between its head read and its head write. A second pass reads the
       same head and sends queue 5 to the heap twice, which breaks the
       one-entry rule and can send a bounced descriptor twice.
     - high
     - A group in the return pipeline is not taken again, the pipeline stays
       on one group and forwards its head and charge, and a bounce push
       waits until the group leaves the pipeline.
     - the location checker on every top-level run and the list shadow of
       the group checker (no queue parked twice or sent twice). No unit test
       drives every trigger in the same cycle
   * - P2
     - A 1 Mb/s group: the first entry is picked and its charge removed, so a
       second entry of another queue is admitted before the departure update.
       It bounces at the load, and nothing arms a timer, so it stays parked
       forever and its queue never sends again.
     - high
     - Charges stay until the departure update. A bounce carries the exact
       *E_g* and arms the group's timer at *E_g* − *R*.
     - ``top_park_s1`` and the bounce phases of ``dispatch`` and ``group``
   * - P3
     - A group commit that cuts 50 Gb/s to 1 Mb/s is applied at the first of
       three picked commands. The second is presented under the new
       contract with products of the old one, so the third departs about
       1.07e9 ticks early. ``GROUP_STATUS`` was not specified.
     - high
     - A commit is applied only when no command of its group is picked or
       presented, and commands of a group with a pending commit bounce at the
       load. ``GROUP_STATUS`` is added to the specification.
     - ``top_park_events`` (a commit while TREADY holds a command of the
       group, ``GROUP_STATUS`` read while pending), the commit check of the
       group checker
   * - P4
     - 512 groups at 400 Mb/s with 16 queues each: every packet needs a
       sending and a failing return pass and up to four requests, so the
       one-pass-per-cycle return pipeline caps the link at about 54 %. The
       class-charge RAM needs about 6.5 accesses per cycle.
     - high
     - The return pipeline stays on a group and sends heads until *E_p*
       fails, requests are raised only when a list is non-empty and no timer
       is armed, requests are served round-robin, and charges are kept as two
       monotonic sums in per-class banks with one writer and one reader each.
     - ``top_park_s3`` and ``top_park_r2``, which both fail their utilization
       targets (99.02 % and 71.7 %)

Review of the same-queue runs plan
----------------------------------

The plan for same-queue runs (``doc/architecture.rst``, "Same-queue runs
(planned)") was reviewed once, with only the requirements, the specification
and the plan as input, and the runs are not built.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - Run feedbacks of one queue arrive every 1.1 to 2.2 cycles, but the
       write path takes seven and has no same-queue forwarding, so each reads
       a stale state word. A queue with *I_s* = 128.0, *I_p* = 64.0 and an
       8,400-byte burst starts its run after 400 packets with a nearly full
       bucket and exceeds its sustained contract by up to 8,400 bytes.
     - high
     - Each run feedback carries the exact *S*, *E*\ :sub:`st`,
       δ\ :sub:`st` and late flag from the stamp unit, and the table writes
       them without using the times it reads. The final feedback and the
       run-end op carry the slot's exact registers.
     - queue state table side by ``qstate_run_back_to_back``, with the exact
       lane modelled in the bench. No top-level test, because the run slots
       are not built (planned: ``top_run_burst``)
   * - U2
     - A commit to a backlogged run queue is granted only when no op of the
       queue is in flight, and the slot stops only after the grant, so the
       commit, the AXI4-Lite port behind it and the scrub sweep wait forever.
     - high
     - The slot stops when the commit is offered. Commits, status reads and
       scrubs wait only for an op that can form an entry (seven cycles at
       most), and the scrubber skips a queue with an active slot.
       ``PENDING`` also clears when the last departure empties the queue.
     - queue state table side by ``qstate_run_back_to_back`` (commit and
       status waits of seven cycles at most, scrub skip). No top-level test,
       because the run slots are not built (planned: ``top_run_commit``)
   * - U3
     - Four slots held until their rings are used up: a fifth class-0 queue
       at 25 Gb/s with 64-byte frames gets 13.44 Gb/s, class-3 runs keep
       their slots through a 2 ms pause, and a queue with a 200 Gb/s peak and
       a 1 Gb/s sustained rate takes a slot at every pick.
     - high
     - 16 slots. A run ends 16 cycles after its last pick and frees its slot
       at once, and the start test adds the bucket term and the group check.
       Slots held by packets sent back by a pause or a bounce remain outside
       this count, as the plan states under Throughput.
     - not yet covered (planned: ``top_run_slots``)
   * - U4
     - Descriptors popped ahead of the pick leave the depth and shared limits
       for as long as the ring holds them. A queue with ``QUEUE_LIMIT`` 4
       holds 20 to 28 through a pause, and four such queues pass
       ``SHARED_LIMIT`` by 64.
     - high
     - The ring reads descriptors without popping them, and each run pick
       pops its own (a release request on the pop port). The specification
       change that let them leave the limits is withdrawn.
     - descriptor store side by ``desc_store`` and the formal proof
       (reads change nothing, a release frees the head). No top-level test,
       because the run slots are not built (planned: ``top_run_limits``)
   * - U5
     - The run due date ignores the group floor and is not defined at the
       ports. A 200 Gb/s queue in a 100 Gb/s group beats a class-0 root with
       an earlier due date, and ties between slots have no order.
     - medium
     - The chain's departure bound adds the group's *E_g* advanced by the
       run's own group peak products. The specification bounds the run due
       date from both sides, a heap entry wins a tie, and ties between run
       packets are free.
     - not yet covered (planned: ``top_run_due_date``)

Review of the heap layout proposal
----------------------------------

The proposal to lay out each class heap of the reduced build as a partition
of its own was reviewed once, by reading. Nothing was synthesized or laid
out for the review. H1 is now settled: the reduced build is laid out unit
by unit, and a unit over 60,000 cells as its sub-blocks and its remainder
(``doc/architecture.rst``, "Layout blocks of the reduced build"). H2 to H4
stand.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The requirements allow a block past 40,000 cells to be laid out at
       reduced sizes or unit by unit, and the eligible-set scheduler is one
       unit. A class heap is a partition inside that unit, so the proposal
       takes neither route.
     - medium
     - Settled. The reduced build is laid out unit by unit. A unit over
       60,000 cells is laid out as its sub-blocks (each class heap and the
       group timer wheel) and its remainder, with the sub-blocks as macros,
       all from the one configuration and SDC. Every layout block must come
       under 60,000 cells.
     - cells per layout block in ``make synth
       SYNTH_FILELIST=rtl/cbtm_reduced.f`` (``doc/synthesis.rst``). The
       group remainder and the queue state table are still over the limit
       (``doc/known_issues.rst``)
   * - H2
     - A heap's insert and extract depend combinationally on the group
       limiter's entry port, dispatch's ``picked.ready``, the pause mask and
       every root's valid flag. With the 1,250 ps port delays on each side of
       a partition boundary, each run can pass while the stitched path fails
       by about 150 ps.
     - high
     - Time the paths across a block boundary in the parent run with the
       blocks' abstracts, and fix a failing one in the RTL, for example by
       driving the heap inputs from flops without a new pipeline stage on
       the entry path (the 20-cycle latency has one cycle of margin).
     - partly: ``make synth`` reports the worst slack across every block
       boundary of the stitched netlist, before layout (+330.5 ps into a
       heap in the reduced build). The parent layout run is not built
   * - H3
     - The scheduler's payload RAM (256 × 398, written and read in one cycle)
       and the ten heap RAMs have no ASAP7 macro shape. Built from 32 × 46
       register files they take about 5,100 µm² per heap against the
       stand-ins' 1,156 µm², and the RAM wrapper must change.
     - medium
     - Count the payload RAM and the real macro area in the plan, and state
       the wrapper change. Open.
     - not covered
   * - H4
     - The cell margin of a heap partition (6,075 cells, 3,366 with level 2 in
       flops) is taken from the project's own synthesis with black-box RAMs,
       before the layout flow's resynthesis, buffering and tie cells.
     - low
     - Take the count from a place-only trial run before relying on it.
     - not covered

Review of the landed RTL
------------------------

A review of the RTL that landed with group parking, the counters and the
settled commit response found the faults below. Each row names the test that
must show it fixed. A row whose fix is not built keeps its failing test in
``doc/known_issues.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - An idle, eligible queue of an enabled group is presented 25 cycles
       after its enqueue handshake, because the five admission stages follow
       the calculator. One of 60 packets sent alone takes 64 cycles.
     - medium
     - The group limiter watches the activation lane's calculator and starts
       an early op in the admission pipeline, read four cycles before the
       entry leaves the calculator. State writes and retired charges of the
       group are forwarded from the read to the cycle in which the entry
       leaves the calculator, and the decision is taken one cycle later, so
       the entry reaches the scheduler in the cycle of a disabled group's
       entry. The 64-cycle sample was a packet
       whose group was not eligible within *R* after two jumbo frames
       (``doc/known_issues.rst``).
     - ``top_latency_group`` (19 cycles in all 1,189 loaded and 60 lone
       samples), ``cbtm_group_admit_checker``
   * - L2
     - A group commit waits until no pick of its group is in flight, and is
       cancelled whenever a pick meets its switch. While it is pending the
       group's entries park, so a busy group stalls its own traffic, and no
       bound on the wait is stated.
     - medium
     - The specification bounds the switch from the later of the record
       and the group going quiet (32 cycles, 8 more for every other pending
       group commit), which the RTL meets. No bound is given from the write,
       and the group is not kept at its contract across the commit. A switch
       that does not wait for the picks in flight needs the generation of
       each command's lookup on dispatch's departure update and return, so
       that writes of commands looked up before the switch can be told
       apart. Built in a smaller form, see L22.
     - ``group``, ``group_seeds``, ``top_group_commit_traffic`` (bound met
       with 11 cycles, 60 cycles from the write to the first command under
       the new generation, 99.16 % to 102.29 % of the contracts across each
       commit)
   * - L3
     - The admission and return copies of the group state are read without
       forwarding and can miss one write.
     - high
     - Each decision takes *E_g*, the full flag and the charge sums from one
       cycle (``doc/interface.rst``, "Group parking"). Charges are added at
       the send decisions, and the projection forwards the sends decided
       after its read.
     - directed cases "stale admission read", "stale return read" and "stale
       read after a commit" of ``group``. They passed on the earlier RTL as
       well, so no test has shown this fault
   * - L4
     - A scrub write made between a commit's read and its write is
       overwritten by the commit, which can put back a time the scrub
       clamped. After a wrap that time reads as far ahead and holds the group.
     - high
     - A scrub visit and a commit switch of one group take effect one after
       the other. The scrubber is not granted its read while the group is
       switched, and a group is not switched from the scrubber's read to its
       write.
     - directed case "scrub against commits" of ``group`` (passes with seed
       1)
   * - L5
     - A parked entry keeps the charge of its admission across a commit,
       while the specification charges the contract active when the entry is
       sent.
     - medium
     - The return pipeline charges each head again at its send, from its
       wire length and the active *I_s*, and stops a walk behind a head
       whose charge changed.
     - directed case "charge across a commit" and the random traffic of
       ``group`` (pass with seed 1)
   * - L6
     - A counter read or clear waits for a cycle without counter events, so
       under back-to-back departures the AXI4-Lite port stalls for hundreds
       of cycles (306 measured).
     - high
     - Register accesses read a second copy of each counter RAM, and a clear
       flips a per-queue epoch bit instead of writing the count, so an access
       never waits for events. The specification bounds an access by 16
       cycles.
     - ``top_counter_load`` (7 cycles), and the saturated case of ``regs``
   * - L7
     - The descriptors of picks returned by a pause stay popped and count
       toward neither limit, so a paused queue can hold more descriptors than
       its limit.
     - high
     - A popped descriptor counts toward the depth limit, ``SHARED_LIMIT``
       and ``DESC_IN_USE`` until its departure, kept by per-queue departure
       counts in the descriptor store.
     - ``top_pause_limits``, ``desc_store``, ``desc_store_bmc``
   * - L8
     - The stamp unit keeps its own copy of the wire end, so a wire end at
       the far edge of the window is counted down into the window and the
       frame behind it is stamped behind ``now``.
     - low
     - The stamp takes the wire end from the wire unit, which applies one
       hold rule, and one cycle from ``now`` stays a candidate outside a
       chain.
     - ``dispatch-window-edge``
   * - L9
     - A unit of the reduced build over 60,000 cells cannot be laid out as
       one block.
     - medium
     - Decision: a unit over 60,000 cells is laid out as its sub-blocks and
       its remainder (row H1).
     - cells per layout block in ``make synth
       SYNTH_FILELIST=rtl/cbtm_reduced.f``. The group remainder and the
       queue state table are still over (``doc/known_issues.rst``)
   * - L10
     - The run plan closes the slot's chain step in one cycle with several
       48-bit operations in series and holds about 62,000 flops in run slots.
     - medium
     - The chain step forms every operand a cycle ahead, so each candidate
       is one add, and closes alone with +458.2 ps. The ring stays at 16
       entries, and the slots come to about 84,400 flops. The designer also
       found that a slot reads at most one descriptor per two cycles, which
       caps one run at about 107.5 Gb/s with 64-byte frames (row R11).
     - ``make synth-unit UNIT=cbtm_run_chain``, ``run_chain``,
       ``run_rank``, ``run_ring``
   * - L11
     - ``top_park_s3`` (seed 179): the model reports 63 group list errors
       (50 printed), the first at cycle 620,104, where queue 2600 of group 162 is presented
       ahead of queue 2592 of the same list. Queue 2592 waited in the queue
       wheel and reached the limiter at cycle 620,287, 419 cycles after its
       *E* − *R* and after queue 2600 had been sent, so the list order held.
       The model took every entry as arrived within the order window after
       *E* − *R*.
     - low
     - The model takes an arrival bound only from an entry whose *E* − *R*
       had passed by its enqueue and its last handshake, because such an
       entry skips the wheel. The specification now states that the wheel's
       release after *E* − *R* is not bounded.
     - case "parked list behind an entry that may wait in the wheel" of
       ``top_model_selftest``, and ``top_park_s3`` (no order error, its
       utilization still fails)
   * - L12
     - The group bench finds a group commit still pending 395 cycles after
       its group's last lookup closed, in the overload phase (seed 1, and
       seed 8), against its bound of 32 cycles.
     - low
     - The bench was at fault. It counted the commits pending at the record
       and at the read, so it missed the 63 commits recorded after group 0
       that the round robin switched ahead of it, because group 0 was in a
       return pass in the one cycle the first switch was selected. The bench
       now counts every group with a commit pending during the wait.
     - ``group``, ``group_seeds``
   * - L13
     - A trace of the dispatch bench showed an entry sent to its heap with
       its projection beyond *R* (cycle 37,633, queue 1,186 of group 1,
       180,288 ticks against *R* = 160,000). A charge then entered the
       charge sums only when its entry was inserted into the scheduler, and
       the return pass that sent queue 1,186 read the sums before the head
       sent six cycles ahead of it was inserted, so its decision missed that
       head's charge.
     - high
     - None needed. Since the charge forwarding merged, a charge is added at
       its send decision and the projection forwards the sends decided after
       its read (row L3). On the present RTL the dispatch bench finds no
       send beyond *R* with seeds 1 to 11.
     - ``dispatch`` (check of every send of an enabled group against *R*,
       and the directed walk after a held commit, which fail on the RTL of
       the trace)
   * - L14
     - After bring-up, ``rst_n`` falls in the cycle in which a read of
       ``STATUS``, a write of ``OVERHEAD`` and an enqueue are offered.
       ``s_axil_arready``, ``s_axil_awready``, ``s_axil_wready`` and
       ``s_axis_enq_tready`` are 1 in that cycle, because ``sys_ready`` and
       the register sweep flags are cleared only at the reset edge, so all
       four transfers are taken and then lost: no R or B response and no
       command or reject follow.
     - high
     - The four readies are gated with the ``rst_n`` port. The dispatch
       valid is gated too, because a command taken in a reset cycle loses
       its departure report. A reject or a response valid in the first reset
       cycle may still complete, since it answers a finished transfer.
     - ``regs`` (offers in the first reset cycle, ready check in every reset
       cycle), ``desc_store`` (enqueue on offer as ``rst_n`` falls), both
       failing on the earlier RTL
   * - L15
     - A queue commit is written with BREADY held low, a read of
       ``COUNTER_LATE`` is taken while it runs, and BREADY rises a cycle
       after BVALID. The counter read starts in the cycle BVALID rises, and
       ``cbtm_regs_checker`` fires "response while a counter read is open"
       although the counter value and the 16-cycle bound are met.
     - low
     - The checker was wrong. It now forbids only a read response while a
       counter read is open, and keeps the five-cycle access bound.
     - ``regs`` (eight counter reads behind a commit with BREADY one to
       three cycles late, each checked against the counter window and the
       bound from the first response cycle), failing on the earlier checker
   * - L16
     - 32 queues of 64-byte frames keep a pick in every cycle, then
       ``rst_n`` is low for one to four cycles. ``cbtm_group_checker`` fires
       "group lookup does not answer three cycles after the pick" for a pick
       whose lookup the reset cleared, because the property looked only at
       ``rst_n`` three cycles back.
     - low
     - The property wants ``rst_n`` high in each of the three cycles after
       the pick.
     - ``group_short_resets`` (resets of one to four cycles zero to two
       cycles after a pick), failing on the earlier checker.
       ``group_short_resets_seeds`` passes on all ten seeds
   * - L17
     - With entries in the wheel, ``RELEASE_LEAD`` is written to random
       values up to 1,000,000 ticks every 100 to 800 cycles.
       ``cbtm_wheel_checker`` fires "released early" a few cycles after *R*
       is lowered: the scan stays at the point the old horizon took it, so an
       entry formed after the write whose slot lies behind that point is
       released at once, up to the old *R* less the new one early. No
       departure is nonconforming.
     - low
     - Moving the scan point back would break the lap positions of levels 1
       and 2 on the scan's timing path, so the RTL is kept and the
       specification states the transition ("Release lead and lookahead"):
       the bound is the largest ``now`` + *R* since reset. The wheel checker
       and the wheel bench check releases against it.
     - ``wheel_lead`` (328 writes of *R*, 168 of them lower), failing on
       the earlier checker
   * - L18
     - A 150 Gb/s group with 32 backlogged 3 Gb/s queues of 64-byte frames
       in class 0 and 32 in class 1 sends no class 1 packet. Class 0 asks
       for 96 Gb/s, and the projection of a class 1 head lies within *R*.
       Every entry of a busy group parks, so the class 0 list was never
       empty when a return pass read it, and stage 1 always took the highest
       unpaused class with a non-empty list. In the default build the group
       checker found the group within *R* with parked entries and no return
       pass for 1,088 cycles.
     - high
     - A start class per group. A pass serves the first non-empty unpaused
       class at or below it, or the highest one. A walk that ends with room
       left moves it to the next class, and one that ends without room sets
       it back to class 0 and asks again when a class above its own was
       waiting, so the timer is armed only from the highest waiting class.
       When every class of a group keeps parking, the classes take turns, and
       ``top_park_r2`` then meets its utilization but shows order errors
       (``doc/known_issues.rst``).
     - directed case "class share" of ``group`` (class 1 at 55.50 and
       59.66 Gb/s beside class 0 at 96 and 91.2 Gb/s), ``top_park_classes``
       (class 1 at 50.68 Gb/s, group 99.82 %). Both fail on the earlier
       RTL (class 1 at 0 Gb/s, and 0.68 Gb/s with the group at 64.66 %)
   * - L19
     - A 150 Gb/s group whose class 0 list is empty and within *R* while
       class 1 is parked (``top_group_class_share``, group 7). Admission
       sends every class 0 entry straight to its heap, so one such send is
       always in admission's output FIFO and the group never leaves
       ``admit_set``, which keeps it out of the return scan. Class 1 waits
       with its request set and no pass, and the group checker finds the
       group within *R* with parked entries and no return pass for 192
       cycles.
     - high
     - A registered hold per group, set when the group asks while in
       ``admit_set`` and cleared when its pass is taken, makes the group
       busy for admission, so its entries park, the FIFO drains and the
       take follows.
     - ``top_group_class_share`` runs without a checker error (it fired on
       the earlier RTL) and ``top_park_r2`` now passes (99.79 %, no model
       error)
   * - L20
     - A return pass of group 3 in the ``group`` bench (seed 1) sends two
       class 1 heads and ends without room, with *E_g* ahead of ``now``. It
       arms a timer set from the charges with the offset *E_p* − ``now``
       taken at stage 1, and the timer unit adds that offset to the ``now``
       of the arm, five cycles later. The group's projection is within *R*
       while the timer is not yet due, and its next pass comes 10 counted
       cycles after that against the bound of 9 of ``doc/interface.rst``
       ("Group parking"). ``top_park_s5`` (seed 191) shows the same wait for
       its group 3.
     - medium
     - Fixed, see L24.
     - ``group_charge_timer``, ``group``
   * - L21
     - The reduced build fails timing by -105.2 ps at 4 bits of the wire
       unit's ``pending`` (``25029d8``). The match of the next command's
       group with the presented one's selects the stamp's departure outcome
       and also feeds the bounce, whose cancel reaches the wire account.
       Since the run packet's terms joined the stamp (``e208cfc``), abc
       drives 385 loads of the match through 42 buffers, with the bounce at
       the end of the chain.
     - medium
     - The bounce and load decisions take a registered copy of the match,
       formed from the commands that move into the next and presented
       places. The compare drives only the stamp selects.
     - ``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f`` on ``a0c9b57``
       (wire unit +360.3 ps), ``cbtm_dispatch_checker`` (the copy agrees
       with the compare), ``dispatch`` and the top-level tests
   * - L22
     - The commit that enables a disabled group of 64 backlogged queues
       (``top_group_commit_traffic``, step 3) waits 81 cycles after its
       record. Every queue of the disabled group has an entry in its heap,
       and each is picked after the record and bounced at its load, one
       return per two cycles, while the in-flight count stays at eight or
       nine until the heaps hold none of them. The group sends nothing
       meanwhile and delivers 85.17 % across the commit.
     - high
     - Dispatch carries the lookup's ``rsp_pending`` on the return and on the
       departure update, and the limiter counts only picks looked up with
       no commit pending. A pick made while the commit waits always goes
       back and never writes the group state, so the switch no longer waits
       for it and no pick cuts the switch. The bound is stated from the
       record and the commands picked up to it.
     - ``top_group_commit_traffic`` (step 3 switched 13 cycles after its
       record, 101.55 % across it), ``group``, ``group_seeds``,
       ``dispatch``
   * - L23
     - ``RELEASE_LEAD`` is raised to 600,000 to 3,000,000 ticks and lowered
       to 200,000 or less a few cycles later, while entries wait in wheel
       levels 0 and 1. The scan bounds its onward jump by the limit less the
       registered target, and a lowered *R* leaves the limit below the
       target, so the unsigned difference wraps. The scan then jumps to the
       next occupied word, or a whole lap of 4,096 slots in every cycle while
       level 0 is empty, and level-1 slots cascade behind the point as late.
       In ``wheel_lead_spike`` a level-1 entry left with its *E* 26.2
       million ticks beyond the largest ``now`` + *R* since reset. The queue
       wheel and the group timer wheel share the scan.
     - high
     - The borrow of the difference, from the subtractor already there,
       allows no onward jump. A jump chosen in the cycle before the lowering
       still completes and ends at or before the horizon of that cycle.
     - ``wheel_lead_spike`` (on the earlier RTL the wheel checker stops its
       sparse phase at cycle 32,220, and the bench finds the same early
       releases), ``top_release_lead_spike`` (872 presentations judged,
       207 of them with *E* beyond ``now`` + *R*, none beyond the rule; not
       run on the earlier RTL)
   * - L24
     - A timer that a return pass sets from the charges lies 5 cycles after
       *E_p* (``group_charge_timer``), because the timer unit adds the
       offset, taken against the ``now`` of the pass's read, to the ``now``
       of the insert four or more cycles later (row L20).
     - medium
     - The pipeline carries the ``now`` of its read to the arm, and the
       timer unit adds the offset to it on the way out of its skid buffer.
       A departure arms with the ``now`` of its update.
     - ``group_charge_timer`` (fails on the earlier RTL, passes), ``group``,
       ``group_seeds``
   * - L25
     - A group that asks for a return pass while admission holds a charged
       send of it is held for admission, and the round-robin pointer passes
       it while the send drains. Once ready it waits for every requesting
       group above the pointer (``group_short_resets_seeds``, seed 9, group
       17, 192 cycles with the timer of L24 in place).
     - medium
     - A held group that the pointer passed is taken ahead of the round
       once it is ready, and its take does not move the pointer (row L30).
     - ``group_short_resets_seeds``, and the directed case "return take of
       a group held by admission" of ``group`` (``+phase=held_take``, seeds 1
       to 11). On the RTL the held group is taken in the cycle after its
       send leaves, behind no pass of another group. On a copy with the fix
       taken out it is taken behind 1 to 4 passes of other groups, and the
       case fails. In the full ``group`` run of seed 1 on that copy it is
       the only error (behind 1 pass). The group checker's return-pass bound
       does not fire there.
   * - L26
     - A group is taken again only once the heads of its last pass have
       left the return FIFO, so a pass that fills the FIFO while the port
       refuses is followed by the next one only after the port has taken
       all of its heads (``group``, seed 1, cycle 6,631, group 12, 10
       counted cycles against 9).
     - medium
     - The take waits only for a head of the group in stage 6, whose charge
       a read in the next cycle sees. Heads in the FIFO keep their order
       ahead of the next pass's heads, and admission still parks the group
       until they have left.
     - directed case "return pass behind the group's own heads" of
       ``group`` (``+phase=heads_waiting``, 7 heads in the return FIFO,
       longest wait 5 counted cycles). On the RTL before the fix it fails,
       group 13 waiting 45 cycles as counted by that RTL's group checker,
       against 9.
   * - L27
     - The rotating start class of the return walk costs an over-rate group
       of two classes part of its rate (``top_group_util_50g_classes``,
       95.6 % of a 50 Gb/s group), and puts the class row of the first
       stage behind admission's late send, so the full-size worst slack
       fell from -770.5 ps to -915.9 ps.
     - high
     - A group is taken again once its heads leave stage 6, and the take is
       made twice, with and without the group of admission's send, which
       only selects between the two results.
     - ``top_group_util_50g_classes`` (99.99 %), ``top_group_class_share``,
       ``top_park_classes``, ``make synth`` on ``e318909`` (+38.4 ps, no
       failing endpoint)
   * - L28
     - After a disabling commit a new entry of the group leaves the merge
       register straight for its heap while older entries of its list are
       still parked or on their way from the return side, so it can be
       presented ahead of them. ``top_group_commit_traffic`` showed it
       while the drain was slow and passes since the return take stopped
       waiting for the return FIFO, which only hides it.
     - high
     - A new entry of a disabled group waits in the merge register while
       its list has a parked entry, a head in return stage 6 or the return
       FIFO, or an op in the admission pipeline, and the return take serves
       the waiting group ahead of the round. A drain pass starts from class
       0 and its walk follows the live tail. Each drain element in stage 4
       takes a refresh of the next non-empty class, which follows the last
       head of the walk's list into stage 4 as a step, so the drain changes
       class without a pass gap. A wait on the whole group instead of the
       list left the link idle for about 21 cycles after the drain (98.95 %
       across the disabling step).
     - ``group_disable_drain`` (48 parked entries gone 69 cycles after the
       switch, no order error, against 217 order errors before),
       ``top_group_commit_traffic`` (99.17 % across the disabling step, as
       before), ``group``, ``group_seeds``
   * - L29
     - One 200 Gb/s group of 64 queues of 64-byte frames. Each return walk
       counts down the room of its first read and stops after 21 heads,
       although departures have retired charges meanwhile, and the group's
       next pass decides seven cycles later, so the link is 82.71 % busy. A
       150 Gb/s group stops after 13 heads in every 19 cycles (98.03 %).
     - high
     - A cycle that takes no pass while a walk step is in stage 4 reads the
       walk's group state again. The step that meets the refresh in stage 3
       takes its projection and tail, less the walk's own sends since, so
       the walk goes on while the group can send. The group checker and the
       proofs judge such a step on the refresh's read.
     - ``top_group_util_1x200g`` (100.0 %),
       ``top_group_util_1x150g_classes`` (99.99 %), ``make formal-group
       formal-group_return``
   * - L30
     - The take of L25 took every held group ahead of the round as soon as
       its admission send left, so its pass came right after that send.
       With 64 over-rate groups of 64-byte frames offered one per cycle,
       79 % of these passes found no room (1,389 of 1,752 in 20,000 cycles,
       against under 1 % of the other passes), and they took return
       pipeline slots from passes that send. The link fell to 93.17 %
       (``top_park_s3_burst64_small``) and 94.59 % with 512 groups
       (``top_park_s3_burst64``).
     - high
     - A held group goes ahead only when the pointer passed it while it was
       held, or when its last admission send was charged at most *R*. Other
       held groups keep their place in the round.
     - ``top_park_s3_burst64_small`` (98.39 %), ``top_park_s3_burst64``
       (99.95 %), ``top_park_s3`` (98.39 % against 96.93 %),
       ``top_group_util_4x50g_peak200`` (89.99 % as before, 87.54 % with
       the charge rule left out), and the ``held_take`` case of ``group``
   * - L31
     - A group comes within *R* with no request, timer or event that starts
       a return pass, and random top-level traffic waited up to 321 counted
       cycles against the bound of 9 plus 2 per pass of another group. A
       write that raises *R* asks for no pass, and a group whose charges
       exceeded the old *R* has no timer. A timer set from the charges is
       never moved earlier, so a departure, bounce or pause change that
       brings *E_p* forward without bringing it within *R* leaves the group
       to the late timer. A sending pass sets its timer from the charge
       stored at admission, which a commit can have made far larger than
       the charge in force.
     - high
     - A raise of *R* asks for a pass of every group with a parked entry in
       an unpaused class. A timer set from the charges is marked stale by a
       departure update, a bounce retire or a lower charge at stage 6 of its
       group, by a change of the pause mask, and by a park in a class above
       the one it was set for. Until it fires, admission treats the group as
       having no timer and a pass that wants a timer asks again.
     - ``group_lead_raise``, ``group_late_timer``,
       ``group_recharge_timer``, which fail on the RTL before the fix, and
       ``top_group_random_lead``, ``top_group_random_lead_wrap``
   * - L32
     - The full-size design misses timing by 1,113.7 ps at 1,370 endpoints
       of the group limiter (``4b5b9b8``). Admission decides its send late,
       from the return side's stage 6 flags, and a return pass subtracted
       that charge in ripple adders ahead of ``pass_slack_5``. The walk
       step tested the sum of both sends of the cycle for zero, and the step
       selects the parked list reads (-774.2 ps) and the return copy of
       *I_s* (-391.1 ps). With the paths through admission's send cut, the
       same netlist still misses by 351.3 ps, on the return send behind the
       buffer tree of ``send_6``.
     - high
     - Stage 4 forms the pass results with and without the charge of
       admission's send, whose group, class and charge come from flops, and
       the send only selects one. The step tests the two sends of the cycle
       apart. The return send is broadcast from a flop of its own beside
       ``send_6``. The decisions are unchanged.
     - ``group``, ``group_seeds`` (logs equal to those before the change),
       ``make formal-group formal-group_return``. ``make synth`` on
       ``74b6de2`` (before the return send's own flop): −593.0 ps at 711
       endpoints against −1,113.7 ps at 1,370, so the fix is not complete
   * - L33
     - 64 over-rate groups of 64-byte frames (``top_park_s3_burst64_small``,
       98.39 %). A group charge exceeds *R*, so no walk takes a second head
       and nearly every send needs a pass of its own. The take reserves a
       second place in the return FIFO in every cycle, so with stages 1 to 6
       full and one head in the FIFO it waits, and the side starts about six
       passes in seven. In the 15,000 cycles of the window 2,314 takes were
       refused this way with a group ready, 12,686 were made (98 % sent), no
       pass lost its slot to a walk step, and about 48 groups waited.
     - high
     - Not built. The take keeps a place for every element of the six-stage
       pipeline, so beside the 8-entry return FIFO one or two heads that
       lose the scheduler insert stop it. The forms below were tried on
       trial builds with the seeds of the make targets. Each gives
       ``top_park_s3``, ``top_park_s3_burst64`` and
       ``top_park_s3_burst64_small`` in that order, against 98.39 %, 99.95 %
       (297.38 Mpps) and 98.39 % on the RTL:

       - a second place only while a step could fill stage 3: 98.05 %,
         99.54 %, 100.00 %
       - that, and no place for a stage 5 pass without room: 99.13 %,
         99.37 % (295.53 Mpps), 100.00 %. In the 512-group form the take is
         refused in 7,381 cycles of the window with about 280 groups ready,
         in 7 of them with four or more heads waiting.
       - that, with a 16-entry return FIFO: 97.66 %, 100.00 %
         (297.62 Mpps), 100.00 % (297.60 Mpps). In ``top_park_s3`` both
         sides wait at the insert in about 60 % of the cycles, so the heads
         only wait longer (7.1 on average).
       - that, with a 10 or 12-entry return FIFO: 98.62 % or 98.27 %,
         100.00 % (297.62 Mpps), not run
       - that, with the returned heads, or the side whose take or merge was
         held, first at the insert: 87.69 % or 96.61 % in ``top_park_s3``

       No form meets all three or keeps every figure, so none is kept.
     - ``top_park_s3_burst64_small`` (in ``dv/known_failures.txt``)

Group limiter faults found by the directed cases
------------------------------------------------

Merging the charge forwarding, the return walk and the early admission lane
brought out the faults below. They were found by the group unit bench and
the top-level random tests, and each row names the case that shows it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A group timer armed from the projection (*E_p* − *R*, charges
       included) cannot move earlier, so a departure that retires a large
       charge of a group with burst room leaves the parked head waiting for
       that timer long after its group could send it within *R* (11,869
       cycles in the directed case).
     - high
     - The return side arms every timer at a time that no later departure
       can bring forward: at *E_g* while *E_g* lies beyond ``now`` + *R*, at
       *E_p* only while the charges are at most *R* (and every departure of
       the group then asks for a pass), and none while the charges exceed
       *R*, where only a departure or a bounce can open the group and each
       asks. Admission arms no timer and asks for a pass instead.
     - directed case "return after a burst" of ``group`` (18 cycles against
       a bound of 576), ``top_random_default`` (seed 53), ``group_seeds``
   * - D2
     - An entry parked just after a departure, on a projection read before
       it, leaves no return request when a timer is armed, and a parked head
       of a group whose *E_g* is behind ``now`` with only its own charge
       counted stays parked (``top_random_rejects``, seed 89, cycle 63,402).
     - high
     - A departure that would have asked is kept for eight cycles and asks
       when the group gets a parked entry, and bounce retires always ask.
     - ``top_random_rejects``, ``group_seeds``
   * - D3
     - While a tight timer (armed from the charges) is set, a departure that
       moves the projection earlier without bringing it within *R* leaves the
       heads up to *R* (32 cycles) late. Found by reasoning.
     - low
     - Not built. Listed in ``doc/known_issues.rst``.
     - none
   * - D4
     - The group checker's charge assertion fired in the first cycle after
       the init sweep (``top_r7_wheel_level1``, seed 79, group 511). In the
       sweep's last cycle admission read the sums of the merge register's
       group, which was the last group, cleared in that cycle, so the read
       returned the words from before the sweep. Nothing takes that read.
       The timer commits changed the simulator's power-up values, which
       moved the group read in that cycle from 196 (``23ef972``) to 511.
     - low
     - The checker judges only the sums of reads made after the sweep. The
       RTL is unchanged.
     - directed case "sweep read of the merge register's group" of
       ``group``, ``top_r7_wheel_level1``
   * - D5
     - A copy of dispatch that bounced every command whose *E_g* lay beyond
       the booked wire end, which the interface does not allow, stopped
       ``top_group_util_4x50g_peak50`` (seed 283) at 33,515 ns. Bounces came
       every second cycle, and each one that waited for the retire slot
       still held the merge, so new entries at the head of the route FIFO
       waited up to 14 cycles each. The claimed copy of queue 402 behind
       them arrived 34 cycles after its push, when the queue had departed
       and started a new early op. One claim later, a copy would have
       passed as a second entry of its queue.
     - high
     - Admission starts no early op for a queue whose claimed copy is
       still on its way, and that entry takes the merge behind the copy.
     - No test drives a late copy on the product, so only the claim
       assertions of ``cbtm_group_admit_checker`` guard it. ``group``,
       ``group_seeds``, ``make formal-group``, ``make formal-group_return``
       and the top-level group tests pass with their figures unchanged, and
       ``top_latency_group`` starts every early op (19 cycles).

Review of the run plan and the group limiter as landed
------------------------------------------------------

Rows R11 and R12 concern the run plan as it stood after the chain, ranking
and ring units landed. The plan in ``doc/architecture.rst`` ("Same-queue
runs (planned)") includes their fixes. The second link of R11 is built, and
R12 is built in the form of row W5.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11
     - A lone queue at 200 Gb/s with 64-byte frames needs 0.93 descriptors
       per cycle. A slot follows its list one link per read, and a read is
       answered two cycles after its handshake, so a run takes at most one
       descriptor per two cycles (about 107.5 Gb/s).
     - high
     - A second link RAM in the descriptor store holds the descriptor two
       places behind each one, written at enqueue from the queue's tail
       before last. A read returns both links with a valid bit each, and a
       slot keeps two reads in flight, so it reads one descriptor per cycle.
     - ``top_run_line_rate`` (rate within 0.01 % over 10,000 packets),
       failing until the run slots are built. The store side by
       ``desc_store``, ``desc_store_reduced`` and task ``second`` of
       ``make formal-desc_store``
   * - R12
     - Sixteen slots with 16-entry rings of 185 bits in flops come to about
       84,400 flops, 49,000 of them rings, while at most one slot is picked,
       one read answered and one slot departs per cycle.
     - medium
     - The ring bodies go into RAMs behind ``cbtm_ram_1r1w``, one of
       32 × 185 per block of two slots, written once per response and read
       once per cycle. Each slot keeps a window of six entries in flops,
       enough for a pick in every cycle with a refill three cycles after the
       pick. The chain step stays per slot because restarts of different
       slots overlap, and the restart operands come from one file of nine
       entries per block. About 57,000 flops remain.
     - slot flops and RAM bits from ``make synth-unit`` of the slot once
       built, entered in ``doc/synthesis.rst``

Review of the second link and ring RAM plan
-------------------------------------------

The plan change for R11 and R12 was reviewed by reading, with the
requirements, the specification and the plan as input. Each case was worked
by hand from the cycle numbers of the plan, and nothing was simulated. The
plan includes the fixes. W1 to W3 are built with the ring RAM of row W5,
W3 in another form, and W4 is not. W6 and W7 were found with the slots in
use in the top-level tests, and their fixes are built, as are those of the
later rows up to W14. Row W15 has no fix yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A slot picked in every cycle requests the refill of entry *e* two
       cycles before *e* is written, so the RAM returns the word of an
       earlier occupant in the cycle of *e*'s direct load. With one cycle
       without a pick the refill read meets *e*'s write, and the old word is
       loaded a cycle after the correct one. The pick of *e* then sends the
       wrong handle and releases with the wrong link, which joins lists.
     - high
     - A refill is read only for an entry written at least one cycle before
       the read. The word carries its ring index and is dropped when its
       entry was loaded directly since the read or has left the window. The
       direct load wins in a cycle with both.
     - ``run_ring``: the checker asserts that every valid window entry
       equals the last RAM write of its index, and the bench picks in every
       cycle in its line-rate phases (longest streak 10,001) and with random
       gaps elsewhere
   * - W2
     - A slot freed at a run end with two reads in flight is given to
       another queue in the next cycle. The old responses arrive for the
       slot number and are taken as the new run's, so the new queue
       dispatches another queue's descriptor and releases with its link.
     - high
     - A two-bit run number per slot, stepped at each allocation, goes out
       with each read (``read_run``), comes back in the response and waits
       with the record beside the multipliers. A response, ring write or
       window load of another run number is dropped.
     - store side by ``desc_store`` (the run number returned with every
       read). Slot side by ``run_ring``, which starts runs while writes of
       the last run are still beside the multipliers and requires that some
       are dropped. A slot is allocated only once its ring has no read in
       flight, so the case of two reads in flight at reallocation cannot
       arise
   * - W3
     - A run packet bounces while the refills of the three picks before it
       are still in flight. They arrive after the rewind emptied the window
       and are loaded as its head, so a later descriptor departs ahead of
       the bounced one and is popped twice.
     - medium
     - Each refill carries the slot's rewind count, and a word is loaded only
       when its count is the present one and its index is inside the
       window. As built, the word carries its full ring pointer instead and
       is placed by it, so a word read before a rewind lands on its own
       entry with that entry's contents.
     - random rewinds of ``run_ring`` with refills in flight. The directed
       bounce after picks in each of the three cycles before it is not
       written
   * - W4
     - Dispatch with 16 slots in one layout block: about 50,000 flops and a
       select cell for each of the 17,760 window bits already pass 60,000
       cells, and the 256 × 185 ring RAM has no ASAP7 macro shape.
     - medium
     - Eight layout blocks of two slots (``cbtm_run_block``), about 42,000
       cells each by estimate, placed as macros in the dispatch run. Each
       block's ring RAM of 32 × 185 is built from five 32 × 46 register
       files through the RAM wrapper (the wrapper change of H3).
     - not yet covered (planned: cells per layout block in ``make synth
       SYNTH_FILELIST=rtl/cbtm_reduced.f`` once the slots are built)
   * - W5
     - With the ring bodies still in flops, the 16 slots held about 84,400
       flops (R12), and neither the reviewed RAMs per block of two slots
       nor the window was built.
     - medium
     - One RAM of 256 × 185 for the 16 ring bodies in ``cbtm_run_reads``,
       written once per read response with the products and read once per
       cycle for window refills, the slot picked in the last cycle first.
       Each slot keeps a window of eight entries in flops (row W11). Direct loads and
       refill words reach the slots from registers, so blocks of two slots
       remain possible with the RAM in the remainder. No ASAP7 macro has the
       RAM's shape (``doc/known_issues.rst``).
     - ``run_ring`` (window, refills and writes against the model), the
       runs-on top-level tests of ``doc/known_issues.rst``, the slot flops
       of ``make stat-unit UNIT=cbtm_run_slots
       STAT_FILELIST=rtl/cbtm_runs.f`` and the mapped unit of ``make
       synth-unit UNIT=cbtm_run_slots UNIT_FILELIST=rtl/cbtm_runs.f`` (63,742
       flops, 96,256 RAM bits, ``doc/synthesis.rst``, "Run slot flops")
   * - W6
     - With the slots in use, a 100 Gb/s queue of 64-byte frames beside
       1,000 backlogged 100 Mb/s queues of its class (``top_rate_s2``). Its
       slot finds no descriptor read, because every heap pick pops and a read
       waits in a cycle with a pop, so the slot idles for 16 cycles and
       stops with nothing outstanding. Its run-end op waits for a cycle
       without a handshake, which the full wire does not give for up to 75
       cycles, and the queue has no entry meanwhile, so heap roots with later
       due dates are presented (four EDD errors of the model).
     - high
     - A ring with fewer than eight unpicked entries marks its read urgent
       (``read_urgent``), and the read arbiter serves urgent rings first. An
       urgent read that waited for a head pop is taken by the descriptor
       store in the next cycle, and the head pop waits for that cycle. A
       starved slot therefore reads in every second cycle until it holds
       eight entries. Holding presentation while a run-end op waits, tried
       first, took ``top_r8_one_class`` with the slots in use from 297.63 to
       190.24 Mpps and was taken out. The wait of the run-end op is row W7.
     - ``desc_store`` (head pops in every cycle beside urgent reads of
       another queue: every urgent read taken in the cycle after it
       waited, and a read without the mark held until the pops stop), which
       fails on the RTL before the fix at the checker's bound of one cycle
       of wait. Runs-on figures of ``top_rate_s2`` in
       ``doc/known_issues.rst``
   * - W7
     - The case of W6 with the read fixed. A slot that stops with nothing
       picked sends a run-end op, which took only a cycle without a
       handshake. A full wire gave none for up to 75 cycles, the queue had
       no entry meanwhile, and no run could start while the op waited.
     - high
     - A hold of four feedbacks in dispatch between the handshake and the
       feedback port. The run-end op goes out in the cycle after it is
       offered, and a departure or op that finds the port taken waits in
       the hold in arrival order. The hold drains in cycles without a
       departure and grows only when a run-end op meets a departure, so a
       run-end op waits only while four are held. Each held op delays the
       departure feedbacks behind it by one cycle.
     - runs-on figures of ``top_rate_s2`` and ``top_r8_one_class`` in
       ``doc/known_issues.rst``. No unit bench drives the run slots together
       with dispatch, so no unit case covers the hold
   * - W8
     - The fix of W6 with the slots in use (``top_park_classes``,
       ``top_rate_s2``). The store refused a head pop in the cycle after an
       urgent read waited, but dispatch forms its pop request afresh in
       every cycle from the heap root, the best slot and its pick gates, so
       the refused request changed or dropped and the pop checker stopped
       the test. By the valid and ready rule of the port the client was at
       fault.
     - high
     - The store flags the cycle that it gives to the urgent read one cycle
       ahead from a flop (``head_stall``), and dispatch offers no head pop
       in it. ``req_ready`` is ``sys_ready`` again, so an offered request is
       always taken, and the store's checker asserts both rules.
     - ``dispatch`` (a stand-in store that flags about one cycle in four and
       refuses a head pop offered in it, with gaps in the picks and
       backpressure), which stops on the pop checker ("valid dropped before
       ready") with dispatch before the fix. ``desc_store`` (urgent reads
       beside head pops) and the runs-on ``top_park_classes`` and
       ``top_rate_s2`` of ``doc/known_issues.rst``
   * - W9
     - A lone run of 64-byte frames with the slots in use
       (``top_run_line_rate``, 101.36 Mpps). Its packets depart after their
       exact *E*, which marks a chain restart at nearly every departure. The
       restart waited until no picked packet of the slot was undeparted,
       which never happens while the slot is picked in most cycles, so the
       slot stopped after 16 picks with the mark, and the queue took the
       normal-path turnaround before its next run.
     - high
     - A restart steps the undeparted picks again from a restart file of
       the products of the slot's last eight picks, and waits only while
       more than eight are undeparted. The step of a packet picked before it
       is not floored at ``now``, because the packet can depart before that
       ``now``. The rate target is still missed, because restarts that
       follow each other leave the head without a key
       (``doc/known_issues.rst``).
     - runs-on ``top_run_line_rate`` (174.57 Mpps with the fix of W11, no
       model error) and the other runs-on figures of
       ``doc/known_issues.rst``. No unit bench drives the slot, and the
       ``run_chain`` bench steps with the floor only
   * - W10
     - A slot whose issue pointer has moved more than half the ring pointer
       range past its last restart edge, which happens after 16 entries
       keyed without a restart. The signed compare then reads a restart in
       progress, so the slot can never restart again in that run.
     - medium
     - The edge follows the issue pointer outside a restart.
     - runs-on ``top_run_line_rate``, where the flag was seen stuck in a
       trace of a copy with debug prints. No test isolates it
   * - W11
     - A lone run of 64-byte frames at 200 Gb/s with the slots in use
       (``top_run_line_rate``). A step issued in cycle *t* gives a key at
       *t* + 4 that is picked at *t* + 6, and the pick frees the key's
       place for an issue at *t* + 7, so four keys carry at most four picks
       in seven cycles (0.57 per cycle) against the 0.93 of the line rate. A
       restart also dropped the keys of the steps made before it. The
       dispatch empties, packets depart after their *E*, and every such
       departure marks a new restart.
     - high
     - Six keys (``RUN_KEYS``), with this cycle's pick counted at the issue,
       carry a pick in every cycle. The window holds eight entries, so the
       look-up of the sixth key finds window entry 5 while the refills of
       the last two picks are on their way. A restart keeps the keys of the
       two steps made before it. A slot stops after 14 picks with a restart
       marked, in place of 16, so every key still starts from a state no
       more than 31 packets back. The rate target is still missed (W9).
     - runs-on ``top_run_line_rate`` (111.99 Mpps before, 174.57 Mpps
       after, no model error), ``top_r1_rate`` and ``top_rate_fast_short``
       (``doc/known_issues.rst``), and ``run_ring`` with the window of eight
   * - W12
     - A lone run of 64-byte frames at 200 Gb/s with the slots in use
       (``top_run_line_rate``, 174.57 Mpps). A restart comes with five picked
       packets undeparted. The held keys are picked at one per cycle while
       the one chain steps the picked packets again at one per cycle, so the
       first new key is picked 15 cycles after the restart, the wire idles,
       and later packets depart after their *E* and mark the next restart.
     - high
     - Outside a restart the chain takes no floor at ``now``, so a departure
       *δ* after its exact *E*, of a packet whose step restarted the bucket,
       leaves the chain exactly *δ* low in *S* and *E*. An ungrouped slot
       then adds *δ* to the chain (through the operands of the step two
       cycles later, or to the held registers) and to its keys a cycle after,
       and no step is dropped or repeated. Other cases restart as before. The
       plan was reviewed by reading. Its findings were a key shift register
       that two shifts two cycles apart would overwrite (built as a delay
       line of one stage per cycle, so it does not arise), a keep flag that
       must be a strict compare (built strict), and a floor at ``now`` left in
       the shifted steps (built without it outside a restart, and a shift is
       refused over a floored step).
     - runs-on ``top_run_line_rate`` (297.62 Mpps, 0.0000 %, no model error),
       ``run_chain`` (shifts two cycles apart and alone, restart loads that
       keep τ, steps with and without the floor) and ``run_keys`` (shifts)
   * - W13
     - Runs-on ``top_park_classes`` (seed 199). Every class-0 pick starts a
       run whose key loses to the other class-0 roots. Each new slot marks its
       read urgent until it holds eight entries, so head pops take only every
       second cycle, the link is 46 % idle and class 1 gets one packet per
       queue every 1,152 cycles (group share 0.7168).
     - high
     - A short ring marks its read urgent only while its head key beats the
       scheduler's root (class, then due date, registered one cycle ahead).
       A slot that loses the pick reads in cycles without a head pop. Keeping
       the mark also for a run that has made a pick was tried and not kept
       (fourteen 14 Gb/s queues of ``top_run_slots`` −35.3 % against
       −25.9 %).
     - runs-on ``top_park_classes`` (group share 1.0000, passes). The same
       cause is likely behind the runs-on ``top_park_r2`` and
       ``top_r8_one_class`` figures, which were not run on the fix
   * - W14
     - Runs-on ``top_run_slots`` (seed 347). Queues whose packets are just
       under 16 cycles apart (fourteen 14 Gb/s queues of class 0, four
       15 Gb/s queues of class 3, each with a burst of one frame) are picked
       as soon as the next key comes within *R*, one interval after the last
       pick. A pick that waits 0.64 or 1.7 cycles behind other picks passes
       the 16 cycles without a pick, and the run ends. The next packet then
       goes through the run-end op, the queue state table and the heap and
       is presented about 22 cycles after its *E* (queue 56, cycles 200,018
       to 200,059), and the lag beyond τ is lost (−25.92 %, −17.90 % and
       −19.15 %). Restarts were not the cause: keeping the chain at a late
       departure whose exact step kept the bucket point halved the restarts
       and left the 14 Gb/s queues at −25 % (class 3 −21 %), and was not
       kept.
     - high
     - The idle count does not count cycles in which the head key is valid
       and not within *R*, and the run end rule of ``doc/interface.rst``
       says so. The close test keeps such a key ready within 16 cycles of
       the pick, so a run ends at most about 31 cycles after its last pick,
       and one slot is no longer always free (``doc/architecture.rst``,
       "Throughput").
     - runs-on ``top_run_slots`` (every queue within 0.0013 % over
       10,000 packets, except the paused phase's 1 Gb/s queue at
       +0.010001 %, the reading of a conforming queue after a lag),
       ``top_run_line_rate`` and ``top_park_classes`` (pass), and
       ``top_run_idle``, ``top_run_pause``, ``top_run_group``,
       ``top_run_burst``, ``top_run_due_date``, ``top_r8_one_class`` and
       ``top_park_r2`` (within half a point of their figures before)
   * - W15
     - Runs-on ``top_rate_s2`` (seed 199, cycles 84,800 to 129,400). The
       slot of the 100 Gb/s queue is active in 41,894 cycles, offers in
       23,013 and is picked 9,838 times (−51.77 %). It has no head key in
       15,343 of its cycles and a key without its descriptor in 3,538,
       although two or more of the queue's descriptors wait in the store in
       all but seven cycles (6.47 on average). With one key the next key is
       offered from the cycle after the pick and ranked a cycle later, so
       the slot is picked at most every second cycle. Of the other lost
       cycles, 10,798 have neither a root nor an offer, and 2,838 hold a
       heap pick for ``head_stall``.
     - high
     - None yet. Keeping the urgent mark of a slot's last key while it has
       no key was tried. Urgent reads rose from 10,661 to 15,127 cycles,
       but the slot still took 12,836 reads (12,942 before), ``head_stall``
       held 3,575 heap picks and the queue fell to −53.17 %, so it was not
       kept. The reads follow the picks, about 1.3 per pick, which points
       at what the ring knows to be behind its last read rather than at the
       read port. That is not traced yet.
     - runs-on ``top_rate_s2`` (``doc/known_issues.rst``)

Review of the plan for groups at the link rate
----------------------------------------------

The plan in ``doc/architecture.rst`` ("Groups at the link rate (planned)")
was reviewed by reading, with the requirements, the specification and the
plan as input. Each case was worked by hand, and nothing was simulated. The
plan includes the fixes. Only G1 is fixed, in another form than planned.
Row G6 comes from a trace of the failing test instead of a reading, and
rows G7 to G11 from a review of the proposal of G6 by reading.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - A class 1 walk of a group with charges of 21,504 tests the room of
       its third head at stage 4 in cycle *t* + 1, while admission sends a
       class 0 entry of the same group in that cycle. With the admission
       send registered, the third head goes out with *E_p* − ``now`` =
       172,032 against *R* = 160,000.
     - major
     - Built without walk room. An admission entry parks while a return
       element of its group in stage 5 counts its class, and a step is in
       stage 4 only while the element ahead of it is in stage 5. A pass
       counts the admission sends of its stages 3 and 4 and starts no step
       in a cycle with one.
     - the group checker's send check in ``top_group_util_4x50g_peak200``
       and ``top_park_r2``, and the ``proj`` task of
       ``make formal-group_return``
   * - G2
     - A pass held beside stage 3 behind a 1,000-head drain walk of another
       group waits about 1,000 cycles. Its group's commit then either misses
       the 32-cycle bound or switches under a pass that read the old
       contract, and admission sends and resumes made meanwhile are missing
       from the held read.
     - major
     - A held pass goes back to the request set when its group gets a
       commit pending, the pause mask changes or a wait of a few cycles
       ends, and it adds the counted admission sends of each cycle.
     - not yet covered (planned: a ``group`` case with a drain walk beside
       a held pass and a commit)
   * - G3
     - A head recharged at stage 6 after a commit from *I_s* 64 to 256 is
       counted by a same-cycle admission decision at its stored charge of
       5,376 instead of 21,504, so the admitted entry can be sent beyond *R*.
     - minor
     - Stage 5 flags a head whose stored generation differs from its
       group's, and admission parks on a flagged same-cycle send.
     - not yet covered (planned: a ``group`` case with a commit during a
       walk and an admission of a lower class)
   * - G4
     - A command of class 0 whose group is eligible one frame later is
       passed at the load by a 9,216-byte command of class 7 picked after
       it, which delays it by 117 cycles behind a lower class.
     - major
     - A later command passes only when it ends on the wire by the floor of
       the oldest command, so no command leaves later than in pick order.
     - not yet covered (planned: the model's order check with the passing
       rule, ``top_group_util_4x50g_peak50``)
   * - G5
     - Start times registered a cycle ahead are stale for the group that
       loads and departs in the cycle before, so a second command of that
       group ties with another group's at ``now`` and is taken, overlapping
       its predecessor on the wire or waiting 3.2 cycles. Making the starts
       current puts about 3.05 ns in series.
     - blocking
     - Register only each candidate's floor, keep a command whose group
       departed in the last two cycles in its pick-order place, and form the
       stamp and the bounce check from current values for the chosen
       command alone.
     - not yet covered (planned: ``dispatch`` cases with back-to-back
       departures of one group among the four candidates)
   * - G6
     - Four 50 Gb/s groups with *I_s* = *I_p* and 64-byte frames
       (``top_group_util_4x50g_peak50``, seed 283, traced, not found by
       reading). A return walk inserts two or three heads of one group in
       consecutive cycles, they are presented back to back, and each leaves
       a three-frame gap. The wire runs 35 to 47 cycles ahead, every *E_g*
       lies beyond *R*, admission sends one head per group at a time, and
       the link is 39.40 % busy.
     - blocking
     - Proposed: dispatch holds up to four commands whose group floor lies
       beyond the booked wire end, and a later command of another group
       passes a held one only when it ends on the wire by that floor. A copy
       without the last condition reached 78.04 %, and one with it and
       eight held commands outside the pick limit 84.84 %. Neither is kept
       (see ``doc/known_issues.rst``), and the choice logic has not been
       through synthesis.
     - not yet covered (``top_group_util_4x50g_peak50`` fails and stays in
       ``dv/known_failures.txt``)
   * - G7
     - Review of the G6 proposal. *X* (class 0, 64 bytes, *E_g* 25,000
       ticks ahead) is held, and a later 9,216-byte command of class 7 of a
       disabled group passes it. *X* then leaves 601,104 ticks after its
       floor and counts as late, which pick order would not have done.
     - high
     - The proposal keeps the condition of G4: a later command passes a held
       one only when it ends on the wire by the held command's floor. The
       78.04 % copy did not have it.
     - not built
   * - G8
     - Review of the G6 proposal. A departure of the group after the pick
       raises *E_g* by 118,220,800 ticks (a 9,216-byte frame under a 1 Gb/s
       group peak). The held command gets no lookahead check, waits about
       23,600 cycles, and holds the younger held commands of other groups
       behind it in pick order.
     - high
     - Every held command is checked against Λ in every cycle and bounced
       beyond it, and only commands of one group keep pick order in the
       hold, so a held command waits at most about Λ.
     - not built
   * - G9
     - Review of the G6 proposal. The presented and the loaded command share
       a 10 Gb/s group, and the loaded command's floor leaves out the
       presented one's departure, so a passing command is stamped 112,896
       ticks while the held floor is 20,000 ticks ahead.
     - medium
     - The next stage's floor includes the pending departure of the
       presented command of its group.
     - not built
   * - G10
     - Review of the G6 proposal. The pass rule uses ``now`` of the choice
       cycle and the floor of the loaded command, which the ports do not
       show. Under a TREADY stall a legal pass and a faulty one give the same
       trace, so the model would have to accept every pass.
     - medium
     - The specification states the exception at *Y*'s presentation: *X*'s
       floor at or above the stamp of *Y* plus its wire time.
     - not built
   * - G11
     - Review of the G6 proposal. Only the oldest held command is tested for
       a pause. A held command of a paused class behind a slower one stays
       held past the cutoff and is presented after the pause ahead of a
       later pick of its class with an earlier due date (an EDD error).
     - medium
     - Every held command of a paused class is sent back at the cutoff.
     - not built
