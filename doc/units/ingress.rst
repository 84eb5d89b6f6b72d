Ingress
=======

The ingress (``mgo_ingress``) accepts the input samples, passes each one raw to the detector, and, while a packet
is in progress, removes its DC offset, measures its power and asks the RF front end for gain steps. The input
handshake runs on the free-running clock because it must work in listen. DC removal, power measurement and gain
control run on the front-end clock ``gclk``, which the sequencer opens from the trigger until the packet's last
window has been captured and while a gain step settles.

Input handshake
---------------

``s_axis_tready`` is high when ``seq_ing_accept`` is high and no sample has been accepted in the previous 7
cycles. It is low in reset and for the first 7 cycles after ``rst_n``. The gap counter runs on the block reset
``blk_rst_n``, so a soft reset leaves it running and the input opens in the first cycle the sequencer accepts
again. One cycle after every transfer,
``ing_det_sample_valid`` pulses with the raw sample on ``ing_det_sample``. ``ing_cfg_saturated`` pulses with it
when either part of the sample is −32,768 or 32,767. The sample register sits behind its own clock gate, opened
by the transfer.

DC removal
----------

The ingress subtracts one DC estimate from every sample of a packet and does not update it from the packet, so the
packet's own signal cannot move it. ``seq_ing_start`` takes the estimate c = ``det_ing_dc``, which the detector
forms from noise before the packet (see the Detector document, section Packet DC estimate) and holds until the
next take. With S the sum of the gain steps accepted since the gain of listen (the sum that the restore returns to
zero, −31 to 31), the DC that is removed is

.. math::

   D = \operatorname{sat}_{16}\left(\lfloor (c \cdot G(S) + 2^{15}) / 2^{16} \rfloor\right), \qquad
   G(S) = \operatorname{round}\left(2^{16} \cdot 10^{S/20}\right)

when AGC_CFG.DC_GAIN is set, and D = c when it is clear. Every later raw sample x gives y = x − D per part,
exact at 17 bits (−65,535 to 65,535), so no sample that the input carries is clipped. y leaves on
``ing_derot_sample`` with a pulse of ``ing_derot_sample_valid`` one cycle after the raw strobe. D is computed in
the cycle of ``seq_ing_start`` and in the cycle after every gain handshake, so a step changes D for the samples
strobed from the second cycle after its handshake. The front end applies the step later than that, and AGC_TIME.SETTLE covers the samples in between.
``rst_n`` sets D to zero. A sample strobed in the cycle of ``seq_ing_start`` is not passed on, and the start cycle
masks both output strobes, so that a strobe left in the pipeline when the gate closed cannot reappear. D also
leaves on ``ing_det_removed_dc``, from which the detector's DC filter is held while a packet waits for its
header result and while a gain step is busy, when the packet's estimate is a block mean.

Set DC_GAIN when the DC offset enters ahead of the stepped gain (LO leakage into the mixer, for example), so that it
scales with every step, and clear it when the offset is added after that gain (an ADC offset). The rounding of c
to whole LSBs at the gain of listen is scaled like the noise, so it stays negligible. With DC_GAIN set, a step
whose real gain differs from the requested one by δ dB leaves a DC error of \|c\|·\|10\ :sup:`δ/20` − 1\|
for the rest of the packet. To stay within 0.1 dB of loss when that error lands on a data tone, the error must
stay below 0.13σ, with σ the rms noise per complex sample (for a DC of 466 LSB at 30 dB, δ within 0.15 dB).
An offset that enters partly before and partly after the gain cannot be followed by either setting.

Power
-----

The power is the mean of \|y\|² = y\ :sub:`re`\ ² + y\ :sub:`im`\ ² over a window of 2\ :sup:`w` samples,
w = AGC_CFG.WINDOW_LOG2 (0 to 15), rounded down and limited to 2\ :sup:`32` − 1. The squares and the window sum
are exact (33, 34 and 49 bits), and the limit is reached only when the mean exceeds 2\ :sup:`32` − 1, which needs
a DC estimate beyond the range given in the Interface specification, section Configuration rules. It appears on
``ing_x_power`` with a pulse of ``ing_x_power_valid`` five cycles after the raw strobe of the window's last sample, and holds until the next
window ends. The first window starts with the first sample after ``seq_ing_start``. A sample strobed while
``ing_seq_gain_busy`` is high is not measured and discards the window in progress, so the next window starts with
the first sample after the gain has settled.

Gain control
------------

At the end of every window, while AGC_CFG.ENABLE is set, the power P is turned into a level in 0.5 dB units of
10·log10(P/1 LSB²), that is 20·log10(P), without a divide. With e the position of the leading one of P and m the
five bits below it,

.. math::

   \text{level} = \frac{385\,e + \text{table}[m]}{64}, \qquad
   \text{table}[m] = \operatorname{round}\left(64 \cdot 20 \log_{10}\left(1 + \frac{m + 0.5}{32}\right)\right)

which is within 0.3 of the exact level (P = 0 gives zero). With the error ε = level − TARGET_LEVEL, a step is
requested when \|ε\| > HYSTERESIS and

* the AGC is idle (no request or settle in progress),
* fewer than STEP_LIMIT steps have been accepted since ``seq_ing_start``,
* fewer than AGC_TIME.SPAN samples have arrived since ``seq_ing_start``,
* the step is not zero.

The step is −⌊ε/2 + 1/2⌋ dB, limited to ±31 and further limited so that the sum
of all accepted steps stays within ±31 dB, which lets a single step restore the gain. ``gain_valid`` stays high
with a stable ``gain_step`` until ``gain_ready``. After the handshake the AGC waits for AGC_TIME.SETTLE raw samples
and then becomes idle. ``ing_seq_gain_busy`` is high from the request until the settle time has passed. While
``seq_ing_accept`` is low no sample can arrive, so the settle time ends at once.

