Synthesis and static timing
===========================

``make synth`` synthesizes the full-size design (the default build of
``rtl/cbtm.f``) with Yosys and times the netlist with OpenSTA on ASAP7 at the
slow corner, at 320 MHz (3,125 ps). It tells the designers which paths must be
pipelined, and it gives the cells of every layout block of the reduced build.
It does not replace the layout flow of ``make pnr``: there is no placement, no
wire load and no clock tree.

The target needs ``FLOW_HOME`` to point at the OpenROAD flow, and writes
everything into ``build/synth/``. ``SYNTH_FILELIST=rtl/cbtm_reduced.f``
selects the reduced build. ``SYNTH_JOBS`` (default 4) limits the number of
Yosys processes that run at once. We keep it low because the machines have
24 GiB. In the reduced build the largest process (``wheel``) peaks at
1.2 GB and a class heap at 0.6 GB.

Flow
----

The design is cut into parts, and every part is synthesized by its own Yosys
process. A part is a unit (an instance in ``cbtm_top``), a sub-block of a
unit (a class heap of the scheduler or the group timer wheel), or the top
level itself. The parts are stitched together again and timed as one
netlist, so the report still holds the paths between units, between blocks
and to the ports.

- The ASAP7 RVT libraries of the slow corner (SS, NLDM: AO, INVBUF, OA, SIMPLE
  and SEQ) are copied from ``$FLOW_HOME/platforms/asap7/lib/NLDM`` and
  decompressed into ``build/synth/lib``. These are the files that the
  platform's ``config.mk`` uses for the WC corner with RVT.
- ``syn/synth_read.tcl`` reads the design with
  ``read_slang -f rtl/cbtm.f --top cbtm_top -D SYNTHESIS``, together with the
  two black-box declarations ``syn/cbtm_macro_1r1w.sv`` and
  ``syn/cbtm_macro_1rw.sv``, keeping the hierarchy.
- Every RAM macro instance is renamed to its shape
  (``cbtm_macro_1r1w_<depth>x<width>``) and ``syn/gen_ram_lib.py`` writes a
  Liberty model for each shape used (``build/synth/cbtm_macros.lib``).
- Each unit module is renamed after its instance (``u_calc_activate`` becomes
  ``cbtm_calc_activate``), each class heap after its class
  (``cbtm_sched_heap0``), and the timer wheel of the group limiter becomes
  ``cbtm_group_timer_wheel``. Every part is written as RTLIL to
  ``build/synth/parts/<part>.il``, with the parts below it as black boxes.
  The flattened full-size scheduler would also be about 750,000 generic
  gates, too large for abc in a practical time, and the eight full-size heaps
  are mapped in parallel.
- ``make`` runs ``syn/synth.tcl`` on every part, largest RTLIL file first, with
  up to ``SYNTH_JOBS`` at once. Everything inside a part is flattened.
- Arrays outside the RAM wrappers are built from flops. They are listed with
  their size in ``build/synth/flop_arrays.txt``.
- ``synth -noabc``, then ``dfflibmap`` and ``abc -D 3125`` against the
  libraries, with the platform's don't-use list (``*x1p*``, ``*xp*``, ``SDF*``,
  ``ICG*``), a 2x buffer as input driver and 3.9 fF as output load.
- A part fails when a cell is left unmapped or ``check`` finds a problem. Its
  netlist goes to ``build/synth/parts/<part>.v`` and its statistics to
  ``build/synth/parts/<part>/stat.txt``.
- The part netlists are concatenated into ``build/synth/cbtm_top.v``.
  ``syn/sta.tcl`` reads the libraries, the macro models, that netlist and
  ``syn/cbtm.sdc``, and writes ``build/synth/timing.rpt``. The target fails when
  OpenSTA fails, when a unit has no timed endpoint, when a block boundary has
  no timed path, or when a report section is missing. Negative slack does not
  fail it.
- ``syn/unit_table.py`` writes the figures of every unit and every layout
  block to ``build/synth/units.txt``, which the target prints after the
  timing summary. It fails when a part has no statistics or a unit has no
  worst slack.

Unit table
----------

For every unit, the table gives its cells, flops, RAM macros, the RAM bits of
those macros (depth times width of each shape), the area including the macro
stand-ins, and the worst slack from the timing report. A unit contains the
parts below it, so the ``sched`` row includes the four or eight heaps and the
``group`` row the timer wheel, and the rows below each give the unit alone
and each part. Flops are the ``DFF*``, ``ASYNC_DFF*`` and ``SDF*`` cells of
the SEQ library, one per bit. The ``top`` row holds only the logic between
the units.

Layout blocks
-------------

