Detector
========

The detector (``mgo_detect``) is the only unit that runs while a receiver listens. It removes the DC offset of
the raw input, quantizes every sample to four bits per part, and computes the delayed autocorrelation of the
short preamble over a sliding window. When the normalized correlation has stayed above a threshold for K samples
it raises ``det_seq_trigger``. Once the sequencer takes the trigger, the detector supplies the coarse frequency
from the angle of the window sum. Later refinements of the coarse frequency come from fine timing.

Its clock is open whenever the receiver is enabled. Inside, every pipeline stage sits behind its own clock gate
that opens only in the cycle in which a sample reaches that stage, and the delay line is split into gated banks
of eight samples, so that a listening receiver enables only a small share of its flops.

Algorithm
---------

**DC blocker.** The DC estimate d is kept per part with 16 fraction bits (d is an integer in units of
2\ :sup:`−16` LSB). For every input sample x[n]:

.. math::

   y[n] = x[n] - \lfloor (d + 2^{15}) / 2^{16} \rfloor, \qquad
   d \leftarrow d + \lfloor (2^{16} x[n] - d) / 2^{s} \rfloor

with s = DET_CFG.DC_SHIFT and every division rounding towards minus infinity. d is zero after reset.

**Quantizer.** Each part of y is shifted right by QUANT_SHIFT (DET_CFG) with rounding. If either part then
exceeds ±7, the sample is shifted further by the smallest number of whole bits at which both parts fit, instead of
clipping each part, so a loud sample keeps its angle and the coarse frequency is not pulled towards multiples of a
quarter turn. Choose QUANT_SHIFT so that the listen noise floor is 1 to 2 LSB after the shift.

The shift s used is the smallest s ≥ QUANT_SHIFT at which both rounded parts lie within ±7. For s ≥ 1 that holds
exactly when −15·2\ :sup:`s−1` ≤ y < 15·2\ :sup:`s−1` for both parts, and for s = 0 when −7 ≤ y ≤ 7. The
hardware forms a = y for y ≥ 0 and a = −y − 1 otherwise, takes the larger a of the two parts as m, and finds the
leading one of m at bit p. The smallest fitting s ≥ 1 is then p − 2, plus one when bits p to p − 3 of m are all
set, and 1 when m < 8. The shift is 0 instead when both parts lie within ±7, so a part of −8 (a = 7) needs s = 1.

**Running sums.** With lag L and window W, sample i counted from the last clear contributes

.. math::

   c_i = r_i\, r^*_{i-L}, \qquad e_i = |r_i|^2 + |r_{i-L}|^2

to the sums P and E when i ≥ L, and the terms of sample i − W leave them when i ≥ L + W. For i ≥ L + W − 1
the sums cover exactly the last W products:

.. math::

   P = \sum_{k=i-W+1}^{i} c_k, \qquad E = \sum_{k=i-W+1}^{i} e_k = 2R

R = E/2 is the mean of the energies of both halves, so the metric \|P\|²/R² never exceeds one. It rises to
(S/(S+N))² on a clean periodic preamble.

**Test.** With T = DET_THRESH.THRESHOLD and T\ :sub:`r` = DET_THRESH.REARM_THRESHOLD (UQ0.16), a sample is

* *above* when E ≠ 0 and 2\ :sup:`18`·\|P\|² ≥ T·E², which is \|P\|² ≥ (T/2\ :sup:`16`)·R²,
* *below* when E = 0 or 2\ :sup:`18`·\|P\|² < T\ :sub:`r`·E².

The comparison is exact, with no rounding. One multiplier forms \|P\|², E² and both threshold products in turn,
splitting E² into halves of 16 bits.

**Trigger and re-arm.** The detector keeps an armed flag and a run counter (saturating at 255). For every sample
with i ≥ L + W − 1:

* armed: the counter counts consecutive *above* samples and restarts at zero on any other sample.
  ``det_seq_trigger`` is high after each sample for which the counter reached K = DET_CFG.HOLD_COUNT (K = 0 acts
  as 1), and low after any other sample.
* disarmed: the counter counts consecutive *below* samples. When it reaches W the detector re-arms and the
  counter restarts at zero.

A sample with i < L + W − 1 clears the counter and the trigger. ``seq_det_take`` disarms the detector and clears
the counter and the trigger, so a trigger that is not taken leaves the detector armed.

**Clear.** ``seq_det_clear`` (enable, soft reset, commit and the end of a gain restore) zeroes P, E, the sample
count i and the counter, arms the detector and lowers the trigger. Every sample in flight is dropped, so the first
sample strobed after the clear cycle is i = 0 and no trigger can occur before sample L + W − 1 + K − 1 of the new
run. The DC estimate is kept.

