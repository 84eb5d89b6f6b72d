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
computes n/(Σ\ :sub:`U` k − Σ\ :sub:`L` k) once per packet, on the first pass of symbol 0. With n = 0, or with
D < 1 (a list that is not ascending), the residual is 0. The slope is θ1 = −d/N + r turns per tone. The unit
answers with ``pilot_eq_again`` set.

**Second pass.** Each pilot is rotated by −θ1·k turns, and θ0 = ∠(Σ of all rotated pilots). The unit answers with
``pilot_eq_again`` clear and the final θ0 and θ1 on ``pilot_eq_theta0`` and ``pilot_eq_theta1``.

Fixed-point arithmetic
----------------------

The estimator is exact to the rules below, which a bit-true model can follow. Words are two's complement.
⌊v/2\ :sup:`i`\ ⌋ is an arithmetic right shift, and ¬v = −v − 1 is the bitwise complement. An angle word z
counts 2\ :sup:`−20` turn and wraps modulo 2\ :sup:`20`, so it lies in [−2\ :sup:`19`, 2\ :sup:`19`). A slope
word counts 2\ :sup:`−32` turn per tone and wraps modulo 2\ :sup:`32`.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Rule
   * - Slope s
     - First pass: the drift word d·2\ :sup:`32`/N, or 0 on the first pass of a packet. Second pass: θ1, with
       the tone negated (k′ = −k instead of k′ = k)
   * - Rotation angle
     - φ = ⌊((s·k′) mod 2\ :sup:`32`) / 2\ :sup:`12`\ ⌋, the top 20 bits of the product, truncated
   * - Rotation
     - CORDIC on x = 4·Re c, y = 4·Im c, z = φ in 20-bit words. A quadrant step first rotates by a quarter turn
       when the two top bits of z are 01 (x, y ← ¬y, x and z ← z − 2\ :sup:`18`) or 10 (x, y ← y, ¬x and
       z ← z + 2\ :sup:`18`). Then 16 micro-rotations i = 0 to 15 follow. If z ≥ 0, x ← x − ⌊y/2\ :sup:`i`\ ⌋,
       y ← y + ⌊x/2\ :sup:`i`\ ⌋ and z ← z − a\ :sub:`i`, otherwise all three signs are reversed. Each update
       uses the values before the micro-rotation. The rotated pilot is the final (x, y), about 6.59·c rotated
       by φ. The CORDIC gain is kept, because it does not change the angle of a sum
   * - Sums
     - S\ :sub:`L`, S\ :sub:`U` and S are exact sums of the rotated pilots (27 bits per part)
   * - Normalization
     - Before its angle is taken, each sum is shifted right by the smallest σ in 0 to 9 for which
       ⌊Re S/2\ :sup:`σ`\ ⌋ and ⌊Im S/2\ :sup:`σ`\ ⌋ both lie in [−2\ :sup:`17`, 2\ :sup:`17`)
   * - Angle of a sum
     - CORDIC on the shifted parts x, y with z = 0. If x < 0, then x, y ← ¬x, ¬y and z ← −2\ :sup:`19`. Then
       16 micro-rotations follow. If y < 0, x ← x − ⌊y/2\ :sup:`i`\ ⌋, y ← y + ⌊x/2\ :sup:`i`\ ⌋ and
       z ← z − a\ :sub:`i`, otherwise all three signs are reversed. ∠S is the final z
   * - θ0
     - ∠S·2\ :sup:`12` on ``pilot_eq_theta0``, so its low 12 bits are zero
   * - Angle difference
     - δ = (∠S\ :sub:`U` − ∠S\ :sub:`L`) mod 2\ :sup:`20`, in [−2\ :sup:`19`, 2\ :sup:`19`)
   * - Inverse spread
     - spread = Σ\ :sub:`U` k − Σ\ :sub:`L` k. If n = 0 or spread < n, then m = e = 0. Otherwise e is the
       smallest integer with n·2\ :sup:`e` ≥ spread (0 to 10) and m = ⌊n·2\ :sup:`15+e`/spread + 1/2⌋, the
       16-bit mantissa of n/spread = m·2\ :sup:`−(15+e)` with 2\ :sup:`15` ≤ m < 2\ :sup:`16`
   * - Residual
     - r = ⌊(δ·m + 2\ :sup:`e+2`) / 2\ :sup:`e+3`\ ⌋, a slope word. It always fits 32 bits
   * - θ1
     - (r − s) mod 2\ :sup:`32` with the slope s of the first pass, on ``pilot_eq_theta1``

The micro-rotation angles a\ :sub:`i` are atan(2\ :sup:`−i`)/(2π) in 2\ :sup:`−20` turn, rounded to the nearest
integer:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - a\ :sub:`i`
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5

No word overflows. A pilot of full scale leaves the rotation below 2\ :sup:`19` in magnitude, and a sum of 128
rotated pilots stays below 2\ :sup:`26`.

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

In words of 32 bits, with R(P, h) = ⌊(P + 2\ :sup:`h−1`)/2\ :sup:`h`\ ⌋ and the register fields as gains, the
updates are exactly

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Word
     - Update
   * - rate
     - rate + R(−r·KI\ :sub:`t`, 11)
   * - d
     - d + rate + R(−r·KP\ :sub:`t`, 8) − a\ :sub:`m−1`·2\ :sup:`32−log2 N`, with the new rate
   * - forecast
     - d + rate, compared with ±2\ :sup:`31−log2 N` (strictly greater or less)
   * - f
     - f + R(θ0·KI\ :sub:`c`, 11 + log2 N)
   * - step
     - R(θ0·KP\ :sub:`c`, 8)

