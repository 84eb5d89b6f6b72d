Synthesis and timing
====================

The quad (``mgo_ofdmrx``, four receivers with the APB select and the reset synchronizer) is synthesized for IHP
SG13G2 with Yosys and timed with OpenSTA at 80 MHz (12.5 ns) at the slow corner (1.08 V, 125 °C). You run both
with ``make synth``, and ``make synth SYNTH_TOP=mgo_rx_core`` runs one receiver alone. The target is not part of
CI. It prints the cell, flop and macro counts of every unit, the worst setup slack of every unit of every
receiver and of the ports, and one table of all of them. It writes its reports to ``build/synth/<top>/`` and fails
when the setup slack is negative. On an 8-core machine the quad takes about 13 minutes of synthesis and 2 minutes
of timing, and one receiver about 12 and 1.

Flow
----

The receiver is synthesized once. The quad's own logic is then synthesized with the four receivers read as black
boxes, and OpenSTA links the quad netlist to four instances of the receiver netlist, so that every cell of the quad
is mapped and timed. Nothing is optimized across a receiver's ports, as nothing is across a unit's.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Setting
   * - Read
     - ``read_slang`` on ``rtl/mgo_ofdmrx.f`` with ``MGO_IHP_MACROS`` and ``MGO_IHP_CELLS``, so every RAM of more
       than 4,096 bits becomes an SG13G2 SRAM macro and every clock gate an ``sg13g2_lgcp_1``. Cells and macros
       are read from their slow-corner Liberty files as black boxes
   * - Hierarchy
     - Every unit instantiated by ``mgo_rx_core`` is kept as a module, and everything below it is flattened into
       the unit. Logic is therefore not optimized across unit boundaries
   * - Word level
     - ``synth`` with Booth multipliers, Kogge-Stone carry chains and no resource sharing
   * - Flops
     - ``dfflibmap`` with ``sg13g2_stdcell_slow_1p08V_125C``
   * - Logic
     - ``abc`` with a 12,500 ps target, an ``sg13g2_buf_4`` driver and a 6 fF load: delay-driven mapping, then
       buffering and sizing
   * - Quad
     - ``read_slang`` of ``mgo_ofdmrx`` with ``--blackboxed-module mgo_rx_core``, then the same mapping
   * - Timing
     - OpenSTA with ``syn/mgo.sdc``, slow-corner Liberty of cells and macros, ideal clocks, no wire load

Note that the default ``abc`` script of Yosys was replaced because its SAT sweeping ran for more than 15 minutes
on the pilot unit without finishing. Resource sharing was turned off because it had not finished on the fine
timing unit after 15 minutes.

Constraints
-----------

Every input port except ``clk`` carries the input delays below, ``rst_n`` and ``test_en`` included, and every
output port carries the output delays. The SDC contains no timing exception.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 12.5 ns
     - The single system clock of 80 MHz
   * - Input delay, max
     - 3.75 ns (30 %)
     - Logic and wiring of the neighbouring SoC block, which is registered on the same clock
   * - Input delay, min
     - 1.25 ns (10 %)
     - Earliest change of an input after the edge
   * - Output delay, max
     - 3.75 ns (30 %)
     - Logic and wiring in the neighbouring block before its flops
   * - Output delay, min
     - 0 ns
     - No hold margin is asked for by the capturing flop outside
   * - Input drive, output load
     - ``sg13g2_buf_4``, 6 fF
     -

Recovery and removal are not checked in the unit results, because the reset tree is not buffered before
placement. They are listed in ``recovery.txt``.

Results
-------

