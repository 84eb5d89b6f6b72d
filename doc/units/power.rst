Listen power
============

A listening receiver clocks only its sequencer, the APB interface, the input handshake and the detector. Every
other unit sits behind an ``mgo_clock_gate`` that stays closed until a trigger is taken, and the detector gates
each of its pipeline stages with the sample strobe and its delay line per bank of eight samples. The target is
that, averaged over 10\ :sup:`6` noise samples in listen, at most 5 % of the flop bits have their enable asserted
and no SRAM is enabled.

Method
------

A flop bit counts as enabled in a cycle when the gated clock that feeds it pulses in that cycle. Flops on the
free-running clock count as enabled in every cycle. Gates inside the detector sit behind the detector gate, so
their gated clock pulses only when both are open. The enabled fraction is

.. math::

   f = \frac{B_\mathrm{free}\,C + \sum_g B_g\,P_g}{B\,C}

where C is the number of measured cycles, B\ :sub:`g` the flop bits behind gate g, P\ :sub:`g` the pulses of
that gate's clock in the C cycles, and B the flop bits of the whole receiver.

**Flop bits per gate.** ``syn/flops.ys`` synthesizes one ``mgo_rx_core`` in Yosys down to word-level cells and
keeps every ``mgo_clock_gate`` as a black box, so each gated clock remains a net of its own. Arrays inside the
``mgo_sram_sp`` wrappers above 4,096 bits stay memories, because they become SRAM macros, and are not counted as
flops. Every smaller array is mapped to flops. ``syn/flop_domains.py`` reads the netlist, assigns each flop to
the free-running clock or to the gate that drives its clock, and writes ``domains.txt``. A flop clocked by any
other net, or a latch, stops the script with an error. You can run it on its own:

.. code-block:: console

   python3 syn/flop_domains.py build/power

**Pulses per gate.** The testbench ``dv/unit/listen_power`` binds a counter into every ``mgo_clock_gate`` and
every ``mgo_sram_sp`` of one receiver. It resets the receiver, sets CTRL.ENABLE and waits for LISTEN. It then
feeds complex Gaussian noise at one sample every 8 cycles (10 MS/s at 80 MHz) for exactly 8 cycles per sample and
counts the gated clock pulses and the SRAM enable cycles in that window. ``check.py`` synthesizes the netlist
(once per design change, shared by the runs), matches the gate instances of the simulation against those of the
netlist, and computes f.

A run fails if f exceeds 5 %, if any SRAM is enabled after reset, if a trigger is taken or the receiver leaves
LISTEN (the figure would then not describe listening), if a gate or SRAM appears in only one of the netlist and
the simulation, or if any count is missing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Stimulus
   * - ``listen_power``
     - 10\ :sup:`6` samples of 724 LSB rms per part, every register at its reset value (QUANT_SHIFT = 9)
   * - ``listen_power_loud``
     - 10\ :sup:`6` samples of 2,000 LSB rms per part, QUANT_SHIFT = 10 and every other register at its reset
       value

Results
-------

Measured with ``make test-listen_power``. Both runs give the same figure because no trigger was taken and the
gates in listen follow only the sample strobe.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15

   * - Domain
     - Flop bits
     - Enabled bits per cycle
     - Share of all flop bits
   * - Free-running clock (sequencer, APB, input handshake)
     - 153
     - 153.0
     - 0.45 %
   * - Detector gate and its pipeline stage gates
     - 612
     - 146.4
     - 0.43 %
   * - Detector delay line, 32 banks
     - 2,048
     - 8.0
     - 0.02 %
   * - Ingress sample register
     - 32
     - 4.0
     - 0.01 %
   * - Gates closed in listen (ingress datapath, derotator and fine timing, FFT, channel estimator, pilot
       tracking, equalizer, egress, configuration registers and status, sequencer slots, coarse frequency)
     - 31,057
     - 0
     - 0
   * - Total
     - 33,902
     - 311.4
     - 0.92 %

No SRAM was enabled. Among the detector stages the metric product stage (32 bits, open 7 cycles in 8) and the
delay-line read stage (60 bits, open 3 cycles in 8) enable the most bits. Note that the gate-level netlist of the
layout flow removes some constant and unused flop bits that the word-level netlist still holds, nearly all of
them behind gates that are closed in listen, so its figure is slightly higher.