The reduced build is laid out unit by unit, and a unit over 60,000 cells as
its sub-blocks and its remainder (``doc/architecture.rst``, "Layout blocks of
the reduced build"). The second table of ``units.txt`` applies this rule to
the measured cells. A unit under the limit is one block. A unit over it is
split into its own part (the remainder, with the sub-blocks as macros) and
each part below it. A unit with no part below it stays one block whatever
its size. Each block is marked ``yes`` when it is under 60,000 cells and
``NO`` otherwise. Cells here are those of our synthesis with black-box RAMs,
before the layout flow's own resynthesis, buffering and tie cells.

Timing report
-------------

Every register data pin and macro input is assigned to the unit that holds it,
and output ports form their own group. For each unit the report gives the
20 worst endpoints, the full worst path, and a summary row with the worst
slack, the number of failing endpoints, their total negative slack and the
start and end of the worst path. A path that starts at a port is shown as
starting in ``top``. ``report_tns``, ``report_wns`` and ``check_setup`` cover
the whole design.

For every sub-block, the report then gives the worst slack of the paths that
enter it and of those that leave it. The figure is read at the first load
pins past the boundary (inside the block for an input, outside for an
output), because every path through such a pin crosses the boundary. The
full path of the worst entry and of the worst exit over all blocks follows.
These are the paths that a block's own layout run sees only as the port
delays of the SDC.

RAM macros
----------

Every RAM of the design sits behind ``rtl/cbtm_ram_1r1w.sv`` or
``rtl/cbtm_ram_1rw.sv``. Under ``SYNTHESIS`` the wrapper instantiates a black
box instead of its simulation model, so none of the large arrays is built from
flops. The Liberty models are timing stand-ins for the macros that the layout
flow will provide. Their figures are read by the generator from
``fakeram7_2048x39.lib`` of the ASAP7 platform, the deepest fakeram7 macro
there.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - clock to read data
     - 218 ps
   * - setup and hold of every input
     - 50 ps each
   * - input pin capacitance, clock pin capacitance
     - 5 fF, 25 fF
   * - area
     - 0.042 um2 per bit, scaled to the shape

Note the following limits of the stand-in:

- The fakeram7 file is characterized at 0.7 V and 25 C only, so the figures are
  not slow-corner figures.
- A 65,536-deep or 488-bit-wide macro would be built from several banks with
  an output mux, so its clock-to-output would be larger than 218 ps. Paths that
  start at a RAM read port are optimistic by that difference.
- The model gives the 1R1W shapes two ports, while the platform's fakeram
  macros have one port and its fakeregfile macros cover only small shapes.

FIFOs in RAM
~~~~~~~~~~~~

``rtl/cbtm_fifo.sv`` chooses the form of a FIFO by its size. A FIFO of
depth 4 or more whose depth times width is at least 2,048 bits
(``RAM_MIN_BITS``) is kept in a ``cbtm_ram_1r1w`` of depth − 2 words behind
three output registers (``rtl/cbtm_fifo_ram.sv``). Smaller FIFOs stay in
flops. In the RAM form:

- A push goes straight into a free output register while the RAM is empty,
  so a word is presented in the cycle after its push, as in flops.
- Any other push is written into the RAM. A read is issued while the
  registers and the read in flight hold fewer than three words, and the word
  read takes the next free register one cycle later, ahead of a push of
  the same cycle.
- While the RAM holds a word, the registers and the read in flight hold at
  least two, which covers the read latency when a word is popped in every
  cycle.

The count, ``in_ready``, ``out_valid`` and the output order are those of
the flop form in every cycle, so no unit needs to know which form it got.
Free registers are judged before the pop of the cycle, so ``out_ready``
moves only the head pointer and the counts, as in the flop form, and
``out_data`` is a three-way mux of registers with a registered select.
``make formal`` proves the equivalence of the two forms at depths 5 and 6
(tasks ``stream_equiv5`` and ``stream_equiv6``) and the token properties of
the RAM form (``stream_fiforam5``, ``stream_fiforam6``).
``cbtm_fifo_ram_checker`` asserts the occupancy rules in simulation.

The FIFOs kept in RAM are the output FIFOs of the group limiter's admission
and return pipelines (8 words each) and the feedback FIFO of the queue state
table (16 words). The feedback FIFO hands an arriving feedback to the
arbiter in its own cycle when it is empty, so that path bypasses the FIFO
and is unchanged.

Constraints
-----------

``syn/cbtm.sdc`` holds one ideal clock of 3,125 ps on ``clk`` with no latency
or uncertainty. Every other port gets a minimum and a maximum delay, each with
its reason in the file.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max delay
     - Min delay
     - Drive or load
   * - inputs (including ``rst_n``)
     - 1,250 ps
     - 40 ps
     - ``BUFx2_ASAP7_75t_R``
   * - outputs
     - 1,250 ps
     - -15 ps
     - 3.898 fF

There are no false paths or multicycle paths. The reset input is timed like
any other input, through its fanout as buffered by abc.

Limits of the estimate
----------------------

- abc buffers a high-fanout net as a chain of 2x buffers rather than a tree,
  so a path that starts at a flop with a fanout in the thousands carries up to
  about 1 ns of buffer delay that the layout flow would mostly remove.
- Adders are mapped from the generic Yosys adder, which abc keeps close to a
  carry chain. The 48-bit add that forms ``wire_free`` takes about 1.5 ns.
- Input and output delays assume that the neighbours register their ports.
  A path from an input port (``m_axis_disp_tready`` above all) through our
  logic to a flop has 60% of the period.

Results
-------

Every figure below was measured on a shared machine at the slow corner with a
3,125 ps clock.

Full size
~~~~~~~~~

``make synth`` on commit ``3033987`` of the main line, with group parking
and the run interfaces declared but not used, measured a worst slack of
-538.5 ps and a total of -31,983.0 ps, at 157 endpoints, all in the group
limiter. Every other unit meets timing. Only the timing summary of this run
was kept, so its cells, flops and RAM bits per unit are not known.

=============  ==========  ==========  ==============  ===============================================================
Unit           Slack (ps)  Failing     TNS (ps)        Worst path
=============  ==========  ==========  ==============  ===============================================================
calc           530.5       0           0.0             inside ``calc``
calc_activate  530.5       0           0.0             inside ``calc_activate``
desc_store     1,137.4     0           0.0             inside ``desc_store``
dispatch       537.2       0           0.0             inside ``dispatch``
group          -538.5      157         -31,983.0       ``cfg.group_commit_ready`` to ``u_admit.u_project.owed[404]``
qstate         470.0       0           0.0             inside ``qstate``
regs           1,229.2     0           0.0             inside ``regs``
sched          65.3        0           0.0             ``u_group/admit_rd_group[7]`` to a root item of heap 6
wheel          1,297.5     0           0.0             inside ``wheel``
wire           342.9       0           0.0             ``u_group/admit_rd_group[7]`` to ``u_wire/pending``
outputs        1,554.5     0           0.0             ``desc_store`` to ``s_axis_enq_tready``
=============  ==========  ==========  ==============  ===============================================================

The failing endpoints are again the ``owed`` registers of the projection
copies, on the path from the group commit's ready flop through the charge
selection and adder chain. The scheduler's margin comes from a path that
starts at the admission group register of the group limiter and crosses the
scheduler's insert mux into a heap root, and the wire unit's from the same
register.

A full-size ``make synth`` of commit ``06607c0`` was started after that
and was terminated from outside after about 90 minutes, while the group
limiter, the wheel and the group timer wheel parts were still being
synthesized. Only the eight class heaps had finished (128,693 to 130,179
cells each), so that run gives no slack and no unit table.

The cells, flops and RAM bits per unit at full size were last recorded by
``make synth`` on commit ``cdf2550``, with three parts at a time on a loaded
machine (about 100 minutes). That run measured -613.1 ps at 149 endpoints,
all in the group limiter's projection.

=============  ==========  =======  ======  ============  ==========
Unit           Cells       Flops    Macros  RAM bits      Slack (ps)
=============  ==========  =======  ======  ============  ==========
calc           28,623      5,802    0       0             563.5
calc_activate  28,623      5,802    0       0             563.5
desc_store     5,807       1,048    7       7,266,304     1,267.4
dispatch       40,940      6,589    1       4,576         505.4
group          285,570     40,090   78      6,077,952     -613.1
qstate         229,079     32,985   8       7,835,408     535.8
regs           8,177       1,602    5       2,208,768     1,225.4
sched          1,036,871   99,619   113     11,243,008    135.8
wheel          93,613      13,905   14      3,510,272     1,297.5
wire           1,772       150      0       0             171.4
total          1,759,078   207,593  226     38,146,288    -613.1
=============  ==========  =======  ======  ============  ==========

In that run the group commit's ready flop drove 27 loads through its
inverted copy (798 ps) ahead of the charge selection.

Reduced build with the FIFOs in RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f SYNTH_JOBS=2`` was started on
commit ``2129b43`` (main at ``06607c0`` with the FIFOs of 2,048 bits or more
in RAM), on a machine with a load average above 30. The group limiter's
remainder and the four class heaps were synthesized by the target before
the run was terminated from outside during the two wheel parts. We then ran
the queue state table and dispatch parts with the target's ``synth-parts``
rule on the same read step, and left out the wheel parts, which would not
have finished in the time we had. The other parts, the stitched netlist and
the timing report were not made, so this run has no slack for the whole
design. The figures below come from the parts' statistics, counted as
``syn/unit_table.py`` counts them.

=================  ===============  ======  ======  ======  ========  ============
Block              Laid out as      Cells   Flops   Macros  RAM bits  Under 60,000
=================  ===============  ======  ======  ======  ========  ============
group              remainder        59,617  10,309  42      238,452   yes
qstate             unit             42,323  6,626   9       258,624   yes
dispatch           unit             39,928  6,347   1       4,464     yes
sched_heap0        block of sched   53,925  3,777   10      27,528    yes
sched_heap1        block of sched   53,925  3,777   10      27,528    yes
sched_heap2        block of sched   53,925  3,777   10      27,528    yes
sched_heap3        block of sched   53,814  3,777   10      27,528    yes
=================  ===============  ======  ======  ======  ========  ============

Against the run of ``7c40092`` (which lacks the later changes of main as
well), the group limiter's remainder went from 74,862 to 59,617 cells, 383
under the limit, and its flops from 14,228 to 10,309. The queue state table
went from 64,603 to 42,323 cells and its flops from 11,713 to 6,626. No flop
array of these parts is above 4,096 bits any more. The largest are the
admission stage operation of the group limiter (one word of 3,584 bits), the
issue stage metadata of the queue state table (1,600 bits) and the three
output registers of each RAM-backed FIFO, which ``flop_arrays.txt`` lists as
four words (1,596 and 1,600 bits) because the slot index has two bits.

We timed the queue state table part alone by hand with ``syn/sta_unit.tcl``
(the libraries and macro models of the run, the SDC of ``make synth-unit``,
so its inputs are driven by flops). It has +951.0 ps between registers, on
a path from the feedback FIFO's ``held`` register to ``arrival_mark``,
+1,071.3 ps from the inputs and +603.6 ps to the outputs. The stitched run
of ``7c40092`` had +831.7 ps for the unit, on a path from the old FIFO's read
pointer to the same flags.

Reduced build
~~~~~~~~~~~~~

``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f SYNTH_JOBS=2`` on commit
``7c40092`` (the RTL of main at ``3033987``, with the timer wheel split
out and the layout block report) took about 16 minutes on a loaded machine.
The worst slack is -10.7 ps at one endpoint, the ``owed`` register of the
return side's group projection, on a path that starts at the group commit's
ready flop. Every other unit meets timing.

=============  ========  ======  ======  =========  ==========
Unit           Cells     Flops   Macros  RAM bits   Slack (ps)
=============  ========  ======  ======  =========  ==========
calc           28,499    5,754   0       0          617.8
calc_activate  28,499    5,754   0       0          617.8
desc_store     5,446     994     7       373,504    1,406.5
dispatch       40,170    6,395   1       4,464      540.1
group          127,243   21,822  54      431,360    -10.7
qstate         64,603    11,713  8       253,024    831.7
regs           7,798     1,520   5       73,088     1,194.4
sched          217,779   15,217  41      212,000    330.5
wheel          52,596    7,630   14      295,680    1,341.6
wire           1,759     146     0       0          492.8
total          574,395   76,946  130     1,643,120  -10.7
=============  ========  ======  ======  =========  ==========

The layout blocks of the same run:

=================  ===============  ======  ======  ======  ========  ============
Block              Laid out as      Cells   Flops   Macros  RAM bits  Under 60,000
=================  ===============  ======  ======  ======  ========  ============
calc               unit             28,499  5,754   0       0         yes
calc_activate      unit             28,499  5,754   0       0         yes
desc_store         unit             5,446   994     7       373,504   yes
dispatch           unit             40,170  6,395   1       4,464     yes
group              remainder        74,862  14,228  40      233,664   no
group_timer_wheel  block of group   52,381  7,594   14      197,696   yes
qstate             unit             64,603  11,713  8       253,024   no
regs               unit             7,798   1,520   5       73,088    yes
sched              remainder        2,190   109     1       101,888   yes
sched_heap0        block of sched   53,925  3,777   10      27,528    yes
sched_heap1        block of sched   53,925  3,777   10      27,528    yes
sched_heap2        block of sched   53,925  3,777   10      27,528    yes
sched_heap3        block of sched   53,814  3,777   10      27,528    yes
wheel              unit             52,596  7,630   14      295,680   yes
wire               unit             1,759   146     0       0         yes
=================  ===============  ======  ======  ======  ========  ============

Two blocks are over the limit, the group limiter's remainder (74,862) and the
queue state table (64,603), which has no sub-block. The stitched netlist
links and times as a whole, with the timer wheel's endpoints counted in
``group``.

Worst slack across the block boundaries in the stitched netlist:

=================  ==============  ===============
Block              Entering (ps)   Leaving (ps)
=================  ==============  ===============
sched_heap0        374.6           2,067.5
sched_heap1        330.5           2,043.7
sched_heap2        361.7           1,992.3
sched_heap3        461.1           2,222.2
group_timer_wheel  941.8           1,248.8
=================  ==============  ===============

The worst entering path is the scheduler's worst path. It starts at the
admission group register of the group limiter (``admit_rd_group``), runs
through the group limiter's logic and the scheduler's insert mux, and ends
at a root item of heap 1 after the insert compare, 1,378 ps of it inside the
heap. The heap alone, with 1,250 ps of input delay on its ports, measured
+476 ps on its inputs at ``4bf9875`` (class heap section below). Neither
figure has the wires between the blocks, which the parent layout run must
add. The worst leaving path runs
from the timer wheel's release slot register through its release logic to
the admission count of the group timer.

In this run the largest arrays built from flops were the feedback FIFO of
the queue state table (16 × 400 = 6,400 bits, above the layout flow's
4,096-bit limit), the admission stage operation of the group limiter
(3,584 bits) and its two output FIFOs (8 × 399 bits each). The FIFOs are in
RAM from ``2129b43`` on.

Earlier runs
~~~~~~~~~~~~

=========  ==========  ====================================  ===============================================
Commit     Build       Worst slack                           Notes
=========  ==========  ====================================  ===============================================
d979f11    full size   +405.7 ps                             before group parking
4bf9875    reduced     +502.9 ps                             before group parking, heap at 53,925 cells
cdf2550    full size   -613.1 ps at 149 endpoints            all in the group projection (``owed``)
f5fa6e0    reduced     -76.6 ps at 3 endpoints               the same projection path, group 125,206 cells
=========  ==========  ====================================  ===============================================

Flops above the state
~~~~~~~~~~~~~~~~~~~~~

Several units hold more flops than the state they keep, because buffers,
pipeline copies and bitmaps are built from flops while the per-queue state
sits in RAM macros:

- Each class heap keeps its root and the flop levels in flops, and every RAM
  level registers the node of its stage and its last write (see below).
- ``qstate`` has the three per-queue flag vectors (``entry_out``,
  ``arrival_mark`` and ``commit_pending``, 24,576 flops at full size), the
  three output registers of the feedback FIFO, the ten-entry activation
  park and the operation shadow of the calculator pipeline.
- ``wheel`` and the group timer wheel have three occupancy bitmaps of one bit
  per slot (12,288 flops at full size, 6,144 in the reduced build), each with
  its own set and clear logic.
- The group limiter's remainder has the three output registers of each of
  its two output FIFOs, the stage registers of its admission and return
  pipelines and the two projection copies.
- ``calc`` and ``calc_activate`` keep no per-queue state. Their flops are the
  registers of the six pipeline stages, which carry the whole operation from
  stage to stage.

Group limiter of the reduced build with charges at the send decision
---------------------------------------------------------------------

The charge sums are now written from a register, so a reader forwards only
flops, and the projection has a fourth stage for the sends forwarded after
its read. We synthesized the group limiter of the reduced build as a part of
its own, in the way described for the class heap below: the read step of
``make synth`` on ``rtl/cbtm_reduced.f``, then ``syn/synth.tcl`` on the part
``group``, then OpenSTA on that netlist alone with ``syn/cbtm.sdc`` on its
ports, all run by hand. The RTL was that of commit ``b08b95d`` less the
scrubber's cancel condition of that commit, which is on none of the paths
below. A full-size run of the part was started and had not finished at the
time of writing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops
     - 136,074, 21,493
   * - Worst slack over every register input
     - -738.5 ps, 483 endpoints, total -196,519.0 ps
   * - Worst slack from a register to a register
     - -100.1 ps, 7 endpoints

Every failing endpoint is in the projection. The worst paths start at the
``class_paused`` input, which the SDC gives 1,250 ps, and run through the
class filter of the forwarded sends into the five-operand sums of stage 3
(``total_4`` and ``room_4``). In the whole design this input comes from a
flop of the wire unit, so these paths are shorter there, but that has not
been timed. The register-to-register paths end at ``owed`` and start at the
init flop behind ``group_commit_ready``, whose inverted copy selects the
init write in the charge forwarding (16 loads, 413 ps). The readers need no
init forward, because no entry is read before the sweep ends, so that select
can come from the add flops alone. Neither change has been made.

Group limiter of the reduced build with the carry-save projection
-----------------------------------------------------------------

The projection now sums the counted classes in carry-save form modulo
2^51, so no class difference has a carry chain of its own, and the charge
readers forward add writes only, without the init select. The return side
takes its stage 5 registers without the late charges, which it never has,
so the admission decision no longer runs into its carry chains. We
synthesized the group limiter of the reduced build as a part of its own by
hand: the read step of ``make synth`` on ``rtl/cbtm_reduced.f``, then
``syn/synth.tcl`` on the part ``group``, then ``syn/sta_unit.tcl`` on that
netlist with ``syn/cbtm.sdc`` and ``syn/cbtm_unit.sdc``, with the macro
models of the read step added to its libraries. The RTL was that of
commit ``b116831``. The group timer wheel is a black box in that run, so
paths through it are not timed. ``make synth`` has not been run on this
RTL.

.. list-table::
   :header-rows: 1

   * - Path group
     - Worst slack
     - Path
   * - register to register
     - +196.0 ps
     - ``u_commit.keep_now`` to the lookup response ``rsp_eligible``
   * - input to register
     - +446.9 ps
     - ``class_paused`` to ``u_admit.room_4``
   * - register to output
     - +632.7 ps
     - ``admit_rd_group`` to ``direct.ready``

Before the return side dropped the late charges, the same run failed by
-137.4 ps at 15 endpoints, all in the return pass registers
(``pass_room_5``, ``pass_total_5``, ``pass_over_5``), on paths from the
admission decision through the forwarded send of the same cycle into a
56-bit carry chain.

Group limiter of the reduced build with early admission
--------------------------------------------------------

We timed the group limiter of the reduced build after the early admission
lane was added, in the same way as above: the read step of ``make synth`` on
``rtl/cbtm_reduced.f``, ``syn/synth.tcl`` on the parts ``group_timer_wheel``
and ``group``, then ``syn/sta_unit.tcl`` (the SDC of ``make synth-unit``) on
the two netlists, all run by hand at 3,125 ps. The RTL was that of commit
``66f498a``, the merge of the charge and return work with the early lane.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops of the remainder (timer wheel apart)
     - 96,462, 16,019
   * - Worst slack, register to register
     - -1,231.1 ps
   * - Worst slack, input to register
     - -1,161.8 ps
   * - Total negative slack
     - -127,431.2 ps at 275 register endpoints

The early lane's own failures were 43 endpoints of ``base_5`` and 40 of the
forwarded *E_g* registers. Their worst path started at the commit switch's
state, ran through the combinational raise of *E_g* in
``cbtm_group_commit``, the write port's mux and the forward into stage 4,
and ended after the 48-bit offset from ``now``. Commit ``635b57c`` takes the
forwarded *E_g* from flops only (the state as it stands when the entry
leaves the calculator) and registers the raised *E_g* of the switch, which
also starts the state RAMs' write data and the pick lookup's forwarding
from flops. The other failing endpoints were registers named ``total_5``
and ``over_5`` in admission (35), ``pass_room_5``, ``pass_total_5`` and
``pass_over_5`` of the return walk (66), both projections' ``owed`` (37),
the pick lookup's forwarded state (22) and the state RAMs' write data (32).
We did not trace those further. The projection change of ``8b7e1f3`` came
after this run.

The same procedure on commit ``7ec74aa`` (the early decision from flops,
the registered raise of the commit switch, and ``8b7e1f3``) gave:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, flops of the remainder (timer wheel apart)
     - 101,007, 16,635
   * - Worst slack, register to register
     - -895.2 ps
   * - Worst slack, input to register
     - -868.7 ps (from ``RELEASE_LEAD``)
   * - Total negative slack
     - -17,784.7 ps at 32 register endpoints

Thirty of the 32 failing endpoints are admission's ``total_5``, one is
admission's ``over_5`` and one the return walk's ``pass_over_5``. The worst
path starts at ``total_5`` and ends at ``total_5``. Our reading, from the
RTL and not traced cell by cell, is that it runs through the early
decision's compare at stage 5 (``early_room``), the send decision, the
projection's forward of a send decided in the same cycle
(``fresh_charge``) and the stage 5 sum of the next entry. Before the early
lane that decision started from the registered ``over_5``. The fix we
expect to work is to register the early decision's compare at stage 4 as
``over_5`` is registered: the offset of *E_g* formed in stage 3 (with a
write of that cycle forwarded), then ``room_4`` less that offset plus the
retired charges, compared with the late and fresh charges. The next
section times that change.

Group limiter of the reduced build with the early compare at stage 4
---------------------------------------------------------------------

The early decision's compare now lies in stage 4, as ``over_5`` does for a
merge op. Stage 3 forms the offset of *E_g* from the ``now`` of the
decision cycle, with a state write of that cycle forwarded, and registers
it as ``base_4``. Stage 4 registers the compare of ``room_4`` less the late
charges and ``base_4`` plus the retired charges with the fresh charges, so
the send decision of stage 5 starts from flops and only the fresh charge
reaches the next entry's compare late. ``over_5`` sums ``room_4`` less the
late charges ahead of the fresh charge in the same way.

We timed the group limiter of the reduced build on commit ``3f94c04`` in
the same way as above: the read step of ``make synth`` on
``rtl/cbtm_reduced.f``, then ``syn/synth.tcl`` on the part ``group``, then
``syn/sta_unit.tcl`` with the macro models of the read step added to its
libraries, all run by hand at 3,125 ps. The timer wheel is a black box in
this run, so paths into and out of it are not timed.

.. list-table::
   :header-rows: 1

   * - Path group
     - Worst slack
     - Path
   * - register to register
     - +184.0 ps
     - ``applied_group`` to ``u_admit.base_4``
   * - input to register
     - +199.8 ps
     - ``grp.check_group`` to ``u_admit.base_4``
   * - register to output
     - +882.5 ps
     - ``fast_data`` to ``direct.ready``

No endpoint fails (total negative slack 0), so the -895.2 ps path into
``total_5`` and the -868.7 ps input path from ``release_lead`` of the run
of ``7ec74aa`` are gone. Both worst paths end at ``base_4``. They run
through the commit switch's write condition (a pick of the switched group
cuts the write), the state write port's select and the forward into stage 3
ahead of the 48-bit offset. The part has 89,258 cells and 12,837 flops with
the timer wheel apart, which is above the 60,000-cell limit of a layout
block. The fast offer hold added after ``3f94c04`` (one flop in front of
``merge_fast``) was not timed.