Measured with ``make synth`` on the RTL whose ``rtl.sha256`` digest begins ``a19c164a``. Area is left out,
``stat_mgo_rx_core.txt`` and ``stat_mgo_ofdmrx.txt`` give it per module. Slack is the worst setup slack of the
paths that end in the unit, the worst of the four receivers. The receivers share one netlist, and only the
configuration unit differs between them (4.47 to 4.77 ns) because of the APB select. No endpoint fails.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 10 24

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ns)
   * - ``u_cfg``
     - 13,619
     - 3,358
     - 1
     - 4.47
   * - ``u_seq``
     - 6,640
     - 988
     - 0
     - 3.65
   * - ``u_ingress``
     - 10,909
     - 436
     - 0
     - 3.03
   * - ``u_detect``
     - 29,626
     - 2,927
     - 0
     - 3.11
   * - ``u_derot``
     - 16,118
     - 1,129
     - 0
     - 5.34
   * - ``u_finetime``
     - 209,315
     - 11,519
     - 1
     - 1.50
   * - ``u_fft``
     - 17,647
     - 1,225
     - 4
     - 2.79
   * - ``u_chanest``
     - 11,805
     - 1,208
     - 0
     - 4.87
   * - ``u_store``
     - 3
     - 0
     - 1
     - 10.15
   * - ``u_pilot``
     - 15,748
     - 1,036
     - 0
     - 4.37
   * - ``u_eq``
     - 37,842
     - 1,966
     - 0
     - 3.59
   * - ``u_egress``
     - 5,833
     - 1,238
     - 2
     - 4.41
   * - ``u_core_reset``
     - 6
     - 2
     - 0
     - 12.07
   * - Receiver's own cells (clock gates, selects)
     - 61
     - 0
     - 0
     - 8.08
   * - One receiver
     - 375,172
     - 27,032
     - 9
     - 1.50
   * - Quad's own logic (reset synchronizer, APB select)
     - 52
     - 2
     - 0
     - 12.07
   * - Quad
     - 1,500,740
     - 108,130
     - 36
     - 1.06
   * - Paths from input ports
     -
     -
     -
     - 1.27
   * - Paths to output ports
     -
     -
     -
     - 1.06

