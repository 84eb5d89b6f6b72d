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

Measured with ``make synth`` on the RTL of commit ``4e13d57`` (``rtl.sha256`` digest ``cb47973c``). Area is left
out, ``stat_mgo_rx_core.txt`` and ``stat_mgo_ofdmrx.txt`` give it per module. Slack is the worst setup slack of
the paths that end in the unit. The four receivers time identically because they share one netlist and see the
same constraints, so one column is given. No endpoint fails.

.. list-table::
   :header-rows: 1
   :widths: 40 14 12 10 24

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack (ns)
   * - ``u_cfg``
     - 13,650
     - 3,351
     - 1
     - 4.82
   * - ``u_seq``
     - 6,491
     - 988
     - 0
     - 3.54
   * - ``u_ingress``
     - 7,331
     - 520
     - 0
     - 5.95
   * - ``u_detect``
     - 19,674
     - 2,692
     - 0
     - 4.11
   * - ``u_derot``
     - 15,177
     - 1,105
     - 0
     - 6.04
   * - ``u_finetime``
     - 129,680
     - 7,338
     - 1
     - 2.10
   * - ``u_fft``
     - 17,857
     - 1,257
     - 4
     - 2.94
   * - ``u_chanest``
     - 11,801
     - 1,203
     - 0
     - 4.84
   * - ``u_store``
     - 3
     - 0
     - 1
     - 10.13
   * - ``u_pilot``
     - 16,395
     - 1,036
     - 0
     - 4.37
   * - ``u_eq``
     - 36,574
     - 1,958
     - 0
     - 3.20
   * - ``u_egress``
     - 12,534
     - 3,201
     - 0
     - 5.31
   * - ``u_core_reset``
     - 3
     - 2
     - 0
     - 12.07
   * - Receiver's own cells (clock gates, selects)
     - 62
     - 0
     - 0
     - 8.13
   * - One receiver
     - 287,232
     - 24,651
     - 7
     - 2.10
   * - Quad's own logic (reset synchronizer, APB select)
     - 51
     - 2
     - 0
     - 12.07
   * - Quad
     - 1,148,979
     - 98,606
     - 28
     - 1.10
   * - Paths from input ports
     -
     -
     -
     - 1.14
   * - Paths to output ports
     -
     -
     -
     - 1.10