A full-size run of the part ``group`` on commit ``23ef972`` (the read step
on ``rtl/cbtm.f``, then ``syn/synth.tcl``) was stopped after 98 minutes,
with abc still mapping about 478,000 generic cells, so that the reduced
run above could be made. It gave no figures. Whether the path of
``3033987`` from ``cfg.group_commit_ready`` into the projections' ``owed``
registers remains at full size is therefore not known. Since that run the
charge readers forward the add writes alone, without the init select, and
the projection sums its classes in carry-save form.

Class heap of the reduced build
-------------------------------

We measured one class heap of the reduced build as a part of its own. The
read step of ``make synth`` (``syn/synth_read.tcl`` on
``rtl/cbtm_reduced.f``) was followed by ``syn/synth.tcl`` on the part
``sched_heap0`` alone, both run by hand with the arguments that the Makefile
gives them, because ``make synth`` has no target for a single part. The
slack figures come from OpenSTA on that part's netlist alone with
``syn/cbtm.sdc`` on its ports, also run by hand. At commit ``ae5db70`` this
gave the 105,347 cells that the reduced run of ``466ff1f`` had measured, and
at commit ``4bf9875`` the same 53,925 cells as ``make synth`` above.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``ae5db70``
     - ``4bf9875``
   * - cells
     - 105,347
     - 53,925
   * - flops
     - 14,877
     - 3,777
   * - RAM macros
     - 2 (16 and 32 × 444)
     - 10 (2 to 32 × 222)
   * - worst slack between registers and macros (ps)
     - 1,419.1
     - 840.2
   * - worst slack from the input ports (ps)
     - 587.2
     - 476.0
   * - worst slack to the output ports (ps)
     - 1,670.8
     - 1,654.8