The macros of a receiver are ``RM_IHPSG13_1P_1024x8`` (tone map), four ``RM_IHPSG13_1P_256x64`` (FFT banks),
``RM_IHPSG13_1P_1024x64`` (estimate store), ``RM_IHPSG13_1P_64x64`` (fine timing's raw line) and two
``RM_IHPSG13_2P_64x32`` (the egress tone FIFO). The worst hold slack is −0.73 ns with ideal clocks and was not
analysed further, because hold is repaired after clock tree synthesis.

Every unit but fine timing keeps at least 1.9 ns of setup slack, the margin reserved for layout. Fine timing has
1.50 ns, short of that margin. Its worst paths run from the edge search's leaf flags through three levels of
16-bit compare and select of the span maxima to ``u_edge.group_max_q`` (1.50 ns), where the mapping puts a chain
of about a dozen buffers on each select, and from the sequencer's derotator start, through a gate with 64
loads that is not buffered before placement, to the correlator array's ``fetch_slot_q`` (1.51 ns). Which of these
paths is worst moves with the mapping: the same logic written differently has moved the unit's figure by up to
0.37 ns in ``make synth SYNTH_TOP=mgo_rx_core``. Splitting the span maximum tree into three registered stages
raised the edge path to 3.38 ns there but left the unit at 1.58 ns on the candidate's count, behind a
configuration flop with a fanout of 143, so it was not adopted. Fine timing's cell count is far above its
budget of 40,000, mostly buffers that the mapping adds because the unit's area puts it in the Liberty's largest
wire-load class. The receiver as a whole is above the aim of 150,000 cells, mostly because of fine timing.

Limits
------

The numbers come from a netlist without placement, so wire capacitance and resistance are missing and the clock
is ideal. The mapping inserts a buffer after most cells, which makes most paths longer than sizing after placement
will. Only the slow corner was
timed. The layout below times both corners with placed cells and clock trees.

Layout
------

The receiver and its units are laid out with the stock OpenROAD flow (OpenROAD-flow-scripts) on IHP SG13G2, from
one configuration (``syn/flow/config.mk``) and the SDC above. You choose the top and the last stage:

.. code-block:: console

   make pnr PNR_DESIGN=mgo_eq PNR_STAGE=finish
   make pnr PNR_DESIGN=mgo_rx_core PNR_STAGE=cts

``PNR_DESIGN`` is ``mgo_rx_core`` (the default) or the module of one of its units, and ``PNR_STAGE`` is
``synth``, ``floorplan``, ``place``, ``cts``, ``route`` or ``finish`` (the default). The flow runs in ``build/pnr/<top>/``
(``PNR_DIR``) on ``nproc`` cores (``PNR_CORES``), and ``PNR_FLOW_ARGS`` passes extra settings to the flow. A unit
laid out alone has its own ports as the top-level ports, so every unit port carries the input and output budgets
of the SDC. The target is not part of CI.

When the flow ends, ``syn/pnr_table.py`` reads the flow's synthesis report and the metrics of the last stage and
prints one table: cells after synthesis, standard cells and macros after the stage, cell area, utilization, worst
setup slack and TNS at the slow corner, worst hold slack and TNS at the fast corner, and, after routing, the router's
DRC count and the nets with antenna violations. It fails when a report or a figure in it is missing or does not
parse, when setup slack is negative, when hold slack is below the 0.2 ns hold margin, and when a routed run has a
DRC or antenna violation.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Setting
   * - Synthesis
     - The flow's own Yosys script, with ``read_slang``, ``MGO_IHP_MACROS`` and ``MGO_IHP_CELLS``,
       ``-noabc`` on the word-level pass and abc at 12.5 ns. In the receiver run every unit is kept as one module,
       so that the synthesis report counts each unit, and nothing is optimized across unit ports
   * - Memories
     - Arrays up to 8,192 bits are accepted, because the flow counts constant tables as memories and the FFT
       twiddle table (512 × 16) and the fine timing reciprocal table (256 × 17) exceed 4,096 bits. Both map to
       logic. Every RAM of more than 4,096 bits is an SRAM macro behind ``mgo_sram_sp``
   * - Macros
     - The views of the macros that the top holds: four ``RM_IHPSG13_1P_256x64`` in ``mgo_fft``, one
       ``RM_IHPSG13_1P_1024x8`` in ``mgo_cfg``, one ``RM_IHPSG13_1P_64x64`` in ``mgo_finetime``, two
       ``RM_IHPSG13_2P_64x32`` in ``mgo_egress``, and these plus ``RM_IHPSG13_1P_1024x64`` in ``mgo_rx_core``.
       Macros are placed by the flow with a 20 µm halo
   * - Corners
     - ``slow`` (1.08 V, 125 °C) and ``fast`` (1.32 V, −40 °C, macros at −55 °C), both timed in every repair step
   * - Floorplan
     - 40 % utilization from the synthesized area, 0.60 placement density, 20 µm between die and core. The core
       is square, except in ``mgo_egress``, whose core is half as high as it is wide, because the two-port macros
       are 703 µm wide and do not fit a square core of that area with their halo
   * - Power grid
     - The platform's grid (TopMetal1 and TopMetal2 ring and stripes, Metal1 rails) and Metal5 stripes across
       each macro that join its Metal4 ``VDD!``, ``VDDARRAY!`` and ``VSS!`` pins to TopMetal1
   * - Global routing
     - Metal2 to Metal5 at their full track capacity. The platform derates every layer by 5 %, which left the FFT
       one track short in three routing cells at the SRAM pin edges while it used 13 % of the tracks, and the
       global router stops on any overflow
   * - Repair
     - Setup to zero slack, and hold at the fast corner to 0.3 ns, on every violating endpoint. The repair runs
       on global routes, and the detailed routes take a few tens of picoseconds from some hold paths, so the
       repair aims 0.1 ns above the 0.2 ns margin that ``make pnr`` checks (``MGO_HOLD_CHECK_MARGIN``). The
       repair may add buffers up to 50 % of the cell count (``syn/flow/repair.tcl``), because the resizer's
       default of 20 % stopped the egress at 990 hold buffers. In ``mgo_egress`` the repair on global routes is
       skipped, because the global router's incremental reroute in it stops with GRT-0183 (heap underflow in 3D
       maze routing, an open OpenROAD fault) on a net of the tone FIFO, so its hold is repaired at CTS only
   * - Reports
     - A hook after floorplan, detailed placement, CTS, global route and the final report records the worst
       slack and TNS of setup at the slow corner and of hold at the fast corner, because the flow's own metrics
       take the worst of both corners

