Synthesis and static timing
===========================

``make synth`` synthesizes the full-size design (the default build of
``rtl/cbtm.f``) with Yosys and times the netlist with OpenSTA on ASAP7 at the
slow corner, at 320 MHz (3,125 ps). It tells the designers which paths must be
pipelined while the units are still young. It does not replace the layout flow
of ``make pnr``: there is no placement, no wire load and no clock tree.

The target needs ``FLOW_HOME`` to point at the OpenROAD flow, and writes
everything into ``build/synth/``. ``SYNTH_FILELIST=rtl/cbtm_reduced.f``
selects the reduced build. ``SYNTH_JOBS`` (default 4) limits the number of
Yosys processes that run at once. We keep it low because the machines have
24 GiB. In the reduced build the largest process (``wheel``) peaks at
1.2 GB and a class heap at 0.6 GB.

Flow
----

The design is cut into parts, and every part is synthesized by its own Yosys
process. A part is a unit (an instance in ``cbtm_top``), a class heap of the
scheduler, or the top level itself. The parts are stitched together again and
timed as one netlist, so the report still holds the paths between units and
the ports.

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
  ``cbtm_calc_activate``), and each class heap after its class
  (``cbtm_sched_heap0``). Every part is written as RTLIL to
  ``build/synth/parts/<part>.il``, with the parts below it as black boxes. The
  heaps are parts of their own because the flattened full-size scheduler is
  about 750,000 generic gates, too large for abc in a practical time, and
  because the eight full-size heaps can then be mapped in parallel.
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
  OpenSTA fails, when a unit has no timed endpoint, or when a report section is
  missing. Negative slack does not fail it.
- ``syn/unit_table.py`` writes the figures of every unit to
  ``build/synth/units.txt``, which the target prints after the timing summary.
  It fails when a part has no statistics or a unit has no worst slack.

Unit table
----------

For every unit, the table gives its cells, flops, RAM macros, the RAM bits of
those macros (depth times width of each shape), the area including the macro
stand-ins, and the worst slack from the timing report. A unit contains the
parts below it, so the ``sched`` row includes the four or eight heaps, and
the rows below it give the scheduler alone and each heap. Flops are the
``DFF*``, ``ASYNC_DFF*`` and ``SDF*`` cells of the SEQ library, one per bit. The
``top`` row holds only the logic between the units.

Timing report
-------------

Every register data pin and macro input is assigned to the unit that holds it,
and output ports form their own group. For each unit the report gives the
20 worst endpoints, the full worst path, and a summary row with the worst
slack, the number of failing endpoints, their total negative slack and the
start and end of the worst path. A path that starts at a port is shown as
starting in ``top``. ``report_tns``, ``report_wns`` and ``check_setup`` cover
the whole design.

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

The two tables below predate group parking and have no failing endpoint.
Group parking fails timing at full size, as described under "Full size with
group parking" after the tables.

Both builds were measured with the per-part flow on a shared machine, at the
slow corner with a 3,125 ps clock. The
full-size run measured commit ``d979f11`` and took 42 minutes with four
parts at a time. An earlier full-size run of commit
``8de2f52``, before the last changes to the queue state table, the group full
flag and the pick gate, gave +405.8 ps. The scheduler heap changed after
``d979f11`` (``doc/architecture.rst``, heap structure), and the full-size
build has not been synthesized since, so its ``sched`` rows and their slack
are those of the old heap. The reduced build run measured commit ``4bf9875``
and took about 10 minutes with two parts at a time on a loaded machine. Its
worst path is in ``group`` (+502.9 ps) and its scheduler path ends at the
write data of a heap RAM (+840.2 ps).

