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
unit (a class heap of the scheduler, the group timer wheel, or the
admission, return, parked list or commit block of the group limiter), or the
top level itself. The parts are stitched together again and timed as one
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
  (``cbtm_sched_heap0``), the timer wheel of the group limiter becomes
  ``cbtm_group_timer_wheel`` and its ``u_admit``, ``u_return``, ``u_park``
  and ``u_commit`` become ``cbtm_group_admit``, ``cbtm_group_return``,
  ``cbtm_group_park`` and ``cbtm_group_commit``. Every part is written as RTLIL to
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
``NO`` otherwise. Its slack and failing endpoints are those of the register
and macro inputs inside it in the stitched netlist, so a path that enters
the block counts for it. A remainder takes the other endpoints of its
unit. Cells here are those of our synthesis with black-box RAMs,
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
clock pin is left out. The full path of the worst entry and of the worst
exit over all blocks follows, and then the worst slack and the failing
endpoints of every sub-block and remainder (``block_slack.txt``).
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

``cbtm_ram_1rw`` gives the data of a read (``en`` high, ``we`` low) in the
next cycle and holds it until the next read. A write (``en`` and ``we`` high)
leaves the read data as it is. No unit of the shipped builds instantiates it.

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

``make synth`` on commit ``e8b46f8`` took about 50 minutes beside seven
test builds. The group limiter misses timing by 499.0 ps at 668 endpoints,
and every other unit meets it. Commit ``74b6de2`` missed by 593.0 ps at 711
endpoints, ``4b5b9b8`` by 1,113.7 ps at 1,370, and ``0f81286`` met timing by
+38.4 ps.

=============  =========  =======  ============  ==========  =======
Unit           Cells      Flops    RAM bits      Slack (ps)  Failing
=============  =========  =======  ============  ==========  =======
calc           28,466     5,808    0             521.5       0
calc_activate  28,466     5,808    0             521.5       0
desc_store     7,051      1,218    8,724,480     1,128.5     0
dispatch       43,505     7,517    4,576         496.9       0
group          495,259    53,564   6,730,064     -499.0      668
qstate         235,473    30,651   7,841,078     403.5       0
regs           9,672      1,840    3,355,648     1,008.6     0
sched          1,035,944  99,619   11,243,008    67.9        0
wheel          93,767     13,905   3,510,272     1,256.5     0
wire           2,022      198      0             196.7       0
total          1,979,628  220,129  41,409,126    -499.0      668
=============  =========  =======  ============  ==========  =======

By layout block the group return misses by 499.0 ps (36 endpoints), the
group remainder by 78.2 ps (619) and the parked lists by 58.8 ps (13).
The worst path starts at admission's decision register (``decide_group``),
takes about 970 ps through admission's send outputs, and then a ripple
carry chain of 36 cells (about 1.7 ns) in stage 4 of the return pass into
``pass_slack_5``. The charge of admission's send has to reach that adder
from a flop, or enter it in stage 5.

The return walk makes its take twice, with the group of admission's send of
the cycle left in the ready set and with it masked, and reads the class row,
drain flag and start class of both groups found. The send, which admission
decides late, only selects between the two.

Reduced build
~~~~~~~~~~~~~

``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f SYNTH_JOBS=2`` on commit
``f94c490`` took about 21 minutes on a loaded shared machine. Every layout
block is under 60,000 cells, and every unit and block meets timing. The
worst slack is +298.8 ps, on the path from the ``rst_n`` input to the
``s_axil_arready`` output. The worst register endpoint has +325.4 ps, at
``early_over`` of admission.