**Restore.** ``seq_ing_restore`` ends the packet for the AGC. If the sum S of accepted steps is not zero, the
ingress requests one step of −S once it is idle and holds ``ing_seq_gain_busy`` high until that step has
settled. S counts every accepted step, the restore included, so it is zero again afterwards and carries over if a
packet starts without a restore. S leaves on ``ing_det_gain_sum``, from which the detector sets its quantizer
shift. No level step is requested between the restore and the next start.

Clocking rules
--------------

The front-end clock must be open in every cycle in which ``seq_ing_start`` or ``seq_ing_restore`` is high and in
every cycle in which ``ing_seq_gain_busy`` is high, otherwise the gain step is never completed. Its reset clears S
without a restore. A soft reset therefore restores first: the sequencer closes the input and sends
``seq_ing_restore``, the restore step goes out without waiting for the settle time of an earlier step, and the
soft reset waits until ``ing_seq_gain_busy`` is low. ``rst_n`` cannot restore the gain.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Function
   * - ``clk``, ``gclk``, ``rst_n``, ``blk_rst_n``
     - in
     - Free-running clock, front-end clock, core reset and block reset
   * - ``cfg_ing_agc``
     - in
     - Active AGC_CFG and AGC_TIME fields
   * - ``seq_ing_accept``
     - in
     - Allows transfers
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``
     - in, out, in
     - Sample input
   * - ``ing_det_sample_valid``, ``ing_det_sample``
     - out
     - Raw sample to the detector
   * - ``det_ing_dc``, ``seq_ing_start``
     - in
     - Packet DC estimate and packet start
   * - ``seq_ing_restore``
     - in
     - End of packet, restores the gain
   * - ``ing_seq_gain_busy``
     - out
     - A gain step is requested or settling, to the sequencer, fine timing and the detector's DC filter
   * - ``ing_det_gain_sum``
     - out
     - Sum S of the accepted gain steps, to the detector's quantizer
   * - ``ing_det_removed_dc``
     - out
     - DC estimate being removed, to the detector's DC filter during a header wait and a gain step of a packet
       whose estimate is a block mean
   * - ``ing_derot_sample_valid``, ``ing_derot_sample``
     - out
     - DC-free sample (``cplx17_t``, 17 bits per part) to the derotator and to fine timing
   * - ``ing_x_power_valid``, ``ing_x_power``
     - out
     - Mean power of the last window
   * - ``ing_cfg_saturated``
     - out
     - Saturated input sample
   * - ``gain_valid``, ``gain_ready``, ``gain_step``
     - out, in, out
     - Gain-step request, signed dB

The ingress holds 435 flop bits (``make synth SYNTH_TOP=mgo_rx_core``). In listen only the rate counter and the raw strobe
(4 bits) are clocked every cycle, and the 32-bit sample register once per sample, which is 8 enabled bits per
cycle on average at 10 MS/s.

Verification
------------

``make test-ingress`` runs ``dv/unit/ingress``. A source offers samples with random gaps, and an RF front end
model applies accepted gain steps four samples later, scaled by a gain accuracy that the test sets per packet.
The testbench checks the rate limit and that no sample is accepted in reset or while ``seq_ing_accept`` is low,
compares every 17-bit DC-free sample and every power window exactly with a model of the equations above (the model
computes G(S) from its own sum of the accepted steps), and checks each step against 20·log10 of the model power
within 1 dB. AGC_CFG.DC_GAIN is set except where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - Listen
     - 250 samples with a burst of clipped samples. The saturation pulses equal the count of saturated samples
   * - Loud packet
     - 12 dB above target. One step of −12 dB brings the level to 128.6 (target 132, hysteresis 6), then the
       restore step of +12 dB. The held DC follows both steps
   * - Quiet packet
     - The front end applies half of each step. The AGC stops at the step limit of 3 after +14 dB in total
   * - Short span
     - DC_GAIN clear, so the held DC stays at the seed through the steps. Span of 100 samples, limit 15, a
       quarter of each step applied. Three steps are taken inside the span and 84 windows after it stay off
       target without a request
   * - Late restore
     - ``seq_ing_restore`` arrives while a level step waits for ``gain_ready``. ``ing_seq_gain_busy`` stays
       high, the level step is accepted and settles, and then one restore step returns the total to zero
   * - Restore with the input closed
     - As in a soft reset: ``seq_ing_accept`` drops with ``seq_ing_restore`` while a level step settles. The
       settle ends at once, the restore step returns the total to zero and ``ing_seq_gain_busy`` falls without
       another input sample
   * - AGC off
     - Power windows only, no request
   * - DC near full scale
     - A DC offset and seed of (32,000, −32,000) with a quiet signal. Three steps up, +20 dB in total, saturate
       the held DC at ±32,767
   * - DC at the rail
     - AGC off, a seed of (32,767, −32,768) and an input held at the opposite rails. All 200 DC-free samples lie
       beyond 16 bits, and the 12 power windows of 16 samples reach the limit of 2\ :sup:`32` − 1
   * - Reset in traffic
     - ``rst_n`` in the middle of a packet, ``tready`` low during it, then transfers resume

In total 5,560 DC-free samples and 210 power windows match the model, and 19 gain requests are checked, six of
them restores. The bound checker ``mgo_ingress_chk`` asserts the rate limit, the raw strobe one cycle after each
transfer with its data, the saturation pulse, that every DC-free sample is the exact difference of its raw
sample and the held DC, the gain handshake, that the held DC changes only after a start or a gain handshake, and
that the step sum stays within ±31.