Note that the floorplan is sized from the area after synthesis, which still holds the buffers that abc inserts.
The flow removes them during global placement, so a unit with many of them ends well below 40 % (the equalizer at
23 %).

Results
~~~~~~~

Measured with ``make pnr`` on the RTL of commit ``2a58467`` at 12.5 ns, at most two runs at a time with two or three
cores each on a shared machine. The sequencer, equalizer, FFT and receiver were floorplanned with the platform's
5 % layer derating, and the detector and the FFT's second global route at full track capacity. Slack is the worst
setup slack at the slow corner and the worst hold slack at the fast corner. Cells after the stage count every standard cell, taps, clock and hold buffers included, and utilization counts the
macros. The antenna figure after global route is the flow's own check on the global routes. Run time is from the
start of synthesis to the end of the last stage.

.. list-table::
   :header-rows: 1
   :widths: 13 12 12 10 11 10 11 12 9

   * - Top
     - Stage
     - Cells after the stage
     - Utilization
     - Worst setup slack (ns)
     - Setup TNS (ns)
     - Worst hold slack (ns)
     - DRC, antenna
     - Run time
   * - ``mgo_seq``
     - CTS
     - 8,395
     - 49.8 %
     - 3.20
     - 0.00
     - 0.300
     - not routed
     -
   * - ``mgo_seq``
     - Global route
     - 8,395
     - 49.8 %
     - 2.81
     - 0.00
     - 0.309
     - 0 antenna nets
     -
   * - ``mgo_seq``
     - Finish
     - 8,395
     - 49.8 %
     - 3.22
     - 0.00
     - 0.284
     - 0 DRC, 0 antenna nets
     - 91 min
   * - ``mgo_eq``
     - CTS
     - 42,309
     - 23.2 %
     - 1.93
     - 0.00
     - 0.300
     - not routed
     -
   * - ``mgo_eq``
     - Global route
     - 42,349
     - 23.3 %
     - 1.63
     - 0.00
     - 0.298
     - 0 antenna nets
     - 78 min, stopped
   * - ``mgo_fft``
     - CTS
     - 24,589, 4 macros
     - 38.8 %
     - 1.58
     - 0.00
     - 0.300
     - not routed
     - 14 min
   * - ``mgo_fft``
     - Global route
     - 24,911, 4 macros
     - 39.1 %
     - 1.32
     - 0.00
     - 0.301
     - 0 antenna nets
     - 22 min rerun from CTS, stopped
   * - ``mgo_detect``
     - CTS
     - 27,327
     - 42.0 %
     - 1.36
     - 0.00
     - 0.300
     - not routed
     - 11 min
   * - ``mgo_detect``
     - Global route
     - 27,356
     - 42.1 %
     - 0.51
     - 0.00
     - 0.300
     - 0 antenna nets
     - 32 min, stopped
   * - ``mgo_rx_core``
     - Global placement, stopped
     - 376,376 after floorplan, 7 macros
     - 40.2 %
     - not timed
     - not timed
     - not timed
     - not routed
     - 68 min, stopped

The sequencer meets setup, hold with the 0.2 ns margin, DRC and antenna after detailed route, and ``make pnr``
passes on it. Its hold slack falls from 0.309 ns on global routes to 0.284 ns after detailed route. The hold
repair to 0.3 ns adds 1,092 hold buffers at CTS, so the unit grows from 7,165 cells after placement to 8,395. A run on
the RTL of ``8bd7680`` that repaired hold to 0.2 ns had 7,322 cells after CTS and ended at 0.18 ns. Detailed route of
the sequencer took six iterations (5,387, 2,404, 2,119, 178, 2 and 0 violations), most of them spacing and shorts
on Metal2.

