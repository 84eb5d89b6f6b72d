Synthesis and timing
====================

One receiver (``mgo_rx_core``) is synthesized for IHP SG13G2 with Yosys and timed with OpenSTA at 80 MHz
(12.5 ns) at the slow corner (1.08 V, 125 °C). You run both with ``make synth``. The target is not part of CI.
It prints the cell and flop counts of every unit and the worst setup slack of every unit, writes its reports to
``build/synth/mgo_rx_core/``, and fails when the setup slack is negative. ``SYNTH_TOP=mgo_ofdmrx`` selects the
quad instead, which has not been run yet.

Flow
----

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
   * - Timing
     - OpenSTA with ``syn/mgo.sdc``, slow-corner Liberty of cells and macros, ideal clocks, no wire load

Note that the default ``abc`` script of Yosys was replaced because its SAT sweeping ran for more than 15 minutes
on the pilot unit without finishing. Resource sharing was turned off because it had not finished on the fine
timing unit after 15 minutes.

Constraints
-----------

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

The results below were measured with ``make synth`` on the design as it stood when the run started. Area is the
Liberty area of the cells and macros. Slack is the worst setup slack of the paths ending in the unit.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 10 14 12 14

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Slack (ns)
     - Failing endpoints
   * - ``u_cfg``
     - 13,541
     - 3,351
     - 1
     - 321,080
     - 4.91
     - 0
   * - ``u_seq``
     - 4,183
     - 724
     - 0
     - 70,183
     - 3.87
     - 0
   * - ``u_ingress``
     - 7,315
     - 520
     - 0
     - 94,942
     - 5.43
     - 0
   * - ``u_detect``
     - 36,249
     - 3,738
     - 0
     - 517,325
     - 2.18
     - 0
   * - ``u_derot``
     - 18,731
     - 2,333
     - 0
     - 280,938
     - 7.72
     - 0
   * - ``u_finetime``
     - 246,675
     - 8,902
     - 0
     - 2,496,828
     - −54.18
     - 3,833
   * - ``u_fft``
     - 17,858
     - 1,257
     - 4
     - 603,354
     - 3.05
     - 0
   * - ``u_chanest``
     - 36,277
     - 2,444
     - 0
     - 466,370
     - 4.21
     - 0
   * - ``u_store``
     - 3
     - 0
     - 1
     - 263,966
     - 11.14
     - 0
   * - ``u_pilot``
     - 87,571
     - 2,381
     - 0
     - 1,051,324
     - 0.30
     - 0
   * - ``u_eq``
     - 46,377
     - 3,362
     - 0
     - 593,945
     - 3.22
     - 0
   * - ``u_egress``
     - 12,090
     - 3,073
     - 0
     - 261,050
     - 5.45
     - 0
   * - Receiver
     - 526,935
     - 32,087
     - 6
     - 7,022,413
     - −54.18
     - 3,833

The macros are ``RM_IHPSG13_1P_1024x8`` (tone map), four ``RM_IHPSG13_1P_256x64`` (FFT banks) and
``RM_IHPSG13_1P_1024x64`` (estimate store), 0.69 mm² together. Paths that end in output ports have a worst slack
of 1.38 ns. The worst hold slack is −0.54 ns with ideal clocks and was not analysed further, because hold is
repaired after clock tree synthesis.

Paths to pipeline
-----------------

Every unit except fine timing meets 80 MHz at the slow corner before layout. The margins of the pilot unit and
of the APB read path are unlikely to survive wiring, and the fine timing unit fails by a wide margin.