=================  ===============  ======  ======  ======  =========  ==========  =======
Block              Laid out as      Cells   Flops   Macros  RAM bits   Slack (ps)  Failing
=================  ===============  ======  ======  ======  =========  ==========  =======
calc               unit             28,460  5,754   0       0          528.2       0
calc_activate      unit             28,460  5,754   0       0          528.2       0
desc_store         unit             5,913   1,049   10      432,384    1,241.9     0
dispatch           unit             39,941  6,348   1       4,464      516.5       0
group              remainder        20,879  1,821   44      144,192    393.4       0
group_admit        block of group   27,964  5,418   1       2,388      325.4       0
group_commit       block of group   6,937   950     1       11,136     677.6       0
group_park         block of group   5,113   1,081   8       116,224    548.0       0
group_return       block of group   27,808  3,406   1       2,388      450.1       0
group_timer_wheel  block of group   52,384  7,594   14      197,696    1,379.5     0
qstate             unit             42,688  6,627   9       258,624    871.8       0
regs               unit             9,116   1,719   14      108,928    1,211.3     0
sched              remainder        2,190   109     1       101,888    1,573.9     0
sched_heap0        block of sched   53,925  3,777   10      27,528     503.1       0
sched_heap1        block of sched   53,814  3,777   10      27,528     553.3       0
sched_heap2        block of sched   53,814  3,777   10      27,528     591.5       0
sched_heap3        block of sched   53,814  3,777   10      27,528     592.0       0
wheel              unit             52,558  7,630   14      295,680    1,399.6     0
wire               unit             1,912   194     0       0          360.3       0
=================  ===============  ======  ======  ======  =========  ==========  =======

The whole group limiter is 141,085 cells and 20,270 flops, the whole
scheduler 217,557 cells, and the design 567,693 cells, 70,563 flops and
1,786,104 RAM bits. A block's slack counts the paths that end in it.

Worst slack across the block boundaries in the stitched netlist:

=================  ==============  ===============
Block              Entering (ps)   Leaving (ps)
=================  ==============  ===============
sched_heap0        503.1           2,074.6
sched_heap1        553.3           2,074.4
sched_heap2        591.5           2,017.5
sched_heap3        592.0           2,222.1
group_timer_wheel  1,379.5         1,205.4
group_admit        388.2           403.6
group_commit       1,414.8         491.5
group_park         548.0           475.0
group_return       450.1           388.2
=================  ==============  ===============

The output path is the reset gating of the AXI4-Lite readies, which has
625 ps between the input and output delays of ``syn/cbtm.sdc``. The worst
register path runs inside admission, from the stage 0 op through the room
sum of the early lane into ``early_over``, a carry chain of about 45 cells.

Admission's ``base_4`` is no longer among the 20 worst endpoints of the
group limiter, so it has +393.8 ps or more. A state write of the commit block is
cut when a pick of the switched group arrives in the write cycle, and that
pick comes late, from the scheduler's payload RAM through dispatch's pick
lookup. Admission therefore forms three offsets from ``now`` side by side,
for the held *E_g*, for the commit's *E_g* and for the *E_g* of the other
writes (init, departure, scrub), and the commit's write select only picks
one of the finished bases. The departure's *E_g* also arrives late, so its
subtract selects the upper half by the borrow of the lower half. That
select is written as an AND-OR. As a plain mux, Yosys (``opt_share``)
merged the two upper subtracts back into one behind the select, so the
borrow rippled on through the upper half, and ``base_4`` had +208.1 ps
on ``a0c9b57``.

Group match of dispatch
~~~~~~~~~~~~~~~~~~~~~~~

On ``25029d8`` and ``baba07a`` the reduced build failed by -105.2 ps at 4
bits of the wire unit's ``pending``. The path started at dispatch's next
command. Its group was compared with the presented command's (``chain`` in
``rtl/cbtm_dispatch_stamp.sv``), and that one match both selected the
departure outcome of the stamp and fed the bounce decision, whose
``send_back`` is the cancel into the wire unit. abc drove the 385 loads of
one polarity of the match through a tree of 42 buffers, 24 of them in
series on the path, and the bounce sat at the end.

The loads came with ``e208cfc`` (merged as ``1d12332``), which took a run
packet's queue terms into the stamp maximum. The run lane is constant in
the reduced build, and dispatch keeps the same 6,347 flops, but Yosys and
abc mapped the larger stamp differently. We ran the read step of ``make
synth`` and ``syn/synth.tcl`` on the part ``dispatch`` by hand at each merge
since ``b2f742f``, and found the nets of the match in each netlist by their
input cone:

=========  =============================  ========================
Commit     Loads of its two nets          Buffers
=========  =============================  ========================
b2f742f    225 and 202                    24 and 22
bf0e65f    173 and 184                    19 and 20
886b2f8    237 and 198                    26 and 21
1d12332    385 and 272                    42 and 30
=========  =============================  ========================