Full size, ``make synth``, commit ``d979f11``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM macros
     - RAM bits
     - Area (um2)
     - Worst slack (ps)
   * - logic in ``cbtm_top``
     - 3
     - 1
     - 0
     - 0
     - 0.5
     - 1637.6
   * - ``calc``
     - 28,623
     - 5,802
     - 0
     - 0
     - 4610.9
     - 563.5
   * - ``calc_activate``
     - 28,623
     - 5,802
     - 0
     - 0
     - 4610.9
     - 563.5
   * - ``desc_store``
     - 5,807
     - 1,048
     - 7
     - 7,266,304
     - 305932.6
     - 1267.4
   * - ``dispatch``
     - 38,529
     - 6,189
     - 1
     - 4,264
     - 5820.7
     - 511.4
   * - ``group``
     - 14,930
     - 1,826
     - 4
     - 210,432
     - 10900.4
     - 405.7
   * - ``qstate``
     - 228,320
     - 32,985
     - 8
     - 7,835,408
     - 359649.1
     - 549.7
   * - ``regs``
     - 8,160
     - 1,600
     - 5
     - 2,208,768
     - 93955.1
     - 1197.9
   * - ``sched``
     - 1,397,547
     - 173,211
     - 57
     - 10,931,712
     - 638565.7
     - 1290.4
   * - ``sched`` alone
     - 4,007
     - 115
     - 1
     - 3,063,808
     - 129075.8
     - 
   * - ``sched_heap0``
     - 173,936
     - 21,637
     - 7
     - 983,488
     - 63674.8
     - 
   * - ``sched_heap1``
     - 173,936
     - 21,637
     - 7
     - 983,488
     - 63674.8
     - 
   * - ``sched_heap2``
     - 174,449
     - 21,637
     - 7
     - 983,488
     - 63697.7
     - 
   * - ``sched_heap3``
     - 174,449
     - 21,637
     - 7
     - 983,488
     - 63697.7
     - 
   * - ``sched_heap4``
     - 174,449
     - 21,637
     - 7
     - 983,488
     - 63697.7
     - 
   * - ``sched_heap5``
     - 174,449
     - 21,637
     - 7
     - 983,488
     - 63697.7
     - 
   * - ``sched_heap6``
     - 173,936
     - 21,637
     - 7
     - 983,488
     - 63674.8
     - 
   * - ``sched_heap7``
     - 173,936
     - 21,637
     - 7
     - 983,488
     - 63674.8
     - 
   * - ``wheel``
     - 93,604
     - 13,905
     - 14
     - 3,510,272
     - 160203.3
     - 1297.5
   * - ``wire``
     - 1,772
     - 150
     - 0
     - 0
     - 234.5
     - 567.2
   * - total
     - 1,845,918
     - 242,519
     - 96
     - 31,967,160
     - 1584483.7
     - 405.7

Reduced build, ``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f``, commit
``4bf9875`` (2,048 wheel slots per level):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM macros
     - RAM bits
     - Area (um2)
     - Worst slack (ps)
   * - logic in ``cbtm_top``
     - 3
     - 1
     - 0
     - 0
     - 0.5
     - 1674.0
   * - ``calc``
     - 28,498
     - 5,748
     - 0
     - 0
     - 4587.2
     - 574.2
   * - ``calc_activate``
     - 28,498
     - 5,748
     - 0
     - 0
     - 4587.2
     - 574.2
   * - ``desc_store``
     - 4,935
     - 914
     - 7
     - 373,504
     - 16381.4
     - 1465.8
   * - ``dispatch``
     - 37,820
     - 6,111
     - 1
     - 4,456
     - 5749.6
     - 564.7
   * - ``group``
     - 15,035
     - 1,832
     - 4
     - 26,304
     - 3179.3
     - 502.9
   * - ``qstate``
     - 51,322
     - 8,896
     - 8
     - 253,024
     - 17786.7
     - 808.2
   * - ``regs``
     - 7,779
     - 1,514
     - 5
     - 73,088
     - 4214.8
     - 1222.2
   * - ``sched``
     - 217,668
     - 15,217
     - 41
     - 212,000
     - 34236.9
     - 840.2
   * - ``sched`` alone
     - 2,190
     - 109
     - 1
     - 101,888
     - 4519.5
     - 
   * - ``sched_heap0``
     - 53,925
     - 3,777
     - 10
     - 27,528
     - 7452.7
     - 
   * - ``sched_heap1``
     - 53,814
     - 3,777
     - 10
     - 27,528
     - 7405.9
     - 
   * - ``sched_heap2``
     - 53,925
     - 3,777
     - 10
     - 27,528
     - 7452.7
     - 
   * - ``sched_heap3``
     - 53,814
     - 3,777
     - 10
     - 27,528
     - 7405.9
     - 
   * - ``wheel``
     - 52,630
     - 7,630
     - 14
     - 295,680
     - 19537.9
     - 1367.6
   * - ``wire``
     - 1,759
     - 146
     - 0
     - 0
     - 231.1
     - 638.1
   * - total
     - 445,947
     - 53,757
     - 80
     - 1,238,056
     - 110492.5
     - 502.9

Full size with group parking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran ``make synth`` (full size, three parts at a time, about 50 minutes on
a loaded machine) on a scratch merge of the main line with the parking RTL
before its last fixes. This is not a commit of the main line. The group
limiter had 285,863 cells and 40,095 flops and failed with -5,805.7 ps at
6,183 endpoints. The worst path ran from the admission's group register
through the round-robin search of the return request set, a priority chain
over all 512 groups, into the return stage.

