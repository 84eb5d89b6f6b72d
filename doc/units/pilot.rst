Pilot tracking
==============

The pilot tracker (``mgo_pilot``) estimates the common phase θ0 and the phase slope θ1 of every data symbol from
its pilots, hands them to the equalizer, and runs two second-order loops on them. The carrier loop drives the
tracking term of the derotator. The timing loop follows the sampling drift and moves a window start by one sample
when the drift passes half a sample. The equalizer sends every pilot twice per symbol, so the unit stores no
pilots.

Estimator
---------

The equalizer sends the P pilots of the pilot list (P = ``NUM_PILOTS``, at most 128) as c = Y·conj(H)·conj(P)
with their signed tone index k. The pilot list must be in ascending tone order. The first n = floor(P/2) pilots
form the lower half and the last n pilots the upper half. With an odd P the middle pilot belongs to neither half.
Angles are in turns, and ∠ is the four-quadrant angle.

**First pass.** Each pilot is rotated by +d·k/N turns, where d is the timing loop's predicted drift in samples
for this symbol (0 on symbol 0 of a packet). A drift of d samples gives a phase of −d·k/N turns on tone k, so this
removes the predicted slope. The sums S\ :sub:`L` and S\ :sub:`U` of the rotated lower and upper halves give the
residual slope

   r = wrap(∠S\ :sub:`U` − ∠S\ :sub:`L`) / D,   D = (Σ\ :sub:`U` k − Σ\ :sub:`L` k) / n,

where wrap maps to [−0.5, 0.5) and D is the distance between the mean tone indices of the halves. The unit
computes 1/D once per packet, on the first pass of symbol 0, with ``mgo_recip``. With n = 0 or D ≤ 0 the residual
is 0. The slope is θ1 = −d/N + r turns per tone. The unit answers with ``pilot_eq_again`` set.

**Second pass.** Each pilot is rotated by −θ1·k turns, and θ0 = ∠(Σ of all rotated pilots). The unit answers with
``pilot_eq_again`` clear and the final θ0 and θ1 on ``pilot_eq_theta0`` and ``pilot_eq_theta1``.

Rotation angles are rounded to 2\ :sup:`−16` turn, the pilot rotation and the angle of a sum use pipelined
CORDICs, and the half-sum angles have a resolution of 2\ :sup:`−16` turn. θ0 therefore has 16 significant bits.

Loops
-----

Both loops run once per symbol, after the second pass. They use the gains of ``PILOT_LOOP``, each field an
unsigned byte: a proportional gain Kp = field/256 and an integral gain Ki = field/2048.

**Timing.** The error is e = −r·N samples, the part of the measured slope that the prediction did not remove.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Step
     - Update after symbol m
   * - 1
     - rate ← rate + Ki\ :sub:`t`·e (samples per symbol)
   * - 2
     - d ← d + rate + Kp\ :sub:`t`·e − a\ :sub:`m−1`, the prediction for symbol m+1
   * - 3
     - forecast = d + rate, the prediction for symbol m+2
   * - 4
     - a\ :sub:`m` = +1 (late) if forecast > 0.5, −1 (early) if forecast < −0.5, otherwise 0

Here a\ :sub:`m−1` is the adjustment decided after the previous symbol. It takes effect at window m+1, so the
prediction for symbol m+1 must include it. A nonzero a\ :sub:`m` is sent as ``pilot_fft_adjust_valid`` with
``pilot_fft_adjust_late`` = (a\ :sub:`m` = +1), and the FFT applies it at window m+2. Because the prediction
accounts for every adjustment already scheduled, the two-symbol delay does not enter the timing loop. The drift is
held in slope units, d·2\ :sup:`32`/N, so one sample is 2\ :sup:`32−log2 N`.

**Carrier.** The error is θ0 in turns.

   f ← f + Ki\ :sub:`c`·θ0/N  (turns per sample),   step = Kp\ :sub:`c`·θ0  (turns)

The unit sends ``pilot_derot_track_freq`` = f·2\ :sup:`32` and ``pilot_derot_track_phase`` = step·2\ :sup:`32`
after every symbol. The derotator replaces its tracking frequency with f and adds the step once, both at the
start of window m+2. The frequency gain is normalized to N samples, so over a symbol period of N + CP samples the
integral gain per symbol is Ki\ :sub:`c`·(N + CP)/N.

Both loops reset (d, rate, the pending adjustment and f to zero) on the first pass of symbol 0 of a packet, or
when a first pass of another packet arrives. Every loop output carries the packet of the symbol.