The bounce and load decisions now take a registered copy of the match,
formed from the commands that move into the next and presented places,
and the compare (``chain_match``) drives only the stamp selects.
``cbtm_dispatch_checker`` asserts that the two agree whenever a next
command is held. On ``a0c9b57`` the wire unit has +360.3 ps and dispatch
+516.5 ps. Dispatch's worst path now runs from the next command's group
through the match and a stamp candidate sum into the presented command's
registers.

Earlier runs
~~~~~~~~~~~~

=========  ==========  ====================================  ===============================================
Commit     Build       Worst slack                           Notes
=========  ==========  ====================================  ===============================================
d979f11    full size   +405.7 ps                             before group parking
4bf9875    reduced     +502.9 ps                             before group parking, heap at 53,925 cells
cdf2550    full size   -613.1 ps at 149 endpoints            all in the group projection (``owed``)
f5fa6e0    reduced     -76.6 ps at 3 endpoints               the same projection path, group 125,206 cells
7c40092    reduced     -10.7 ps at 1 endpoint                the return projection's ``owed``, group remainder 74,862 cells
3f94c04    reduced     +184.0 ps                             the group limiter part alone by hand, timer wheel apart, 89,258 cells
cc4069e    reduced     -699.4 ps at 43 endpoints             ``base_4`` of admission, first run with the four group blocks
2895d76    reduced     -33.3 ps at 39 endpoints              ``base_4`` of admission, offsets of the held and written *E_g* side by side
9ef0be0    full size   -597.9 ps at 1,096 endpoints          the return walk's request scan, the group limiter as one part
8a05bb8    full size   -915.9 ps at 1,637 endpoints          the return walk's class row behind admission's send, before the two-way take
09e06f4    full size   -770.5 ps at 1,613 endpoints          the same scan, before the admission offsets of ``b2f742f``
77fffd4    reduced     -53.9 ps at 2 endpoints               the scan pointer of the one-hot return scan, taken back
b2f742f    reduced     +157.1 ps                             ``drain_1`` of the return walk, before the run slot and dispatch merges
25029d8    reduced     -105.2 ps at 4 endpoints              the wire unit's ``pending`` through dispatch's group match
a0c9b57    reduced     +208.1 ps                             admission's ``base_4`` from dispatch's departure write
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
- The admission and return blocks of the group limiter each have the three
  output registers of their output FIFO, the stage registers of their
  pipeline and their projection copy.
- ``calc`` and ``calc_activate`` keep no per-queue state. Their flops are the
  registers of the six pipeline stages, which carry the whole operation from
  stage to stage.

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
the inputs to registers and to the outputs. The unit is read with the macro
black boxes, and its RAM wrappers become macros with Liberty models of their
shapes through ``syn/ram_macros.tcl``, which ``make synth`` uses as well. An
interface port of the unit is read as flat ports. ``UNIT_FILELIST`` selects
another file list and ``UNIT_PARAMS`` sets parameters of the unit
(``NAME=VALUE``). The figures give the unit's cells, flops, RAM macros and
RAM bits. The target fails when a report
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

The ring bodies of the 16 slots sit in one RAM (``doc/architecture.rst``,
"Ring as built"), and each slot keeps a window of eight entries in flops. The
counts below come from ``make stat-unit``, which sums the flop bits of yosys
``stat`` on the elaborated unit before mapping, with the RAM wrappers kept
as memories. They run above mapped counts (2,063 against 1,851 for the
chain alone). The whole unit is counted on the reduced build with the slots
in use (``make stat-unit UNIT=cbtm_run_slots STAT_FILELIST=rtl/cbtm_runs.f``),
the slot and ring on ``rtl/cbtm_units.f``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flop bits
     - With the rings in flops
   * - ``cbtm_run_ring`` (pointers, read-ahead state, window of eight
       entries, products of the last picked entry)
     - 1,794
     - 3,116
   * - ``cbtm_run_slot`` (ring, chain, six keys, step issue, restart
       file)
     - 5,391
     - 5,610
   * - ``cbtm_run_slots`` (16 slots, slot control, exact and group
       registers, start test, ranking, read and refill arbiters, shared
       multipliers)
     - 92,477
     - not counted