- ``u_finetime``, −54.18 ns. The failures come from four control nets that the mapping left without buffers
  (the fanouts were read with ``report_checks -fields fanout`` on the netlist of ``make synth``).
  ``corr_valid`` drives 1,854 loads (9.8 pF, 42.5 ns) into ``best_q``, the candidate and state registers and
  ``u_edge.hist_q`` (1,280 endpoints, −37.3 ns). ``u_corr.reduced_valid_q1`` drives 1,526 loads and an
  inverter behind it another 1,529, into ``u_corr.sp_line_q`` and ``u_corr.lts_line_q`` (768 endpoints each,
  −38.6 ns). A decode of ``u_corr.slot_q`` drives 865 loads into ``u_corr.prod_q`` (672 endpoints, −27.2 ns)
  and ``u_corr.energy_q`` (128 endpoints, −23.7 ns). Register a copy of each of these enables for every
  correlator line, product bank and histogram bank, so that no copy drives more than about 64 loads, because
  even a buffer tree for 1,500 loads takes a sizeable part of the cycle. Two paths fail with smaller fanout:
  ``u_fine.norm_shift_q`` (131 loads) through the normalizing shift to ``ft_x_noise`` (−1.23 ns), and
  ``u_fine.pass_power_q`` (178 loads) to ``u_fine.mult_q`` (−0.08 ns). Their first net takes 4.3 ns and 3.2
  ns, so they will probably meet timing once buffered. Whether logic depth fails anywhere in the unit can only
  be seen after buffering. With 246,675 cells (2.5 mm²) the unit also holds nearly half of the receiver's
  cells, and its line storage should be reviewed.
- ``u_pilot``, +0.30 ns. From ``u_eq/eq_pilot_valid`` (99 loads, 1.9 ns) through the selection of
  ``rot_slope_d`` and the product ``angle_product = rot_slope_d * eq_pilot_tone`` to ``rot_angle_q1``, 28
  logic cells and 36 buffers. Register the selected slope a cycle ahead, or split the
  multiply into two register stages.
- ``u_detect``, +2.18 ns. From ``u_cfg/cfg_x_active`` (the lag) through the reciprocal table lookup
  ``recip_table[lag]``, the multiply by the angle and the rounding add to ``det_x_coarse_freq``. Register the
  looked-up reciprocal, which only changes on a commit.
- APB read, +1.38 ns to ``prdata``. The tone-map macro has a clock-to-output delay of 7.06 ns at the slow
  corner, and its output reaches ``prdata`` through two cells with 3.75 ns reserved outside. Register
  ``prdata`` and return ``pready`` a cycle later on table reads.
- ``u_fft`` (+3.05 ns) and ``u_eq`` (+3.22 ns). The tone-map macro output (7.06 ns) passes through the
  equalizer's tone logic into the FFT bank enable (``A_MEN``) and into ``eq_egr_pending``. Register the tone
  entry before it is decoded, which leaves a whole cycle for the decode.
- ``u_seq`` (+3.87 ns, from port ``hdr_length`` to ``captured_q``), ``u_chanest`` (+4.21 ns, the Newton step of
  ``u_sigma_recip``), ``u_cfg`` (+4.91 ns, from ``paddr`` to the LTS taps), ``u_egress``, ``u_ingress`` and
  ``u_derot`` have more than 3.8 ns of slack and need no change.

Limits
------

The numbers come from a netlist without placement, so wire capacitance and resistance are missing and the
clock is ideal. The mapping inserts a buffer after most cells, which makes most paths longer than sizing after
placement will, but it left the nets of more than 800 loads in the fine timing unit unbuffered. Only the slow
corner was timed. Layout was not run, and ``syn/flow/config.mk`` (layout of one receiver with
OpenROAD-flow-scripts) has not been tried. The quad was not synthesized. At about 527,000 cells per receiver
the design is far beyond a single layout run, so layout will have to go unit by unit.

Reports
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File in ``build/synth/<top>/``
     - Content
   * - ``units.txt``
     - Cells, flops and macros per module
   * - ``stat.txt``
     - Cell types and Liberty area per module
   * - ``units_timing.txt``
     - Worst setup slack and failing endpoints per unit
   * - ``unit_paths.txt``
     - The three worst paths of every unit in full
   * - ``endpoints.txt``
     - Worst slack of every endpoint with its start and end unit
   * - ``timing_summary.txt``
     - Worst and total negative setup slack, worst hold slack
   * - ``check_setup.txt``
     - Unclocked or unconstrained timing points, empty when there are none
   * - ``recovery.txt``
     - Worst recovery paths of the asynchronous resets