The paths between registers now end at the write data of a level RAM,
through the child compare, the winner mux and the compare of the carried
item with the winner. The input paths end at the root items, and they assume
1,250 ps of input delay, while inside the scheduler the heap inputs come
from the entry port or the output slot through one mux.

Where the cells went
~~~~~~~~~~~~~~~~~~~~

At ``ae5db70`` the flops were spread as follows. The figures are the widths
in the RTL (444-bit sibling words, 104-bit items), and Yosys removes a few
constant bits from them.

.. list-table::
   :header-rows: 1

   * - Flops
     - Bits
   * - flop arrays of levels 1 to 4 (15 words)
     - 6,660
   * - read registers of levels 1 to 4
     - 1,776
   * - stage words of levels 1 to 6
     - 2,664
   * - last writes of levels 1 to 6 (word, address, valid)
     - 2,712
   * - stage op, index, item and count of levels 1 to 6
     - 690
   * - root items, counts and fill
     - 433

One key compare (two 48-bit modular compares and a 48-bit equality) maps to
339 cells when synthesized alone with the same ``abc`` settings. The old heap
had 52 of them (ten at the root, eight at levels 1 to 5 and two at the
leaves), about 17,600 cells. The remaining 72,900 cells or so are the 2-to-1
muxes of 444-bit words and 104-bit items (ASAP7 has no mux cell, so each bit
takes two or three gates), the enable muxes of the flop arrays and 11,953
buffers. The cost per level came from synthesizing the old heap alone from
its sources with one parameter changed at a time. That flow gives 106,656
cells for the unchanged heap, 1.2 % above the part flow.

