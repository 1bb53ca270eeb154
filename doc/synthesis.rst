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

The full-size figures were measured by ``make synth`` (Yosys and OpenSTA took
about 110 minutes together). The RTL was read at the start of that run, and
``cbtm_pkg.sv``, ``cbtm_sched.sv`` and ``cbtm_sched_heap.sv`` have changed
since, so the scheduler figures must be measured again. That run used an
earlier revision of ``syn/synth.tcl`` which named the nine original units, so
``u_calc_activate`` was flattened into ``cbtm_top``. Its paths are still
reported under its own name, because the report groups endpoints by instance
prefix. The reduced build (``rtl/cbtm_reduced.f``) went through the current
scripts with the commands that ``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f``
runs, in about 25 minutes.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Full size
     - Reduced build
   * - cells
     - 2,246,963
     - 913,972
   * - flops
     - 326,527
     - 147,528
   * - RAM macros
     - 87 of 29 shapes
     - 39 of 24 shapes
   * - area, total
     - 1.897 mm2
     - 0.189 mm2
   * - area, RAM stand-ins
     - 1.596 mm2
     - 0.062 mm2
   * - worst slack
     - -819.2 ps
     - -718.4 ps
   * - total negative slack
     - -52,692 ps
     - -73,898 ps

Worst slack per unit of the full-size design at the slow corner, 3,125 ps:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Failing endpoints
     - Worst path
   * - ``dispatch``
     - -819.2
     - 255
     - ``m_axis_disp_tready`` to ``disp.tdata``
   * - ``wire``
     - -393.0
     - 39
     - ``m_axis_disp_tready`` to ``wire_free``
   * - ``wheel``
     - -220.4
     - 19
     - ``release_slot`` to ``u_scan.budget``
   * - outputs
     - -22.7
     - 1
     - ``m_axis_disp_tready`` to ``dep_valid``
   * - ``group``
     - 463.9
     - 0
     - ``commit_s_point`` to the write data of the state check RAM
   * - ``calc_activate``
     - 495.2
     - 0
     - ``cand_frac`` to ``s2_moved_ceil_bias``
   * - ``calc``
     - 506.0
     - 0
     - ``cand_frac`` to ``s2_clamp``
   * - ``qstate``
     - 777.5
     - 0
     - ``u_wheel/scan_point`` to ``u_route.u_wheel_fifo.count``
   * - ``desc_store``
     - 1,240.4
     - 0
     - ``p1_queue`` to ``u_free.rd_ptr``
   * - ``sched``
     - 1,255.2
     - 0
     - heap ``child_last_addr`` to the write data of a heap RAM
   * - ``regs``
     - 1,536.7
     - 0
     - ``u_desc_store/u_act_fifo.rd_ptr`` to ``axil.bresp``

The failing paths are the same in both builds:

- ``dispatch``: the DMA ready input arrives at 1,250 ps, forms the output
  handshake, updates the group recurrence in ``u_stamp`` (``e_new``,
  ``next_group_eligible``) and loads the next command word (``disp.tdata``)
  in the same cycle. All 255 failing endpoints are behind
  ``m_axis_disp_tready``.
- ``wire``: the same handshake drives ``wire_link.launch_valid`` into the wire
  unit, which selects the launch time and adds the wire length to form
  ``wire_free``. The 48-bit add starts after about 700 ps of handshake and
  stamp logic and takes about 1.5 ns.
- ``wheel``: inside ``u_scan`` the registered release slot selects a word of
  the occupancy bitmap (about 200 loads, driven through an abc buffer chain of
  about 1.1 ns). A find-first-set gives the candidate distance, which is
  compared with the budget limit and subtracted in
  ``budget <= budget + horizon_step - advance``, all in one cycle (75 cells).
- outputs: ``m_axis_disp_tready`` reaches the ``dep_valid`` output through the
  handshake and a buffer chain, a port-to-port path that gets 625 ps.

The dispatch and wire paths must be pipelined, for example by computing both
departure candidates ahead of the handshake and registering ``dep_valid``, and
the scan loop of the wheel must be split before the design can meet 320 MHz.
They are listed in ``doc/known_issues.rst``.

Arrays built from flops above the flow's 4,096-bit limit
(``build/synth/flop_arrays.txt``, full-size widths, all of them also above the
limit in the reduced build):

- heap level 5 of every class (``g_store[5].g_flops.mem``), 16 x 488 bits
- the two route FIFOs of ``cbtm_qstate``, 20 x 251 bits each
- ``slots`` in ``cbtm_dispatch``, 8 x 522 bits