**Coarse frequency.** Every ``seq_det_take`` launches one coarse estimate from the window sum P as it stands in
the take cycle. Both 16-bit parts of P are shifted left by the same amount, the smallest leading-sign count of the
two, so that the larger part fills the word. A vectoring CORDIC then finds the angle. It works on 24-bit x and y
(the 16-bit value with 6 guard bits below and 2 integer bits above) and a 22-bit angle z in turns times
2\ :sup:`22`. It starts from x = P\ :sub:`re`·2\ :sup:`6`, y = P\ :sub:`im`·2\ :sup:`6`, z = 0, or from the
negated vector and z = 2\ :sup:`21` (half a turn) when P\ :sub:`re` < 0. Each of the 16 steps k = 0 to 15 rotates
towards the x axis by ±atan 2\ :sup:`−k`, with the shifts x >> k and y >> k rounding towards minus infinity:
for y < 0, x ← x − (y >> k), y ← y + (x >> k) and z ← z − a\ :sub:`k`, and otherwise the opposite signs.
a\ :sub:`k` is atan 2\ :sup:`−k`/(2π)·2\ :sup:`22` rounded to the nearest integer. The angle
θ = ⌊(z + 32)/64⌋, kept to 16 bits, is in turns times 2\ :sup:`16`, and

.. math::

   f = \left\lfloor (\theta \cdot \lfloor (2^{24} + L/2)/L \rfloor + 128) / 256 \right\rfloor

is the frequency word (turns per sample times 2\ :sup:`32`). The reciprocal of L comes from a 113-entry
constant table, so any L from 16 to 128 is allowed. The result appears on ``det_x_coarse_freq`` with a one-cycle
``det_x_coarse_valid`` exactly 21 cycles after the launch and holds until the next one.

The CORDIC does one step per cycle in a single set of registers, so a launch occupies the coarse path for 21
cycles. A second launch within that time restarts the estimate and the first one is lost. Takes are at least
L + W samples apart because a take disarms the detector, so this cannot happen in use.

The DC estimate at the take, rounded and saturated to 16 bits, is latched into ``det_ing_dc`` for the ingress.

Configuration
-------------

L outside 16 to 128 is treated as the nearest limit, and W as 1 to 128 in the same way. The configuration must
change only together with a clear, which the receiver guarantees by clearing at every commit.

Timing
------

All times count from the cycle in which ``ing_det_sample_valid`` is high for sample n.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - Sample written to the delay line
     - n + 2
   * - P and E include sample n
     - from n + 7
   * - Trigger decision for sample n
     - n + 16
   * - ``det_seq_trigger`` reflects sample n
     - from n + 17
   * - ``det_x_coarse_valid`` after a launch in cycle c
     - c + 21

If the detector clock stops while a coarse estimate is in flight (the receiver is disabled within 21 cycles of a
launch), the pending ``det_x_coarse_valid`` appears once the clock runs again, so a consumer must ignore it
unless it is waiting for an estimate. The clear at enable removes every other stale strobe.

The estimate that a take in cycle c launches uses P as it stands in cycle c. A clear or take in the same cycle
as a sample's trigger decision wins over that decision. Sample strobes must be at least 8 cycles apart, because
one multiplier computes the seven products of the metric over the 8-cycle slot.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Port
     - Dir
     - Function
   * - ``clk``, ``rst_n``
     - in
     - Detector clock (open while the receiver is enabled) and core reset
   * - ``cfg_det``
     - in
     - Active DET_CFG and DET_THRESH fields
   * - ``ing_det_sample_valid``, ``ing_det_sample``
     - in
     - Raw input sample and its strobe
   * - ``seq_det_clear``
     - in
     - Clear pulse. The detector clock must be open in its cycle
   * - ``seq_det_take``
     - in
     - Take pulse
   * - ``det_seq_trigger``
     - out
     - Trigger level
   * - ``det_ing_dc``
     - out
     - DC estimate latched at the take
   * - ``det_x_coarse_valid``, ``det_x_coarse_freq``
     - out
     - Coarse frequency word and its strobe

Flops and listen power
----------------------

The detector holds 2,694 flop bits. A flop bit counts as enabled in every cycle in which its gate is open.

