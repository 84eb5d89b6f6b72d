Listen power
============

A listening receiver clocks only its sequencer, the APB interface, the input handshake and the detector. Every
other unit sits behind an ``mgo_clock_gate`` that stays closed until a trigger is taken, and the detector gates
each of its pipeline stages with the sample strobe and its delay line per bank of eight samples. The target is
that, averaged over 10\ :sup:`6` noise samples in listen, at most 5 % of the flop bits have their enable asserted
and no SRAM is enabled. The figure is measured on the quad with all four receivers listening.

Method
------

A flop bit counts as enabled in a cycle when the gated clock that feeds it pulses in that cycle. Flops on the
free-running clock count as enabled in every cycle. Gates inside the detector sit behind the detector gate, so
their gated clock pulses only when both are open. The enabled fraction is

.. math::

   f = \frac{B_\mathrm{free}\,C + \sum_g B_g\,P_g}{B\,C}

where C is the number of measured cycles, B\ :sub:`g` the flop bits behind gate g, P\ :sub:`g` the pulses of
that gate's clock in the C cycles, and B the flop bits of the whole quad.

**Flop bits per gate.** The bit counts come from the gate-level netlist that ``make synth`` writes for the quad.
The SRAM wrapper maps every RAM of more than 4,096 bits and the 64 × 64 raw-sample line of fine timing to SG13G2
macros, and every other RAM to flops. ``syn/flop_domains.py`` reads the receiver and quad netlists, follows the
clock pin of every flop up the hierarchy to the top-level ``clk`` or to the ``sg13g2_lgcp_1`` of a clock gate,
and writes ``dv/unit/listen_power/domains.txt``. The file is generated and committed. It records the SHA-256
digest of the RTL that was synthesized and, as comments, the free-running flop bits of each unit. A flop clocked
by any other net, a latch outside the clock gates, or a macro outside the SRAM wrapper stops the script with an
error. To regenerate the file after a design change, run:

.. code-block:: console

   make synth
   make listen-domains

**Pulses per gate.** The testbench ``dv/unit/listen_power`` is built with ``MGO_IHP_MACROS``, so the SRAM wrappers
hold the project's models of the SG13G2 macros (see the Synthesis and timing document, section SRAM macro models).
It binds a counter into every ``mgo_clock_gate``, every ``mgo_sram_sp`` and ``mgo_sram_tp`` and every macro model
of ``mgo_ofdmrx``, and the listen checker into every macro. A wrapper counts as an SRAM when it holds a macro model,
which is the rule the netlist follows, so the 64 × 64 line is counted although it holds exactly 4,096 bits. A
wrapper with several macros counts the bits of all of them, so the egress tone FIFO counts as 4,096 bits in two
64 × 32 macros, of which it uses 32 rows. The testbench
resets the quad in functional mode with ``test_en`` low, sets CTRL.ENABLE in every receiver and waits until all
four are in LISTEN. It then feeds each receiver its own complex Gaussian noise at one sample every 8 cycles
(10 MS/s at 80 MHz) for exactly 8 cycles per sample and counts the gated clock pulses in that window. SRAM
enables are sampled on the free-running clock from the end of reset on, because the FFT banks sit on a gated
clock. ``check.py`` reads the committed table, matches the gate and SRAM macro instances and sizes of the
simulation against those of the netlist, and computes f.

A run fails if f exceeds 5 %, if any SRAM is enabled after reset, if a trigger is taken or a receiver leaves
LISTEN (the figure would then not describe listening), if a gate or SRAM appears in only one of the netlist and
the simulation, or if any count is missing. When the table was synthesized from other RTL than the current
files, ``check.py`` prints a warning with both digests, and the figure then rests on the older flop counts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Stimulus
   * - ``listen_power``
     - 10\ :sup:`6` samples of 724 LSB rms per part on each receiver, every register at its reset value
       (QUANT_SHIFT = 9)
   * - ``listen_power_loud``
     - 10\ :sup:`6` samples of 2,000 LSB rms per part on each receiver, QUANT_SHIFT = 10 and every other register
       at its reset value

Results
-------

Measured with ``make test-listen_power`` on the committed RTL with the table generated from the same RTL. Both
runs give the same figure because no trigger was taken and the gates in listen follow only the sample strobe.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15

   * - Domain, four receivers
     - Flop bits
     - Enabled bits per cycle
     - Share of all flop bits
   * - Free-running clock (sequencers, APB, input handshakes, reset synchronizers)
     - 1,118
     - 1,118.0
     - 1.17 %
   * - Detector gates and their pipeline stage gates (the coarse-frequency, reload-window, fresh-mean and
       quantizer-shift gates among them stay closed), the packet DC estimate included
     - 3,508
     - 573.5
     - 0.60 %
   * - Detector delay lines, 32 banks each
     - 8,192
     - 32.0
     - 0.03 %
   * - Ingress sample registers
     - 128
     - 16.0
     - 0.02 %
   * - Gates closed in listen (ingress datapath, derotator and fine timing, FFT, channel estimator, pilot
       tracking, equalizer, egress, configuration registers and status, sequencer slots)
     - 82,820
     - 0
     - 0
   * - Total
     - 95,766
     - 1,739.6
     - 1.82 %

No SRAM macro was enabled, the 64 × 64 raw-sample lines of fine timing included, and the listen checker saw no
macro enable in 8 × 10\ :sup:`6` listening cycles per receiver. The egress tone FIFO is a two-port macro that may
still drain the tones of the last packet after the sequencer is back in LISTEN, so the listen checker applies to
it only while the egress is idle and the equalizer pushes no tone. In a listen run without packets it is never
enabled. Among the detector stages the metric product stage
(32 bits, open 7 cycles in 8) and the delay-line read stage (60 bits, open 3 cycles in 8) enable the most bits.
The block sums of the packet DC estimate (68 bits per receiver, open once per sample) add 34.0 enabled bits per
cycle, and its snapshots (64 bits, open once in 512 samples) less than 0.1.

The free-running clock is the largest share in listen. Its flops are listed below as ``make listen-domains``
reports them.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Unit
     - Flop bits, four receivers
     - Contents
   * - Sequencer
     - 1,036
     - State, packet bookkeeping and timers, the sample count, the window start and the derotator's coarse term
   * - Configuration unit
     - 52
     - Enable, host abort, commit and ready flags, soft reset counter, tone table wait
   * - Ingress
     - 16
     - Input gap counter and the detector sample valid
   * - Receiver reset synchronizers
     - 8
     - Two stages each
   * - Quad reset synchronizer
     - 2
     - Two stages