Units of the reduced build
--------------------------

These figures were measured by
``make synth SYNTH_FILELIST=rtl/cbtm_reduced.f SYNTH_JOBS=2`` at commit
``3175a3e`` (256 queues, 64 groups, four classes, 4,096 descriptors, 4,096
wheel slots per level). It took 26 minutes on a shared machine with other
builds running. A layout run on ASAP7 needs about 18 GB for 60,000 cells, so
every unit must stay below that figure to be placed and routed on its own.
The scheduler, the queue state table and the wheel do not.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - RAM macros
     - RAM bits
     - Area (um2)
     - Worst slack (ps)
   * - ``calc``
     - 27,610
     - 5,624
     - 0
     - 0
     - 4,453
     - 507.7
   * - ``calc_activate``
     - 27,329
     - 5,624
     - 0
     - 0
     - 4,414
     - 524.6
   * - ``desc_store``
     - 4,662
     - 875
     - 7
     - 373,504
     - 16,345
     - 1,415.5
   * - ``dispatch``
     - 43,154
     - 7,830
     - 0
     - 0
     - 6,372
     - -808.4
   * - ``group``
     - 13,497
     - 1,719
     - 3
     - 23,104
     - 2,884
     - 632.2
   * - ``qstate``
     - 93,332
     - 17,375
     - 4
     - 240,896
     - 23,406
     - 801.8
   * - ``regs``
     - 4,942
     - 878
     - 2
     - 40,320
     - 2,403
     - 1,505.5
   * - ``sched``, with its heaps
     - 614,379
     - 93,801
     - 9
     - 264,192
     - 94,176
     - 1,410.4
   * - ``sched`` alone
     - 2,187
     - 109
     - 1
     - 92,160
     - 4,110
     -
   * - each class heap
     - 153,048
     - 23,423
     - 2
     - 43,008
     - 22,517
     -
   * - ``wheel``
     - 85,658
     - 13,690
     - 14
     - 567,104
     - 35,896
     - -270.7
   * - ``wire``
     - 1,794
     - 179
     - 0
     - 0
     - 239
     - -416.5
   * - logic in ``cbtm_top``
     - 3
     - 1
     - 0
     - 0
     - 0.5
     - 1,688.0
   * - total
     - 916,360
     - 147,596
     - 39
     - 1,509,120
     - 190,588
     - -808.4

Several units hold far more flops than the state they keep, because buffers,
pipeline copies and bitmaps are built from flops while the per-queue state
sits in RAM macros:

- Each class heap keeps 256 entries of 104 bits (due date, tie stamp and
  queue), about 26,600 bits, but has 23,423 flops next to 43,008 RAM bits.
  Levels 1 to 5 are flops (``FLOP_LEVELS``), 31 sibling-pair words of 448 bits
  or 13,888 flops. Every level below the root also registers a whole word
  twice, once as the stage input (``stage_word``) and once as the last write
  kept for forwarding (``last_word``), which adds about 6,300 flops, and the
  flop levels register their read data (2,240 flops). The tree is
  ``$clog2(NUM_QUEUES / 2 + 1)`` = 8 levels deep, which gives 510 item places
  for 256 entries.
- ``qstate`` keeps its per-queue state in four RAM macros, and most of its
  flops are buffers whose depth follows the calculator latency and
  ``FEEDBACK_DEPTH`` rather than the queue count: the two route FIFOs
  (``u_route.u_wheel_fifo`` and ``u_route.u_group_fifo``, 20 x 242 bits each,
  9,680 flops), the feedback FIFO (``fb_slots``, 16 x 235 bits) and the
  operation shadow of the calculator pipeline (``pipe_meta``, 1,584 bits). The
  three per-queue flag vectors (``entry_out``, ``arrival_mark`` and
  ``commit_pending``) are also flops, 768 in this build and 24,576 at full
  size.
- ``wheel`` has 13,690 flops for 320 nodes. The occupancy bitmaps of its three
  levels take 3 x 4,096 of them, and they scale with the slots per level, not
  with the number of queues. Each bit also has its own set and clear logic and
  sits behind a 4,096-way read select.
- ``dispatch`` holds eight waiting commands of 513 bits (``slots``, 4,104
  flops), the entry carried through its check latency (``lookup_entry``, 968
  bits) and eight popped descriptors (552 bits).
- ``calc`` and ``calc_activate`` keep the per-queue times in ``qstate``. Their
  5,624 flops each are mostly the registers of the six pipeline stages, which
  carry the whole operation from stage to stage.