The 16 slots take 86,256 of the unit's flop bits, and the window is 1,480
of each slot's. The column with the rings in flops was counted on an
earlier tree with a window of six and four keys. The chain, at
2,063 per slot, is now the largest part, and its step logic is still one per
slot. The unit holds two RAMs: the ring RAM (256 × 181 bits in the reduced
build, 46,336 bits, and 256 × 185 in the default build, 47,360 bits) and
the seed RAM (256 × 195 in the reduced build, 8,192 × 195 in the default
build).

``make synth-unit UNIT=cbtm_run_slots UNIT_FILELIST=rtl/cbtm_runs.f`` maps
the whole unit of the reduced build, and ``UNIT_PARAMS=SLOTS=4`` maps it with
four of its 16 slots built (the ring RAM keeps its 256 words). The 16-slot
run took about 55 minutes on a shared machine, the 4-slot run about six.

.. list-table::
   :header-rows: 1

   * - Slots
     - Cells
     - Flops
     - RAM macros
     - RAM bits
     - Area (µm²)
     - Between registers (ps)
     - Inputs to registers (ps)
     - To the outputs (ps)
   * - 16, before the start test was split
     - 502,073
     - 63,742
     - 2
     - 96,256
     - 72,968.2
     - −454.0
     - not recorded
     - −356.0
   * - 16, with the chain shift
     - 742,484
     - 95,041
     - 2
     - 96,256
     - 106,456.7
     - +11.3
     - +335.6
     - −923.4
   * - 16, with the read arbiter by prefix ORs
     - 743,909
     - 95,053
     - 2
     - 96,256
     - 106,542.5
     - +125.8
     - +354.4
     - +16.3
   * - 4
     - 170,211
     - 22,881
     - 2
     - 96,256
     - 27,461.2
     - +440.1
     - +778.0
     - −321.9

The third 16-slot row is the present unit. Its read arbiter keeps the
rotating start as a mask and chooses by prefix ORs, and its idle count is
that of row W14 of ``doc/design_review.rst``. Every group meets timing, and
the worst output is now ``best_due`` from the ranking's pick register
(+16.3 ps), so the descriptor read request has at least that much. The
second 16-slot row is the unit with the chain shift of row W12 and the
urgent-read rule of row W13, before the arbiter change. The
run took about 20 minutes on a shared machine. Its
worst path between registers is the group bound into ``op_tau_ceil_group``
in a chain's operand stage, its worst input path the exact write's
departure into a chain's shift register, and its worst output the
descriptor read request from a ring's ``written`` flag through the read
arbiter. The exact lane of dispatch, which loads a run packet in the cycle
of its predecessor's departure, is not in this unit and stays untimed.

The first 16-slot row was measured before the start test was split over two
cycles, the carry select of ``best_due``, the restart file, the window of
eight and the six keys, and has not been run again. Its worst path between registers was the start test into
``start_close_2``, and ``best_due`` missed the output delay of
``syn/cbtm.sdc``. The mapped unit held 63,742 flops with the rings in RAM,
against about 84,400 estimated with them in flops. The RAM bits are the
ring RAM (256 × 181) and the seed RAM (256 × 195) of the reduced build.
Timed by hand with OpenSTA on that 16-slot netlist, libraries and SDC of
the target, the window registers had +1,037.1 ps (the grant of the 16-way
refill arbiter into a requested flag) and the ring RAM's read address
+992.5 ps.

In the 4-slot row the worst path between registers is in the chain's
operand stage (the group bound into ``op_tau_ceil_group``), and the start
test is no longer the worst. The start test alone (``make synth-unit
UNIT=cbtm_run_start UNIT_FILELIST=rtl/cbtm_runs.f``, 3,296 cells) has
+1,172.2 ps between registers, from ``start_entry_1`` into ``ahead_2``.
The worst output is the descriptor read request (``read_desc``,
``read_run``, ``read_behind``), which misses the output delay by 321.9 ps
from a ring's ``written`` flag through the read arbiter. Timed by hand with
OpenSTA on the same 4-slot netlist, libraries and SDC, ``best_due`` has
+109.9 ps against the output delay, and the ranking's registers have
+1,121.9 ps from the slots' key registers.