The equalizer meets setup and the hold margin on global routes with no antenna violation. Its detailed route was
stopped in pin access, because at the sequencer's rate it could not have finished in the time left, and the cores
were given to the receiver run. The FFT placed its four macros and meets setup and the hold margin after CTS.
The FFT's first global route stopped with three overflowing routing cells on Metal3 and Metal5 along the SRAM pin
edges, at 13 % of the tracks in use, under the platform's 5 % layer derating. Rerun from its CTS database at full
track capacity, the global route has no overflow, and the FFT meets setup and the hold margin on global routes. The
detector meets both on global routes as well, although its setup slack falls from 1.36 ns after CTS to 0.51 ns.
Both were stopped at the start of detailed route for lack of time.

The receiver run (``make pnr PNR_DESIGN=mgo_rx_core PNR_STAGE=cts``) finished synthesis in 22 minutes (373,376 cells,
142,620 of them buffers) and its floorplan in 7 minutes, and was stopped in global placement after 31 minutes. The
placer's routability loop had reverted to its snapshot six times with a weighted routing congestion of about 1.10
while the cell overflow swung between 0.38 and 0.55, so CTS could not have been reached in the time left. The
floorplan's timing is not quoted, because the flow removes the synthesis buffers before placement and leaves nets
with thousands of loads unbuffered (−216 ns of setup slack). Paths between units are therefore still not timed
after placement.

The ingress, egress and channel estimator were laid out later on the RTL of commit ``36a6549``, one run at a time
on three of eight shared cores. The ingress ran before the egress settings of the table above were added and reaches neither limit.
Run time is from the start of synthesis to the end of the last stage, and for the egress it is the sum of the
stages of its last attempt.

.. list-table::
   :header-rows: 1
   :widths: 13 12 12 10 11 10 11 12 9

   * - Top
     - Stage
     - Cells after the stage
     - Utilization
     - Worst setup slack (ns)
     - Setup TNS (ns)
     - Worst hold slack (ns)
     - DRC, antenna
     - Run time
   * - ``mgo_ingress``
     - CTS
     - 13,976
     - 37.9 %
     - 3.35
     - 0.00
     - 0.405
     - not routed
     -
   * - ``mgo_ingress``
     - Global route
     - 13,976
     - 37.9 %
     - 3.30
     - 0.00
     - 0.431
     - 0 antenna nets
     -
   * - ``mgo_ingress``
     - Finish
     - 13,976
     - 37.9 %
     - 3.61
     - 0.00
     - 0.408
     - 0 DRC, 0 antenna nets
     - 60 min
   * - ``mgo_egress``
     - CTS
     - 6,222, 2 macros
     - 46.2 %
     - 3.44
     - 0.00
     - 0.300
     - not routed
     -
   * - ``mgo_egress``
     - Global route
     - 6,239, 2 macros
     - 46.2 %
     - 1.93
     - 0.00
     - 0.316
     - 0 antenna nets
     -
   * - ``mgo_egress``
     - Finish
     - 6,251, 2 macros
     - 46.2 %
     - 2.64
     - 0.00
     - 0.283
     - 0 DRC, 0 antenna nets
     - 27 min
   * - ``mgo_chanest``
     - CTS
     - 15,768
     - 43.7 %
     - 2.27
     - 0.00
     - 0.300
     - not routed
     - 5 min
   * - ``mgo_chanest``
     - Global route
     - 15,777
     - 43.7 %
     - 1.33
     - 0.00
     - 0.305
     - 0 antenna nets
     - 12 min, stopped in detailed route at 68 min

``make pnr`` passes on both. The ingress has 14,773 cells after the flow's synthesis (2,129 buffers) and needs
37 hold buffers. Its detailed route took six iterations (11,023, 6,323, 6,147, 634, 22 and 0 violations).