.. list-table::
   :header-rows: 1

   * - Old heap, one change
     - Cells
     - Difference
   * - none
     - 106,656
     - 
   * - level 4 in RAM (``FLOP_LEVELS`` 4)
     - 87,408
     - −19,248
   * - levels 3 and 4 in RAM (``FLOP_LEVELS`` 3)
     - 77,381
     - −29,275
   * - levels 2 to 4 in RAM (``FLOP_LEVELS`` 2)
     - 71,374
     - −35,282
   * - one level less, 128 entries (``LEVELS`` 6)
     - 94,542
     - −12,114

A RAM level cost about 12,000 cells. A flop level cost 6,000 (level 2),
10,000 (level 3) and 19,000 (level 4) cells more than the same level in RAM,
because every word had an enable mux per bit and was read through a word mux
into a read register that duplicated the stage word.

What changed
~~~~~~~~~~~~

The changes at ``4bf9875`` keep the heap's pipeline, its order and its
throughput. Each step below was measured with the same stand-alone flow,
and its slack between registers and macros with OpenSTA as above.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Slack (ps)
   * - old heap
     - 106,656
     - 1,470.8
   * - one function for the child candidates and one for the winner at the
       root and the levels, the carried item of a replace compared with the
       winner only (40 key compares), flop levels read without a register
     - 86,275
     - 907.1
   * - the same with ``FLOP_LEVELS`` 2 in the reduced build
     - 64,167
     - 947.2
   * - RAM levels stored as one RAM per side, so the stage and last-write
       registers hold one 222-bit node instead of a 444-bit word, and no
       write merges a node into a word
     - 53,906
     - 912.3