The macros of a receiver are ``RM_IHPSG13_1P_1024x8`` (tone map), four ``RM_IHPSG13_1P_256x64`` (FFT banks),
``RM_IHPSG13_1P_1024x64`` (estimate store) and ``RM_IHPSG13_1P_64x64`` (fine timing's raw line). The worst hold
slack is −0.73 ns with ideal clocks and was not analysed further, because hold is repaired after clock tree
synthesis.

Every unit keeps at least 1.9 ns of setup slack, the margin reserved for layout. Fine timing is the closest at
2.10 ns, on its correlator multiplier. Its cell count is far above its budget of 40,000: 69,000 of its cells are
buffers that the mapping adds because the unit's area puts it in the Liberty's largest wire-load class. The
receiver as a whole is above the aim of 150,000 cells, mostly because of fine timing.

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
       ``RM_IHPSG13_1P_1024x8`` in ``mgo_cfg``, one ``RM_IHPSG13_1P_64x64`` in ``mgo_finetime``, and these plus
       ``RM_IHPSG13_1P_1024x64`` in ``mgo_rx_core``. Macros are placed by the flow with a 20 µm halo
   * - Corners
     - ``slow`` (1.08 V, 125 °C) and ``fast`` (1.32 V, −40 °C, macros at −55 °C), both timed in every repair step
   * - Floorplan
     - 40 % utilization from the synthesized area, 0.60 placement density, 20 µm between die and core
   * - Power grid
     - The platform's grid (TopMetal1 and TopMetal2 ring and stripes, Metal1 rails) and Metal5 stripes across
       each macro that join its Metal4 ``VDD!``, ``VDDARRAY!`` and ``VSS!`` pins to TopMetal1
   * - Repair
     - Setup to zero slack and hold to a 0.2 ns margin at the fast corner, on every violating endpoint
   * - Reports
     - A hook after floorplan, detailed placement, CTS, global route and the final report records the worst
       slack and TNS of setup at the slow corner and of hold at the fast corner, because the flow's own metrics
       take the worst of both corners

Note that the floorplan is sized from the area after synthesis, which still holds the buffers that abc inserts.
The flow removes them during global placement, so a unit with many of them ends well below 40 % (the equalizer at
22 %).

Results
~~~~~~~

Measured with ``make pnr`` on the RTL of commit ``8bd7680`` at 12.5 ns. Slack is the worst setup slack at the slow
corner and the worst hold slack at the fast corner unless the row says otherwise. Cells after the stage count
every standard cell, taps and clock buffers included. The antenna figure after global route is the flow's own
check on the global routes. The sequencer's CTS row was taken by running ``syn/flow/corners.tcl`` on its CTS
database, because those stages ran before the corner report was added, and its global route row gives the flow's
own figures, the worst of both corners. Utilization counts the macros.

.. list-table::
   :header-rows: 1
   :widths: 14 14 12 11 13 11 13 12

   * - Top
     - Stage
     - Cells after the stage
     - Utilization
     - Worst setup slack (ns)
     - Setup TNS (ns)
     - Worst hold slack (ns)
     - DRC, antenna
   * - ``mgo_seq``
     - CTS
     - 7,322
     - 43.2 %
     - 3.20
     - 0.00
     - 0.20
     - not routed
   * - ``mgo_seq``
     - Global route
     - 7,323
     - 43.2 %
     - 2.98 (both corners)
     - 0.00
     - 0.21 (both corners)
     - 0 antenna nets
   * - ``mgo_seq``
     - Finish
     - 7,323
     - 43.2 %
     - 3.22
     - 0.00
     - 0.18
     - 0 DRC, 0 antenna nets
   * - ``mgo_eq``
     - CTS
     - 40,418
     - 22.2 %
     - 2.20
     - 0.00
     - 0.20
     - not routed
   * - ``mgo_eq``
     - Global route
     - 40,430
     - 22.2 %
     - 1.42
     - 0.00
     - 0.21
     - 0 antenna nets
   * - ``mgo_fft``
     - CTS
     - 23,869, 4 macros
     - 38.4 %
     - 1.73
     - 0.00
     - 0.20
     - not routed

The sequencer is routed with no router DRC violation and no antenna violation, and setup is met at the slow
corner. Its hold slack at the fast corner is 0.18 ns on a register path inside the unit, so hold is met but the
0.2 ns margin is not, and ``make pnr`` fails on it. The hold repair reaches 0.21 ns on global routes, and the
extracted wires after detailed route take 0.03 ns of it. The equalizer's detailed route was stopped during pin
access, to free the cores for the FFT, and has no DRC figure. The FFT floorplan placed its four macros and built
the macro power grid, and the FFT meets setup and the hold margin after its clock tree.

Cells per unit in the flow's synthesis (``make pnr PNR_STAGE=synth``) are compared with ``make synth`` below. The
flow's abc inserts buffers for its own load model, and the flow removes them during global placement (the
equalizer drops from 72,173 cells to 39,989, taps included), so the count without buffers is the closer measure of
a unit's size.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Unit
     - Flow synthesis
     - Of which buffers
     - Without buffers
     - ``make synth``
   * - ``mgo_cfg``
     - 12,341
     - 1,445
     - 10,896
     - 13,650
   * - ``mgo_seq``
     - 6,680
     - 840
     - 5,840
     - 6,491
   * - ``mgo_ingress``
     - 9,467
     - 1,336
     - 8,131
     - 7,331
   * - ``mgo_detect``
     - 28,341
     - 8,518
     - 19,823
     - 19,674
   * - ``mgo_derot``
     - 19,127
     - 2,696
     - 16,431
     - 15,177
   * - ``mgo_finetime``
     - 147,715
     - 78,225
     - 69,490
     - 129,680
   * - ``mgo_fft``
     - 27,405
     - 7,727
     - 19,678
     - 17,857
   * - ``mgo_chanest``
     - 15,888
     - 2,186
     - 13,702
     - 11,801
   * - ``mgo_pilot``
     - 20,774
     - 3,013
     - 17,761
     - 16,395
   * - ``mgo_eq``
     - 72,173
     - 37,906
     - 34,267
     - 36,574
   * - ``mgo_egress``
     - 10,115
     - 1,435
     - 8,680
     - 12,534

Units not laid out
~~~~~~~~~~~~~~~~~~

The runs below are missing. Each is listed with its reason, and none of them has been replaced by a smaller or
relaxed run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Top
     - Reason
   * - ``mgo_rx_core``
     - The run through CTS was stopped in synthesis after 80 minutes, because abc received about a tenth of a core
       on the shared machine and placement of the whole receiver could not have finished. Paths between units are
       therefore not timed after placement
   * - ``mgo_finetime``
     - 129,680 cells in ``make synth`` and 147,715 in the flow's synthesis, far past the 40,000 cells above which
       a unit is not laid out whole
   * - ``mgo_eq``
     - Detailed route was stopped during pin access after 2 hours 40 minutes of the run, because it could not have
       finished in the time left, and its cores were given to the FFT
   * - ``mgo_fft``
     - Stopped after CTS for lack of time, so the routing to the macros is not exercised
   * - ``mgo_detect``, ``mgo_pilot``, ``mgo_derot``, ``mgo_cfg``, ``mgo_egress``, ``mgo_chanest``,
       ``mgo_ingress``
     - Not started, for lack of time. The machine was shared, and each flow ran at 20 to 60 % of its four cores,
       so the sequencer, 7,300 cells, took 174 minutes from synthesis to the end of the flow, 147 of them in
       detailed route. Their flow synthesis is in the table above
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