The egress has 4,238 cells after the flow's synthesis (531 buffers), with its tone FIFO in the two macros. Before
the hold repair its only negative hold slack is at the macros' data inputs (−0.206 ns at the fast corner), but
1,264 endpoints lie under the 0.3 ns target, most of them flop-to-flop paths of the slot registers, so the repair
adds 1,277 buffers to 4,945 cells. Setup slack falls from 3.44 ns after CTS to 1.93 ns on global routes and is
2.64 ns after detailed route. The detailed route reached zero violations in five iterations, and again in four
after 12 antenna diodes were inserted. Three attempts stopped before the run in the table and led to the egress
settings above: macro placement (MPL-0006, the macro did not fit the square core), the hold repair at CTS
(RSZ-0060, the buffer limit) and the repair on global routes (GRT-0183).

The channel estimator has 15,110 cells after the flow's synthesis (2,052 buffers) and needs 1,235 hold buffers.
It meets setup and the hold margin after CTS and on global routes. Its detailed route reached zero violations
in six iterations (8,305, 3,778, 3,570, 258, 1 and 0), found one antenna violation and
inserted one diode, and was stopped in the reroute that follows, because the time for these runs had ended.

Cells per unit in the flow's synthesis are compared with ``make synth`` below. The flow figures are the units' own
modules in the receiver run above, which keeps every unit as one module. The flow's abc inserts buffers for its own
load model, and the flow removes them during global placement (the equalizer, laid out alone, drops from 74,879
cells after synthesis to 42,309 after CTS, taps and hold buffers included), so the count without buffers is the
closer measure of a unit's size.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Flow synthesis
     - Of which buffers
     - Without buffers
     - ``make synth``
   * - ``mgo_cfg``
     - 12,663
     - 1,503
     - 11,160
     - 13,650
   * - ``mgo_seq``
     - 6,648
     - 814
     - 5,834
     - 6,491
   * - ``mgo_ingress``
     - 14,517
     - 2,006
     - 12,511
     - 7,331
   * - ``mgo_detect``
     - 29,731
     - 8,874
     - 20,857
     - 19,674
   * - ``mgo_derot``
     - 18,868
     - 2,658
     - 16,210
     - 15,177
   * - ``mgo_finetime``
     - 148,557
     - 78,648
     - 69,909
     - 129,680
   * - ``mgo_fft``
     - 22,408
     - 2,811
     - 19,597
     - 17,857
   * - ``mgo_chanest``
     - 15,353
     - 2,142
     - 13,211
     - 11,801
   * - ``mgo_pilot``
     - 20,182
     - 2,828
     - 17,354
     - 16,395
   * - ``mgo_eq``
     - 74,168
     - 38,899
     - 35,269
     - 36,574
   * - ``mgo_egress``
     - 10,213
     - 1,433
     - 8,780
     - 12,534

Units not laid out
~~~~~~~~~~~~~~~~~~

The runs below are missing or incomplete. Each is listed with its reason, and none of them has been replaced by a
smaller or relaxed run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Top
     - Reason
   * - ``mgo_rx_core``
     - Stopped in global placement, which did not converge in the time left (see above). Paths between units are
       not timed after placement
   * - ``mgo_finetime``
     - 129,680 cells in ``make synth`` and 148,557 in the flow's synthesis, far past the 40,000 cells above which
       a unit is not laid out whole
   * - ``mgo_eq``
     - Detailed route was stopped in pin access, because it could not have finished in the time left
   * - ``mgo_fft``, ``mgo_detect``
     - Stopped at the start of detailed route for lack of time, after global route
   * - ``mgo_chanest``
     - Stopped in the reroute after its antenna repair, with zero router violations before it, for lack of time.
       It meets setup and the hold margin on global routes, but ``make pnr`` has not checked it after detailed
       route
   * - ``mgo_pilot``, ``mgo_derot``, ``mgo_cfg``
     - Not started, for lack of time. The layouts run one at a time on three shared cores, and detailed route
       alone took 51 minutes for the ingress (14,000 cells). Their flow synthesis is in the table above
   * - ``u_store``, ``u_core_reset``
     - The estimate store is one macro and the reset synchronizer two flops. They are instances of the receiver,
       not units with a module of their own, and are laid out only in the receiver run