.. list-table::
   :header-rows: 1
   :widths: 46 12 20 22

   * - Group
     - Bits
     - Open cycles per sample
     - Enabled bits per cycle at 10 MS/s
   * - Stage strobes (detector clock)
     - 7
     - 8
     - 7.0
   * - DC subtraction
     - 100
     - 1
     - 12.5
   * - DC estimate and quantizer
     - 72
     - 1
     - 9.0
   * - Write pointer, count and delay-line reads
     - 60
     - 3
     - 22.5
   * - Delay-line bank being written (one of 32 banks of 64 bits)
     - 2,048
     - 1 for one bank
     - 8.0
   * - Products
     - 31
     - 1
     - 3.9
   * - Sums and DC latch
     - 81
     - 1
     - 10.1
   * - Metric steps, product and partial results
     - 177
     - 1 to 10 per group
     - 69.5
   * - Trigger state
     - 10
     - 1
     - 1.3
   * - Coarse step counter, CORDIC and output
     - 108
     - 0 in listen
     - 0
   * - Total
     - 2,694
     -
     - 144

The widths come from the RTL. The testbench counts the edges of every gated clock and weighs them with these
widths. On noise at one sample every 8 cycles it measures 141 enabled bits per cycle (``detect_noise``).

Verification
------------

``make test-detect`` runs the seven cases of ``dv/unit/detect``. The testbench drives samples with random gaps of
8 to 12 cycles (exactly 8 in ``detect_noise``), acts as the sequencer (it takes triggers, lets the first one wait
five samples, and clears after every other packet at a random phase of the sample slot), and dumps every input
sample, trigger and event. ``check.py`` replays the input through a model written from the equations above. It
compares the trigger after every sample and the DC estimate at every take exactly, and every coarse word from a
window sum of magnitude 16 or more within four angle LSBs of the exact angle of the model's P. Each packet has a
16-period preamble of twelve random QPSK tones and 1,500 samples of Gaussian data at 3 dB SNR (signal 1,448 LSB
rms per part, noise 1,024), with a DC offset of (310, −170) and a carrier offset of up to ±0.0036 turns per
sample. In every run the trigger and the DC estimate match the model exactly and the coarse words are within
0.8 angle LSB. The error of the coarse word against the true offset is reported, not checked, because the
estimate at the take only has to bring fine timing within its range.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Content and result
   * - ``detect_preamble``
     - 40,000 samples, L = W = 64, T = 0.30, T\ :sub:`r` = 0.15, K = 16, DC_SHIFT = 10, QUANT_SHIFT = 9, and a
       commit that changes W to 32. All 5 packets are detected inside their preamble with no other take. The
       coarse error at the take is 3.0·10\ :sup:`−4` turns per sample rms (worst 4.1·10\ :sup:`−4`). The smallest
       preamble metric peak is 0.50 and the largest metric outside the packets 0.21
   * - ``detect_noise``
     - 200,000 samples of noise with the same DC offset and a commit that changes W to 32. No trigger. The
       largest single-sample metric is 0.29 (reached with W = 32). 141 flop bits are enabled per cycle
   * - ``detect_reset_cfg``
     - 300,000 samples with the reset values of DET_CFG and DET_THRESH (T = 0.25, T\ :sub:`r` = 0.0625,
       K = 16, W = 64, DC_SHIFT = 6) and a commit that keeps W. All 46 packets are detected inside their
       preamble with no other take. The smallest preamble metric peak is 0.41 and the largest metric outside
       the packets 0.17. The coarse error at the take is 3.2·10\ :sup:`−4` rms (worst 8.2·10\ :sup:`−4`)
       turns per sample
   * - ``detect_lag48``
     - 40,000 samples with L = W = 48, a lag that is not a power of two, and a commit to W = 40. All 6 packets
       are detected. The coarse error at the take is 3.8·10\ :sup:`−4` rms (worst 6.6·10\ :sup:`−4`) turns per
       sample
   * - ``detect_weak``
     - 40,000 samples at a 16 times lower input level with QUANT_SHIFT = 5. All 5 packets are detected
   * - ``detect_quant0``
     - 40,000 samples at a 256 times lower input level (noise 4 LSB rms) with QUANT_SHIFT = 0, so that parts of
       −8 to 8 reach the quantizer unshifted and the rule for a shift of 0 decides. All 5 packets are detected
       and the triggers match the model exactly
   * - ``detect_short_window``
     - 40,000 samples with L = W = 16 and QUANT_SHIFT = 10, a noise floor of 1 LSB after the shift. The window
       sums at the takes are small (\|P\| of 62 to 118), which tests the normalization ahead of the CORDIC. All 6
       packets are detected and the coarse words are within 0.33 angle LSB of the model

The false-alarm target of one per 10\ :sup:`6` samples and the 99 % detection target are measured at the top
level, not here. The bound checker ``mgo_detect_chk`` asserts the sample spacing, that a trigger needs the armed
flag and L + W samples, the effect of take and clear, that no take comes within 21 cycles of the previous one,
and the coarse latency.