The recommended gains are Kp = 64 and Ki = 64 (0.25 and 1/32) in both branches. The carrier loop sees its own
updates two symbols late, so its gains must stay well below those of a loop without delay. The unit test runs the
loops closed, with every update applied two windows after its symbol, at these gains. Smaller gains follow less
noise but need more symbols to lock.

Timing
------

The unit accepts one pilot per cycle, with gaps allowed. A result follows 29 cycles after the last pilot of a
first pass and 26 cycles after the last pilot of a second pass. On symbol 0 the reciprocal of D runs beside the
angle pipeline and does not delay the result. The loop outputs follow 3 cycles after the final result. A pass that is cut short (an abort of the packet) leaves no result, needs no
clock, and is discarded when the next pass starts.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Port
     - Dir
     - Function
   * - ``cfg_pilot``, ``cfg_pilot_size``
     - in
     - Pilot count, loop gains and FFT size
   * - ``eq_pilot_valid``, ``eq_pilot_c``, ``eq_pilot_tone``, ``eq_pilot_last``, ``eq_pilot_pass``,
       ``eq_pilot_symbol``, ``eq_pilot_pkt``
     - in
     - One pilot per valid cycle. A change of packet, symbol or pass starts a new pass
   * - ``pilot_eq_result_valid``, ``pilot_eq_again``, ``pilot_eq_theta0``, ``pilot_eq_theta1``
     - out
     - One result pulse per pass
   * - ``pilot_derot_track_valid``, ``pilot_derot_track_pkt``, ``pilot_derot_track_freq``,
       ``pilot_derot_track_phase``
     - out
     - Carrier loop update, once per symbol
   * - ``pilot_fft_adjust_valid``, ``pilot_fft_adjust_pkt``, ``pilot_fft_adjust_late``
     - out
     - Slip or insert, in the same cycle as the carrier update
   * - ``pilot_x_busy``
     - out
     - High while a pass is in the pipeline or a result or loop update is pending

Checker
-------

``mgo_pilot_chk`` asserts that a result is a one-cycle pulse that follows a completed pass, that a loop update
follows a final result, that a window adjustment comes with the carrier update of the same packet, that results
and loop updates are issued only while the unit is busy, and that the control outputs are never unknown.

Unit test
---------

``make test-pilot`` drives the pilot interface as the equalizer does and runs six scenarios. The unit runs on a
clock gated as in the receiver core, so ``pilot_x_busy`` must cover all its work. A double-precision
model of the estimator and both loops, written from the rules above, processes the same pilots. Each symbol's θ0
must match within 2\ :sup:`−13` turn, θ1·N/2 within 2\ :sup:`−12` turn plus three angle LSBs scaled by
(N/2)/D, and the loop outputs and adjustment decisions must match.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Run
     - Stimulus
     - Measured
   * - estimator
     - Loops open, random phase, delay of ±0.4 sample, 5 to 30 dB, at N = 128, 256, 1024 and 512 with 14, 13,
       128 and 2 pilots, pilot gaps, a pass cut short followed by a new packet, and a reset in the middle of a
       pass followed by a new packet in the first cycle after it
     - Every symbol within bound
   * - accuracy
     - N = 1024, 128 pilots spaced 8 tones, 10 dB per pilot, 300 symbols, loops open
     - RMS phase error at tone 512 from the slope: 0.042 rad (model 0.042). In the same run a least-squares fit
       gives 0.035 rad and the mean of neighbouring pilot differences 0.433 rad. With the common phase error
       included: 0.046 rad
   * - carrier
     - N = 256, CP = 64, 24 pilots, carrier offset of 0.02 turn per symbol, 40 dB, 60 symbols, updates applied two
       windows later
     - Residual phase 1·10\ :sup:`−5` turn, tracking frequency within 0.05 % of the offset, no window moved
   * - slip
     - N = 256, CP = 64, sampling drift of 200 ppm and a carrier offset, 25 dB, 100 symbols
     - 6 late adjustments for 6.4 samples of drift, window delay within 0.64 sample after symbol 4
   * - insert
     - N = 128, CP = 32, 14 pilots, drift of −300 ppm, 20 dB, 100 symbols
     - 5 early adjustments for 4.8 samples of drift, window delay within 0.58 sample
   * - long
     - N = 1024, CP = 256, 102 pilots, drift of 40 ppm, 10 dB, 200 symbols
     - 10 late adjustments for 10.2 samples of drift, window delay within 0.61 sample