The slack went down by about 550 ps because the compare of the carried item
now follows the child compare instead of running beside it. With the new
storage, a flop level still costs more than its RAMs: ``FLOP_LEVELS`` 3 gives
56,634 cells and ``FLOP_LEVELS`` 4 gives 63,627.

The 3,777 flops are now the root (433), the stage registers (690), the flop
array of level 1 (444) and, for each of the five RAM levels, the stage node
and the last write (about 450 bits each). The 40 key compares are about
13,600 cells. Merging the write of the cycle into the stage node, in place of
forwarding the last write to it, was also tried. It gave 55,186 cells and
812 ps, so it was not kept.

What is left
~~~~~~~~~~~~

Four heaps of about 53,900 cells and the 2,190 cells of the scheduler itself
make 217,668 cells, still 3.6 times the layout limit. Reaching it would need
about 14,400 cells per heap, which is not much more than the key compares
alone. Apart from one bit of each subtree count in the nodes (a node's child
subtree holds at most 62 items in the reduced build), no field can be
narrowed without changing the order that ``doc/interface.rst`` specifies,
because due dates and tie stamps are compared as 48-bit modular differences
and the queue number is the payload key. The reduced build therefore lays
out each heap as a block of its own (``doc/architecture.rst``, "Layout
blocks of the reduced build").


Run units alone
---------------

``make synth-unit UNIT=<module>`` synthesizes one unit of
``rtl/cbtm_units.f`` alone and times it. It uses the Liberty files, the
``synth`` and ``abc -D 3125`` settings of ``syn/synth.tcl`` and the SDC of
``make synth``, and writes into ``build/synth_unit/<module>/``.
``syn/synth_unit_read.tcl`` reads the unit, ``syn/synth.tcl`` maps it as a
part, and ``syn/sta_unit.tcl`` reports the worst path between registers, from
the inputs to registers and to the outputs. The target fails when a report
section is missing or no path is timed at all. A unit below the top level
takes its inputs from flops of its parent, so ``syn/cbtm_unit.sdc`` is read
after ``syn/cbtm.sdc`` and replaces the 1,250 ps input delay by a
``DFFHQNx1`` flop driving each input from the clock edge.

We ran it for the chain step and the slot ranking at commit ``ea86453``, and
for the ring at commit ``5bc78fb``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (µm²)
     - Between registers (ps)
     - Inputs to registers (ps)
   * - ``cbtm_run_chain``
     - 16,615
     - 1,851
     - 2,311.5
     - +458.2
     - +1,671.9
   * - ``cbtm_run_rank``
     - 4,784
     - 60
     - 476.6
     - no path
     - +383.0
   * - ``cbtm_run_ring``
     - 15,638
     - 3,082
     - 2,233.7
     - +2,313.0
     - +2,528.7

In the chain, the worst path between registers is in the operand stage (the
group bound into the restart ceiling less 2τ). The loop itself, from the
chain registers back to them, has +611.5 ps, from the gap register through
the peak compare into *Ẽ* − τ. We took that figure with OpenSTA by hand on
the same netlist, libraries and SDC, restricted to the chain registers. The
ranking has flops only at its outputs, so its whole tree is an input path of
63 cells. With the 1,250 ps input delay of ``syn/cbtm.sdc`` left in place, a
first version of the tree failed by 977.5 ps, so its inputs must come
straight from flops, as they do from the chain's second stage.

Run slot flops
~~~~~~~~~~~~~~

The run slots are not built as a whole, so their flop count is the measured
ring, chain and ranking plus the other structures at the widths of
``doc/architecture.rst``, "Same-queue runs (planned)":

.. list-table::
   :header-rows: 1

   * - Structure
     - Flops per slot
     - Source
   * - descriptor ring (``cbtm_run_ring``), 16 entries of 185 bits with
       pointers and flags
     - 3,082
     - ``make synth-unit UNIT=cbtm_run_ring``
   * - chain (``cbtm_run_chain``)
     - 1,851
     - ``make synth-unit UNIT=cbtm_run_chain``
   * - slot control
     - about 130
     - plan
   * - exact registers
     - 112
     - plan
   * - group registers
     - 96
     - plan

This gives about 5,270 flops per slot and 84,400 for the 16 slots, with the
60 of the ranking. The review's estimate was about 62,000. The difference is
the chain, which holds 1,851 flops where the plan counted about 520 for two
packets: the precomputed operands take about 1,300 of them, and the input
registers of the load and the operands another 280. Inside a slot the
operands can come straight from the ring's flops, and the operand stage has
458 ps to take the ring's read mux, so the input registers could go. We have
not tried it. The rings stay at 16 entries (``doc/architecture.rst``, "Ring
depth") and are 58 % of the total. The ring's outputs to the read port and
the pick are combinational from its registers and leave +1,161.4 ps against
the 1,250 ps output delay of ``syn/cbtm.sdc``.