SRAM macro models
-----------------

Simulation of the macro path uses the project's own models of the SG13G2 single-port macros in ``dv/sram``, one
module per macro that ``mgo_sram_sp`` can select, and of the two-port macro ``RM_IHPSG13_2P_64x32_c2`` that
``mgo_sram_tp`` selects, with the port names and widths of the PDK's macro views. They
are written from the macro datasheets and follow these rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case at the rising edge of ``A_CLK``
     - Behaviour
   * - ``A_MEN`` low
     - No operation, ``A_DOUT`` holds
   * - ``A_MEN``, ``A_REN`` high, ``A_WEN`` low
     - Read, ``A_DOUT`` takes the word after the edge (one cycle of latency)
   * - ``A_MEN``, ``A_WEN`` high, ``A_REN`` low
     - Write of the bits whose ``A_BM`` bit is high, ``A_DOUT`` holds
   * - ``A_MEN``, ``A_WEN``, ``A_REN`` high
     - Write-through, ``A_DOUT`` takes the written bits and X on the masked bits
   * - ``A_MEN`` high, ``A_WEN`` and ``A_REN`` low
     - No operation

A bit that was never written reads as X, which Verilator turns into a random value. Each model stops the run with
``$error`` when ``A_BIST_EN`` is not 0 (BIST mode is not modelled), when ``A_DLY`` is not 1, when ``A_MEN`` is
unknown, or when ``A_WEN``, ``A_REN``, ``A_ADDR`` or, on a write, ``A_BM`` is unknown in an access. Setup, hold and
pulse widths are not modelled.

The two-port model applies the same rules to each port, without a bit mask or BIST pins. Both ports are sampled
on ``A_CLK``, which must equal ``B_CLK``. An access of one word by both ports in the same edge with a write on
either is an error and leaves X in the word and in the reading port's output, because the macro has no conflict
handling.

``dv/top_macros`` builds the top-level harness with ``MGO_IHP_MACROS`` and these models, and
``dv/sram/tb_sram_listen_bind.sv`` binds a checker into every macro that fails when its ``A_MEN`` (or ``B_MEN``) is
high, sampled on the free-running clock, while its receiver is in LISTEN with no packet open. For the egress
macros the egress must also be idle and no tone arriving, because they drain the last packet's tones after
the sequencer has returned to LISTEN. The runs ``e2e_quad_macros`` and
``multipath_quad_macros`` give each receiver one FFT size (128, 256, 512 and 1,024), ``latency_1024_macros``
runs 1,024 points alone, ``detect_3db_macros`` runs 200 packets at 128 points and ``mode_change_macros`` changes
one receiver from 128 to 512 points while the others receive at 256 and 1,024. The listen-power test is built
the same way.

Reports
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File in ``build/synth/<top>/``
     - Content
   * - ``summary.md``
     - The table above in Markdown
   * - ``units.txt``
     - Cells, flops and macros per module
   * - ``stat_<module>.txt``
     - Cell types and Liberty area per module of the receiver and of the quad netlist
   * - ``check_<module>.txt``
     - Yosys ``check -mapped`` of each netlist
   * - ``units_timing.txt``
     - Worst setup slack and failing endpoints per unit and receiver, and from and to the ports
   * - ``unit_paths.txt``
     - The three worst paths of every unit of every receiver in full
   * - ``endpoints.txt``
     - Worst slack of every endpoint with its start and end receiver and unit
   * - ``timing_summary.txt``
     - Worst and total negative setup slack, worst hold slack
   * - ``check_setup.txt``
     - Unclocked or unconstrained timing points, empty when there are none
   * - ``recovery.txt``
     - Worst recovery paths of the asynchronous resets
   * - ``rtl.sha256``
     - Digest of the RTL that was read, used by ``make listen-domains``
