# Camelback-TM

Camelback-TM is a synthesizable SystemVerilog egress traffic shaper and
scheduler for a 200 Gb/s port: 8,192 transmit queues in 512 tenant groups, one
320 MHz clock, with ASAP7 as the reference flow. Every queue and every group
has a dual-rate GCRA contract (sustained rate with burst tolerance, plus
peak). Departures are stamped at the wire and fed back into the next
eligibility, so the stamped departure times conform to every contract.

```
               +-------------+   act    +-------------+   op/res   +-----------+
 s_axis_enq -->| descriptor  |--------->| queue state |<---------->| calculator|
 m_axis_rej <--|    store    |          |    table    |            | (2 lanes) |
               +-------------+          +-------------+            +-----------+
                 ^       pop               ^  feedback   | entry (late)   | entry (due)
                 |                          |            v                v
               +-------------+          +--------+   +---------+    +-----------+
 m_axis_disp <-|  dispatch   |<---------| sched  |<--|  group  |<---|  timing   |
 dep_*       <-|  (stamps)   |  picked  | (heaps)|   | limiter |    |   wheel   |
               +-------------+          +--------+   +---------+    +-----------+
                 |  wire gate                ^ pause masks
               +-------------+               |
 pfc_pause --->| wire-time   |---------------+       s_axil <--> register block --> irq
 global_stop ->| and pause   |  now
               +-------------+
```

## Documents

- `doc/interface.rst`: ports, stream layouts, registers, time base and
  recurrences, ordering rules. This is the specification.
- `doc/architecture.rst`: the design as built, and the reviewed plan for
  same-queue runs.
- `doc/test_plan.rst`: every test, what it covers and what stays unchecked.
- `doc/formal.rst` and `doc/mutants.rst`: the proofs and the mutant table.
- `doc/design_review.rst`: review findings, fixes and the tests that cover them.
- `doc/known_issues.rst`: failing tests, missed targets and features not built.
- `doc/synthesis.rst`: the synthesis and timing flow and its results.
- `sw/cbtm_regs.h`: register offsets and fields for software.

## Building and testing

The project uses Verilator 5.052, slang, Yosys with `read_slang`, gcc and GNU
make, and SymbiYosys for the proofs. The test command is

```
make ci
```

which starts the longest test (`top_rate_slow_jumbo`) in the background
with its build, runs `make lint` and `make elab` side by side, then the
simulator builds of the tests, then `make test`, `make formal` and `make mutants`, with
as many jobs as `nproc` gives. The mutants run beside the tests at a lower
priority. With four cores or more the proofs run beside them too, and with
fewer they run alone before the builds. Every Verilator C++ compile goes
through ccache, with its cache in `build/ccache`, so a mutant row compiles
only what its fault changed. `.ci/run` installs what is missing and calls it.
While working, `make lint elab test` runs the faster checks. The CI run time
and how the tests are scheduled are described in `doc/test_plan.rst`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on the default and reduced builds, with and without the bound checkers |
| `make elab` | Yosys reads the whole design and fails on latches, combinational loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test; known failures are listed in `dv/known_failures.txt` |
| `make test-runs-NAME` | the top-level test NAME on a build with the run slots in use, in `build/runs` (outside `make test` and CI) |
| `make formal` | SymbiYosys proofs of the FIFO, skid buffer, descriptor store and group charge banks, and bounded checks of the timing wheel and the group limiter (`doc/formal.rst`) |
| `make mutants` | the drawn RTL mutants (33 rows, deliberate test faults), each on a copy, against the unit test named in its row (`doc/mutants.rst`) |
| `make synth` | Yosys synthesis on ASAP7, one process per unit and per layout sub-block, OpenSTA timing at 320 MHz and the cells and slack of every layout block (outside CI) |
| `make synth-unit UNIT=name` | one unit of `rtl/cbtm_units.f` synthesized and timed alone, with flop-driven inputs (outside CI) |
| `make coverage` | line and branch coverage of the RTL over the reduced top-level tests and the unit tests, about 35 minutes (outside CI) |

