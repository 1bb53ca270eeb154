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
       feedback loop between two of its packets, because same-queue runs are
       not built, so it delivers a small share of its rate. The 63, 20 and
       4 Gb/s cases meet the target.
   * - ``dispatch-window-edge``
     - A wire end exactly 2^43 ticks ahead of the next cycle's ``now`` counts
       as behind by the window rule. The wire unit takes it as ``now``, but
       the stamp unit keeps its own copy of the wire end and counts it down
       into the window, so the frame right behind it is stamped behind
       ``now``. The edge cannot be reached in the full design, where eligible
       times stay within the largest debt limit (2^42.8 ticks) of ``now``.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Figure
     - Target
     - Best measured
     - Measured by
   * - Rate accuracy of a lone backlogged 100 Gb/s queue of 64-byte frames
     - within 0.01 %
     - capped by the turnaround (no same-queue run)
     - ``make test-top_r1_rate``
   * - Cells per unit of the reduced build, for the layout flow
     - under 60,000
     - scheduler 423,578 (each of its four class heaps 105,347)
     - ``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f``
   * - Line and branch coverage
     - 90 %
     - not measured
     - none yet
   * - Run time of ``make test``
     - about 10 minutes
     - above it: the 8,192-queue default-build tests take 1.5 to 2.5 minutes
       each and ``top_slow_wheel_wrap`` about 5 minutes
     - ``make test``

Not built yet
-------------

- Group parking: parked lists per group and class, group timers on a wheel
  of their own, the return of parked heads, the load-time group check with
  its bounce, ``GROUP_STATUS`` and group commits that never wait for TREADY.
  The plan is in ``doc/architecture.rst`` and has been reviewed once (rows P1
  to P4 of ``doc/design_review.rst``). Today every entry passes the group
  limiter straight to its class heap, and group conformance holds by the
  stamp floor alone. A pick of a group that is far from eligible is therefore
  presented with a stamp far in the future and idles the link until then
  (second review, case S1), and a second group commit while TREADY is held
  low stalls the AXI4-Lite port.
- Same-queue runs and the run registers. A queue goes around the whole
  feedback loop between two of its packets, so a lone fast queue of small
  frames is capped by the 16-cycle turnaround (design review R2, second
  review S2).
- A commit never shortens the wait of an entry that is already formed. The
  specification bounds that wait by 2 *L*, which is about 9.8 s at 1 Mb/s.
- Coverage measurement (``make coverage``) with the 90 % line and branch
  target. The top-level testbench writes functional coverage with
  ``--coverage-user``, but no line or branch figure has been taken.
- ``make pnr`` and the gate-level check from X in Icarus. The dispatch
  command RAM (8 x 533) and the route FIFO banks of the queue state table
  (12 x 251) have no matching ASAP7 macro shape yet.

Weaknesses
----------

Design
~~~~~~

- A counter read or clear waits for a cycle without events on its RAM. Under
  back-to-back departures it can stall the AXI4-Lite port for about
  (Λ + 5,752) / 376 + 8 cycles, about 660 at the reset Λ and far more at the
  largest Λ, because the 0.93 departures per cycle are only a long-run bound.
- The 64-cycle ordering rule of the counters holds for late departures only
  while the queue state table reports a late departure within 65 cycles of
  its dispatch handshake. It takes 11 cycles when nothing waits, but the
  feedback FIFO allows longer and nothing bounds it.
- A counter clear does not cut the three counters at one common point,
  because drops and late events reach the counters later than departures, so
  the specification states the clear rule per counter.
- A good descriptor can wait a cycle when three drops wait in the drop FIFO
  behind a register access to the drop counters.
- While a held scheduler entry has to make way and inserts keep arriving in
  its class, the scheduler's insert port can drop every other cycle (0.75
  entries per cycle in the worst case of ``make test-sched_reduced``).
- Heap levels 1 to 4 stay in flops (7,260 bits per class in the default
  build) although only the root needs registers for timing.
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
- While a class is paused, the descriptors of its returned picks stay popped
  and count toward neither the depth nor the shared limit. A burst of
  returned picks takes the group merge ahead of the direct and wheel inputs
  for up to about nine cycles per pause.
- A packet that is already linked behind the previous packet of its queue at
  that packet's pop takes no arrival terms, so the specification leaves open
  which rule applies to a packet enqueued between the pick and the
  presentation of its predecessor.

Verification
~~~~~~~~~~~~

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
- ``COUNTER_BYTES_HI`` is checked at the top level only to read 0 and to keep
  its captured value, because no run reaches 2^32 bytes. The counter wrap
  and high-word tests in ``dv/regs`` set counter words through a testbench
  write into the RAM model.
- A burst after a long idle (134 s to refill at 1 Mb/s) and a 1 Mb/s
  jumbo-frame queue at its full contract (23.6 million cycles per packet)
  are not simulated at the top level. ``top_commit_waiting`` uses a 64-byte
  waiting packet.
- ``wheel`` never has a commit land in a word that a jump skips. Only
  ``wheel_coarse`` covers that case. ``wheel_groups`` runs only the default
  test phases with 512 nodes.
- The collision measurement of the queue state table runs only with the
  stand-in calculator, and its full-bucket case only with the real one
  (``qstate_calc``).
- The dispatch test's stand-in scheduler offers entries in script order, so
  priority between classes and due-date order are not checked there.
- Descriptor store proofs are bounded at 13 cycles and never reach the wrap
  of the free-list RAM. The wheel and queue state table have no formal proof.
- Verilator inlines every testbench task into one coroutine, so each
  top-level build takes 5 to 8 minutes.

Timing
~~~~~~

- The timing figures of ``doc/synthesis.rst`` come from ``make synth``
  without placement, wire load or clock tree. Paths that start at a RAM
  read port are optimistic, because the macro stand-in has one
  clock-to-output figure for every shape.
- The unit table of ``make synth`` reports the slack of the class heaps only
  under ``sched``, and starts parts in order of file size, which does not
  track synthesis time.