where r is the residual word of the first pass and θ0 the word on ``pilot_eq_theta0``. Every sum wraps modulo
2\ :sup:`32`. No rounded product exceeds 32 bits, so nothing saturates.

Both loops reset (d, rate, the pending adjustment and f to zero) on the first pass of symbol 0 of a packet, or
when a first pass of another packet arrives. Every loop output carries the packet of the symbol.

The recommended gains are Kp = 64 and Ki = 64 (0.25 and 1/32) in both branches. The carrier loop sees its own
updates two symbols late, so its gains must stay well below those of a loop without delay. The unit test runs the
loops closed, with every update applied two windows after its symbol, at these gains. Smaller gains follow less
noise but need more symbols to lock.

Implementation
--------------

One CORDIC serves both the rotation of the pilots and the angles of the sums. It has the quadrant step, five
register stages of three micro-rotations and the last micro-rotation ahead of the sums, and it takes one item per
cycle. One 32 × 17-bit multiplier is shared in time by the rotation angles, the residual δ·m and the four loop
products. A pilot always has it first. n/spread comes from a divider that finds one quotient bit per cycle. A
single 32-bit adder forms θ1 and every loop update.

The timing products and the new timing state of a symbol are computed while the pilots of its second pass are
still in the CORDIC, and they are held until that pass completes. At that point the timing state is updated, and
the carrier products follow. A pass that is cut short therefore leaves both loops as they were.

Timing
------

The unit accepts one pilot per cycle, with gaps allowed. Counted from the cycle of the last pilot of a pass, the
result follows 19 cycles later for a first pass and 15 cycles later for a second pass. A first pass that computes
n/spread (the first of a packet, or the next one if that was cut short) answers 23 + e cycles after its last
pilot, where e is the exponent above, so 23 to 33 cycles, or after 19 cycles when m = 0. The loop outputs follow
3 cycles after the final result.
A pilot of a new pass that arrives in those cycles keeps the multiplier, and the loop outputs are then delayed by
one cycle for every such pilot.

A new pass may start in any cycle, including the cycle of a result. The timing state is updated at the clock
edge that raises the final result, so a first pass that starts with that result already uses the new prediction. A new
pass that starts before the result of the current pass leaves no result and no loop update, and needs no clock
for the pass it discards. A first pass that resets the loops discards loop outputs that have not been sent yet.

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
     - One result pulse per pass. θ0 and θ1 are valid with the pulse
   * - ``pilot_derot_track_valid``, ``pilot_derot_track_pkt``, ``pilot_derot_track_freq``,
       ``pilot_derot_track_phase``
     - out
     - Carrier loop update, once per symbol. The values are valid with the pulse
   * - ``pilot_fft_adjust_valid``, ``pilot_fft_adjust_pkt``, ``pilot_fft_adjust_late``
     - out
     - Slip or insert, in the same cycle as the carrier update
   * - ``pilot_x_busy``
     - out
     - High while a pilot, a sum or a loop step is in the unit, or a result or loop update is pending

Checker
-------

``mgo_pilot_chk`` checks that a result is a one-cycle pulse for a pass that was completed and has no result yet,
with ``pilot_eq_again`` matching the pass, and that every pilot of a pass is summed exactly once before its sums are
taken. It checks that a sum never meets a pilot at the CORDIC entry, that only the carrier products ever wait for
the multiplier, and that the residual is multiplied only with a valid n/spread. It checks that the timing steps
start from an idle sequencer and are held when the second pass completes, that every final result gets its loop
update of the same packet before the next one, that a window adjustment comes with the carrier update of the same
packet, that results and loop updates are issued only while the unit is busy, and that the control outputs are
never unknown.

Every property reads the current cycle and flops that the reset clears, so none of them can carry an attempt
across a reset of the gated clock.

Unit test
---------

``make test-pilot`` drives the pilot interface as the equalizer does and runs six scenarios. The unit runs on a
clock gated as in the receiver core, with the scan enable low, so ``pilot_x_busy`` must cover all its work. A
double-precision model of the estimator and both loops, written from the rules above, processes the same pilots.
Each symbol's θ0 must match within 2\ :sup:`−13` turn, θ1·N/2 within 2\ :sup:`−12` turn plus three 2\ :sup:`−16`
turn angle steps scaled by (N/2)/D, and the loop outputs and adjustment decisions must match.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Run
     - Stimulus
     - Measured
   * - estimator
     - Loops open, random phase, delay of ±0.4 sample, 5 to 30 dB, at N = 128, 256, 1024 and 512 with 14, 13,
       128 and 2 pilots, pilot gaps, a pass cut short followed by a new packet, and a reset in the middle of a
       pass followed by a new packet in the first cycle after it. Then a single pilot, pilots clipped to full
       scale in all four corners, two lists of four pilots out of order (tone spread below and above the half
       count), six symbols whose passes start right after the result before them with the loops closed, and a
       reset during the loop steps of a final result
     - Every symbol within bound. The carrier products waited 120 cycles for the multiplier in the symbols
       sent back to back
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