File lists: `rtl/cbtm.f` (default build), `rtl/cbtm_reduced.f` (256 queues,
64 groups, 4 classes, 4,096 descriptors, 2,048 wheel slots per level),
`rtl/cbtm_chk.f` (bound checkers), `rtl/cbtm_runs.f` (the reduced build
with the run slots in use), `rtl/cbtm_units.f` and `rtl/cbtm_units_chk.f`
(the run units, also linted, elaborated, tested and synthesized through
their own tops).

The reduced build is the one laid out. It is laid out unit by unit, and a
unit over 60,000 cells as its sub-blocks (each class heap, the group timer
wheel, the group limiter's admission, return, parked list and commit blocks)
and its remainder, from one configuration and SDC
(`doc/architecture.rst`, "Layout blocks of the reduced build").

## Features that work today

- Enqueue with every reject reason on the reject stream, per-queue and shared
  depth limits, 65,536 descriptors in per-queue linked lists, one enqueue and
  one pop per cycle. A descriptor counts toward the limits from its enqueue
  to its departure, also while its pick waits after a pause or a bounce.
- Dual-rate GCRA contracts per queue and per group, with the recurrences in
  modular 48-bit time at 1/64 byte-time and 16 fraction bits, actual-departure
  feedback, the stored-time eligible flag and lateness reporting. A full
  bucket is kept as a flag, so a 16 MiB burst tolerance holds whole at every
  rate from 1 Mb/s, from reset, after idle and across the wrap of the time
  base.
- An arrival time taken 19 cycles after the enqueue handshake, the block's
  unobstructed latency to presentation, so the pipeline does not count
  against timeliness.
- Shadow configuration with commits: an idle queue's commit applies at once,
  a busy queue's at the processing of its packet in flight, with the debt
  clamp and the contract generation in TUSER. A group commit is recorded in
  the cycle before its write response, shows as pending in `GROUP_STATUS` and applies once the
  commands of the group picked before the record have left dispatch, so the
  AXI4-Lite port never waits for TREADY and the group's later traffic never
  delays it.
- A three-level timing wheel with an in-order cascade and a release lead.
- Earliest-due-date heaps per class with FIFO ties under strict priority, one
  insert and one extract per cycle, with paused classes skipped.
- Stamped dispatch commands with a registered departure report, the
  lookahead gate, pause per class and global stop, and group conformance by
  the stamp floor. A pick whose class is paused before its command is
  presented goes back to its heap with its popped descriptor, and the other
  classes keep going.
- Group parking: an entry of a group that cannot send it within the release
  lead waits in a parked list per group and class, with its due date and tie
  order, and comes back through a group-timer wheel of its own or a return
  request. A projection of the group's eligible time counts the charges of
  the group's entries sent toward the heaps and not yet departed, paused and
  lower classes left out. A
  command whose group is far from eligible, or has a commit pending, is not
  presented but bounced back to the head of its parked list with its popped
  descriptor.
- Per-queue counters of conforming wire bytes (64-bit), drops and late
  departures in RAM, read as consistent 64-bit values and cleared by a write.
  Register accesses read a second copy of each counter RAM, so a read or
  clear is answered within 16 cycles whatever the traffic.
- AXI4-Lite registers with SLVERR checks and a level interrupt.

Not built yet: same-queue runs in the shipped builds, so a lone queue whose
packet interval is shorter than the 16-cycle turnaround misses its rate. The
run slot control is wired through dispatch to the top level, with the ring
bodies in one RAM, but the shipped builds keep the slot count at zero because
the slots do not yet reach the rate targets and `top_park_r2` draws a model
error with them in use (`make test-runs-NAME` runs a top-level test with
the slots in use). The full list of open items, including the parking
throughput cases that miss their targets, is in `doc/known_issues.rst`.

## Measured results

Figures from the default build unless a test name says otherwise. Targets
are the requirements' figures.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Enqueue handshake to TVALID, idle eligible queue | 20 cycles or fewer | 19 cycles | `make test-top_latency` |
| Enqueue handshake to TVALID, 1 to 11 cycles after the queue's commit response | 20 cycles or fewer | 19 cycles | `make test-top_commit_latency` |
| Enqueue handshake to TVALID, idle eligible queue of an enabled group | 20 cycles or fewer | 19 cycles in all 1,189 samples under traffic and all 60 samples sent alone | `make test-top_latency_group` |
| Counter read or clear, 64-byte frames at full load, largest lookahead | 16 cycles (specification's bound) | 7 cycles over 1,525 accesses | `make test-top_counter_load` |
| Throughput, 64-byte frames, 8,192 backlogged queues in one class | 297.6 Mpps | 297.63 Mpps | `make test-top_r8_one_class` |
| Throughput, every packet finding its queue empty | 297.6 Mpps | 297.62 Mpps | `make test-top_r6_empty` |
| Link utilization, rates summing past the link rate, mixed lengths | 99.5 % | 100.0 % | `make test-top_utilization` |
| Link utilization, 1,024 queues through wheel level 1 | 99.5 % | 100.0 % | `make test-top_r7_wheel_level1` |
| Rate error, lone queue at 63, 20 and 4 Gb/s | 0.01 % | 0.0003 % or less | `make test-top_r1_rate` |
| Rate error, lone queue, 1,500 and 9,216-byte frames at 200, 100 and 50 Gb/s | 0.01 % | 0.000000 % (312 to 10,000 packets per case) | `make test-top_rate_fast_long` |
| Rate error, lone queue at 10 and 1 Gb/s, 64 to 9,216-byte frames | 0.01 % | 0.000000 % (2 to 10,000 packets per case) | `make test-top_rate_10g`, `make test-top_rate_1g` |
| Rate error, lone queue, 64 and 256-byte frames at 200, 100 and 50 Gb/s | 0.01 % | 11.68 % to 93.28 % (missed) | `make test-top_rate_fast_short` |
| Rate error, 100 Gb/s queue of 64-byte frames beside 1,000 queues at 100 Mb/s | 0.01 % | 86.89 % (missed) | `make test-top_rate_s2` |
| Rate error, lone 200 Gb/s queue of 256-byte frames | 0.01 % | 77.92 % (missed) | `make test-top_rate_r2` |
| Utilization with a parked 1 Mb/s group beside full load (S1) | 99.5 % | 100 % | `make test-top_park_s1` |
| Group rate with its higher class paused (S5) | group rate | 1.0000 of the group rate | `make test-top_park_s5` |
| Over-rate group of 1,000 queues | group rate | 1.0000 of the group rate | `make test-top_park_over` |
| 512 groups at 400 Mb/s, 16 queues of 30 Mb/s each, 64-byte frames (S3) | 99.5 %, 297.6 Mpps | 98.39 %, 292.83 Mpps (missed) | `make test-top_park_s3` |
| Over-rate groups offered one 64-byte frame per cycle, depth limit 4, 512 and 64 groups | 99.5 %, 297.6 Mpps | 99.95 % and 297.38 Mpps (packet rate missed), 98.39 % and 292.82 Mpps (missed) | `make test-top_park_s3_burst64`, `make test-top_park_s3_burst64_small` |
| Four 50 Gb/s groups, 64-byte and mixed frames (R2) | 99.5 % | 100.0 % and 297.46 Mpps, mixed 100 % | `make test-top_park_r2` |
| Group of 150 Gb/s, class 0 limited to 96 Gb/s by its queues, class 1 backlogged | group rate | 1.0000 of the group rate, class 0 at 1.1028 of its queues' rate | `make test-top_park_classes` |
| Four 50 Gb/s groups of eight 12 Gb/s queues, 64-byte frames, group peak 50 and 200 Gb/s | 99.5 % | 39.88 % (missed) and 100.0 % | `make test-top_group_util_4x50g_peak50`, `make test-top_group_util_4x50g_peak200` |
| One 200 Gb/s group of 64 queues of 7.25 Gb/s, 64-byte frames | 99.5 % | 100.0 %, 297.60 Mpps | `make test-top_group_util_1x200g` |
| One 150 Gb/s group of 64 queues of 5.6875 Gb/s in classes 0 and 1, 64-byte frames | 99.5 % of the group rate | 99.99 % (class 0 117.48 Gb/s, class 1 32.51 Gb/s) | `make test-top_group_util_1x150g_classes` |
| Normal-path turnaround | 16 cycles or fewer | 16 cycles, every sample of a lone queue and the median of eight sharing a class | `make test-top_turnaround` |
| 8,192 entries coming due in one fine slot | 99.5 % | 100.0 %, none lost, in order | `make test-top_one_slot` |
| 8,192 active queues, four and eight classes in use | 99.5 % | 100.0 % | `make test-top_scale_8192_c4`, `make test-top_scale_8192_c8` |
| 16 MiB burst of a 1 Mb/s queue at line rate after reset | whole burst | 1,818 jumbo frames, 16,777,300 wire bytes, then the sustained rate | `make test-top_burst_full` |
| 1 Mb/s queue of 9,216-byte frames over the coarsest wheel level and the wrap | departure at *E* | both frames at *E* | `make test-top_rate_slow_jumbo` |
| Line and branch coverage of the RTL | 90 % | lines 91.1 %, branches 99.2 % of Verilator's points (register block 67.6 %) | `make coverage` |
| Worst slack at 320 MHz, slow corner, full size, before group parking | 0 ps or more | +405.7 ps | `make synth` |
| Worst slack at 320 MHz, slow corner, full size, with group parking | 0 ps or more | -499.0 ps at 668 endpoints of the group limiter (missed), worst from admission's send into a return pass's stage 4 charges, on commit e8b46f8 | `make synth` |
| Worst slack at 320 MHz, slow corner, reduced build, with group parking | 0 ps or more | +298.8 ps on commit f94c490, from `rst_n` to `s_axil_arready`; worst register endpoint +325.4 ps in group admission, wire unit +360.3 ps | `make synth SYNTH_FILELIST=rtl/cbtm_reduced.f` |
| Cells per layout block of the reduced build | under 60,000 | every block under: class heaps 53,814 to 53,925, wheel 52,558, group timer wheel 52,384, queue state table 42,688, dispatch 39,941, group admission 27,964, group return 27,808, group remainder 20,879, group commit 6,937, group park 5,113, the rest below 30,000, on commit f94c490 | `make synth SYNTH_FILELIST=rtl/cbtm_reduced.f` |
| Run chain step alone, one step per cycle, slow corner | 0 ps or more | +458.2 ps | `make synth-unit UNIT=cbtm_run_chain` |
| Worst slack at 320 MHz, slow corner, reduced build, before group parking | 0 ps or more | +502.9 ps | `make synth SYNTH_FILELIST=rtl/cbtm_reduced.f` |
| `.ci/run` on a clean clone, 8 cores | half an hour (aim), 35 minutes | 1,885 s (31.4 minutes), passed, in the CI run of commit e8b46f8 (over the half-hour aim); 3,235 s on commit e67f0ed beside a second `.ci/run` and two syntheses (`doc/test_plan.rst`, "Measured CI runs") | `.ci/run` |
| `.ci/run` on a clean clone, 2 cores | well inside 120 minutes | passed inside 120 minutes on an earlier tree, short of the one-hour aim, not measured on the present one (`doc/test_plan.rst`, "Measured CI runs") | `.ci/run` |
| One class drained back to back | 1 extract per cycle | 256 in 258 cycles | `make test-sched_rate` |
| One group limited to the link rate, 64-byte frames, dispatch unit bench with a stand-in scheduler | line rate | 0.934 commands per cycle, wire 100 % busy (the top level reaches 100.0 %, above) | `make test-dispatch` |

Every departure of every test is checked by the C policer against its queue
and group contracts. Timing results are in `doc/synthesis.rst`.