The search was rebuilt as a tree of two-input selects
(``rtl/cbtm_first_set.sv``). We then resynthesized only the group, dispatch
and register parts by hand, with the read and part scripts of ``syn/`` and
the other parts of the run above, and timed the stitched netlist with
``syn/sta.tcl``. This is not a make target. The group limiter had 284,583
cells and failed with -5,182.5 ps at 709 endpoints, and the worst path ran
from the in-flight pick counts through the search for the next commit to
apply, another priority chain over 512 groups, into the address of a
contract RAM. Every other unit passed: ``calc`` +563.5 ps, ``dispatch``
+505.4 ps, ``qstate`` +535.8 ps, ``sched`` +44.5 ps (from the admission
register of the group limiter into a heap root), ``wheel`` +1,297.5 ps,
``wire`` +171.4 ps. The commit search was rebuilt the same way afterwards
(commit ``38ddf35``), and that RTL has not been synthesized, so the
remaining 709 endpoints and any path behind them are still open.

The worst path of each unit at full size:

- ``group`` (405.7 ps): the commit conversion, from ``commit_s_point`` to the
  group state of the lookup pipeline.
- ``dispatch`` (511.4 ps) and ``wire`` (567.2 ps): the stamp unit's
  ``cur_at_stamp`` through the handshake select into the group terms of the
  next departure and into ``wire_free``.
- ``qstate`` (549.7 ps): the feedback FIFO read pointer through the arrival
  mark lookup.
- ``calc`` and ``calc_activate`` (563.5 ps): the bucket-point candidates into
  the clamp flags of stage 2.

No array built from flops is above the flow's 4,096-bit limit in either build
(``build/synth/flop_arrays.txt``). The largest are heap level 4 (8 x 484
bits per class) and the feedback FIFO of the queue state table (16 x 235
bits).

The reduced build is still too large for the layout flow in two places, the
scheduler and the group limiter (125,330 cells, run by hand). Its class heaps went from
105,347 to 53,925 cells each, which is not enough for four of them, so the
scheduler is listed in ``doc/known_issues.rst``. The section below gives the
breakdown.

Several units hold more flops than the state they keep, because buffers,
pipeline copies and bitmaps are built from flops while the per-queue state
sits in RAM macros:

- Each class heap keeps its root and the flop levels in flops, and every RAM
  level registers the node of its stage and its last write (see below).
- ``qstate`` has the three per-queue flag vectors (``entry_out``,
  ``arrival_mark`` and ``commit_pending``, 24,576 flops at full size), the
  feedback FIFO (16 x 235 bits), the ten-entry activation park and the
  operation shadow of the calculator pipeline.
- ``wheel`` has three occupancy bitmaps of one bit per slot (12,288 flops at
  full size, 6,144 in the reduced build), each with its own set and clear
  logic.
- ``calc`` and ``calc_activate`` keep no per-queue state. Their 5,678 flops
  each are the registers of the six pipeline stages, which carry the whole
  operation from stage to stage.

Full size with the commit search rebuilt
----------------------------------------

``make synth`` on commit ``cdf2550`` of the main line (the commit search
rebuilt as a select tree, and the run interfaces declared but not used), with
three parts at a time on a loaded machine, took about 100 minutes. The worst
slack is -613.1 ps and the total -35,363.7 ps, at 149 endpoints, all in the
group limiter. Every other unit meets timing.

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

The failing endpoints are the ``owed`` registers of the two projection copies
(98 in admission, 51 in return). The path starts at the group commit's ready
flop, whose inverted copy drives 27 loads (798 ps), and then runs through the
selection of the charges to count and an adder chain into ``owed``.

Reduced build on the same RTL
-----------------------------

``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f`` on commit ``f5fa6e0`` (the
same RTL as above apart from documents) took about 15 minutes with two parts
at a time. The worst slack is -76.6 ps and the total -134.1 ps, at three
``owed`` registers of the group projection, on the path described above.

=============  ========  ======  ======  =========  ==========
Unit           Cells     Flops   Macros  RAM bits   Slack (ps)
=============  ========  ======  ======  =========  ==========
calc           28,499    5,754   0       0          617.8
calc_activate  28,499    5,754   0       0          617.8
desc_store     5,446     994     7       373,504    1,406.5
dispatch       40,051    6,395   1       4,464      414.1
group          125,206   21,155  54      431,360    -76.6
qstate         65,558    11,713  8       253,024    889.6
regs           7,821     1,516   5       73,088     1,223.1
sched          217,779   15,217  41      212,000    281.6
wheel          52,632    7,630   14      295,680    1,367.6
wire           1,759     146     0       0          467.2
total          573,253   76,275  130     1,643,120  -76.6
=============  ========  ======  ======  =========  ==========

Three units are above the 60,000 cells that one layout run can take: the
scheduler (its four class heaps have 53,814 to 53,925 cells each and the
scheduler's own logic 2,190), the group limiter and the queue state table.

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
and the queue number is the payload key. The proposal is in ``doc/architecture.rst``, section "Scheduler heap for the
reduced build (planned)".

