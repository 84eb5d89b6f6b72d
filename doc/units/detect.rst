Detector
========

The detector (``mgo_detect``) is the only unit that runs while a receiver listens. It removes the DC offset of
the raw input, quantizes every sample to four bits per part, and computes the delayed autocorrelation of the
short preamble over a sliding window. When the normalized correlation has stayed above a threshold for K samples
it raises ``det_seq_trigger``. Once the sequencer takes the trigger, the detector supplies the coarse frequency
from the angle of the window sum, and the DC estimate that the ingress removes from the packet, taken from noise
before the packet. Later refinements of the coarse frequency come from fine timing.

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

Three rules keep the estimate from carrying signal into the metric, where a slowly decaying offset in y
correlates with itself at every lag and looks like a preamble. They refer to the busy and quiet samples, the
guard flag and the loud test of the packet DC estimate below.

* *Settling.* A settle count c is 1 after reset and rises by one with every sample that updates d until it
  reaches 2\ :sup:`s`. From that sample until the next reset the blocker is *settled*, even if DC_SHIFT changes.
  Before that, a sample uses the shift ⌊log\ :sub:`2` c⌋ in place of s, so d takes the first sample exactly and
  then follows the running mean of the input with power-of-two weights. A DC offset of any size is removed after
  the first sample instead of decaying over a few times 2\ :sup:`s` samples, which would otherwise hold the metric
  near one when the first window fills.
* *Loud step.* When the blocker is settled and the sample is busy or the guard flag is set, a part of y that is
  loud (y ≥ 8·2\ :sup:`QUANT_SHIFT` or y < −8·2\ :sup:`QUANT_SHIFT`) moves d by exactly
  ±2\ :sup:`QUANT_SHIFT+19−s`, which is 8·2\ :sup:`QUANT_SHIFT`/2\ :sup:`s` LSB, with the sign of y. Every
  other part steps by the equation above. The data of a packet and its tail after the front end closes then move
  d only by a random walk of small steps instead of their running mean. Listen noise is never loud, and a DC step
  in listen away from packets sees the plain filter.
* *Reload.* When a take hands a block mean to the ingress (choices 1 to 3 below), the first quiet sample after
  it sets d = 2\ :sup:`16`·c\ :sub:`p` in place of its step, with c\ :sub:`p` that block mean (both parts,
  the settle count counting the sample as usual). The blocker thus leaves the packet with the estimate of listen
  from before it, which also undoes the effect of a gain step on a DC that enters ahead of the gain, because the
  restore returns to the gain of listen before the front end closes. When the take hands over the blocker's own
  estimate (choice 4), which holds part of the preamble, nothing is loaded. The header wait and gain step below
  do not hold d for such a packet either, so its data and restore move d only by the loud and plain steps, and a
  DC that enters ahead of the gain is not followed across its steps.
* *Fresh reload.* If the DC offset has changed since the block was taken, a reload from it puts the change back
  into y as a step, and the metric can trigger on that step again and again before a new block is stored. Every
  reload therefore opens a *reload window*, which closes at the quiet sample at which min(2D, 512) quiet
  samples (D below) have followed the last busy sample or clear. While the window is open, the quiet sample at
  which M = 2\ :sup:`⌊log2 L⌋` quiet samples have followed the last busy sample or clear stores the *fresh
  mean* f = ⌊(Σx + M/2)/M⌋ per part of those M raw samples, unless in either part the sums of the first and
  the second M/2 of them differ by 2\ :sup:`QUANT_SHIFT`·M or more (their means by twice the top of the listen
  noise range). A take made while the window is open and a fresh mean is stored loads f at its reload in place
  of the block mean. Every reload discards the fresh mean. The value handed to the ingress does not change.

  A reload step reaches the metric no earlier than L + 1 samples after the reload, so a take sooner than M
  quiet samples after it was not caused by it and reloads the block mean. A strong step fills the correlation
  window L + W samples after the reload and triggers within D + 1 quiet samples. A weak one holds the metric
  near the threshold, where noise can break the run of K, so the window spans two such times. A DC change while
  the receiver listens therefore normally costs one false detection on the residue of the plain filter and one
  on the reload step, after which d holds the fresh mean. A trigger later than the window loads the block mean
  once more. A changed offset gives both halves the same mean within the noise, while the tail of the previous
  packet or the start of the next preamble falls mostly into one half, and such a fresh mean is not stored.
* *Header wait.* While the front packet waits for its header result (``seq_det_hdr_wait``) and its take handed
  over a block mean, every sample sets d = 2\ :sup:`16`·e in place of its step, with e the DC estimate that the
  ingress removes at that moment (``ing_det_removed_dc``, the packet's estimate scaled by the accepted gain steps
  when AGC_CFG.DC_GAIN is set).
  A packet taken in this state, once its candidate is confirmed, keeps the front end open, so no quiet sample
  and no reload come after the packet. Without the hold, the loud steps of the packet's data would leave d up to
  a few 2\ :sup:`QUANT_SHIFT` away from the DC, and the plain filter would decay that offset in view of the metric,
  which triggers on it about L + W + K samples after the packet. The hold ends with the wait, so a packet taken
  meanwhile starts its loud steps from e.
* *Gain step.* For a packet whose take handed over a block mean, a gain step or restore holds
  d = 2\ :sup:`16`·e in place of its step, with e as in a header wait, on every sample strobed while
  ``ing_det_gain_busy`` is high and on the first sample strobed after it falls, the latter only if that sample is
  busy. A quiet sample is never held, so the reload after a packet keeps
  its place. The held samples are, with H the cycle of the gain handshake and N = AGC_TIME.SETTLE:

  - The first is the first sample strobed in or after the request cycle (``gain_valid`` rising), and for a
    restore the first strobed in or after the cycle after ``seq_ing_restore``, one cycle before its request.
  - Every held sample strobed up to H + 1 loads e from before the step. The ingress updates e in H + 2, so the
    held samples strobed from H + 2 on load the new e.
  - The last is the first sample strobed after the settle time. With N ≥ 1 it is the (N + 1)-th sample
    strobed from H + 1 on, because the settle time counts the N samples strobed from H + 1 on. With N = 0 it
    is the first sample strobed from H + 2 on for a step and from H + 3 on for a restore. A sample strobed in
    H + 1, and for a restore in H + 2, is then held as well.
  - A restore with S = 0 needs no step and is busy only in the cycle after ``seq_ing_restore``. It holds a
    sample strobed in that cycle and the first sample strobed after it, at the unchanged e.

  At N = 0 the busy time of a step ends in H + 2, when e changes, so every sample strobed in it loads the e from
  before the step and only the sample after it loads the new one. At a sample rate of 8 MS/s or less with a front
  end that is ready at once, no sample is strobed in the busy time at all. With AGC_CFG.DC_GAIN set, e follows the step, so a DC offset that enters
  ahead of the gain is removed at the new gain from the end of the settle time on. Without the hold, d would keep
  the DC from before the step and follow the new one only by the loud step of 8·2\ :sup:`QUANT_SHIFT`/2\ :sup:`s`
  LSB per sample. That residue is constant, so it correlates with itself at lag L and keeps the metric above
  REARM_THRESHOLD after the preamble, at times above THRESHOLD. For example, a −16 dB step on a DC of
  (1,000, 1,000) leaves a residue of about 1,000 LSB in magnitude that falls by about 0.7 LSB per sample at
  DC_SHIFT 10, and fine timing can then find the head of the first long training symbol periodic. With DC_GAIN
  clear, e is the block mean, and the hold replaces what d took from the preamble before the step with the
  estimate from noise.

A loud step never carries the rounded d past x, so d stays within its 32 bits. The settle count and d are kept
by a clear and while the receiver is disabled. A DC offset that moves while the receiver is disabled is therefore
removed by the plain filter after the enable, and the metric can trigger on it as it decays. Set CTRL.SOFT_RESET
after such a change, for example a retune, so that the blocker settles again from the first sample.

**Quantizer.** Each part of y is shifted right by q with rounding. If either part then
exceeds ±7, the sample is shifted further by the smallest number of whole bits at which both parts fit, instead of
clipping each part, so a loud sample keeps its angle and the coarse frequency is not pulled towards multiples of a
quarter turn. Choose QUANT_SHIFT so that the listen noise floor is 1 to 2 LSB after the shift.

The shift q follows the gain of the front end. With S the sum of the gain steps accepted since the gain of listen
(``ing_det_gain_sum``, the sum that the restore returns to zero),

.. math::

   q = \min\left(15, \max\left(0,\ \text{QUANT\_SHIFT} + k(S)\right)\right), \qquad
   k(S) = \left\lfloor S / (20 \log_{10} 2) \right\rfloor

so the noise after the shift stays 1 to 4 LSB when a step is held, for example while a packet waits for its
header result and a trigger is taken. In listen S = 0 and q = QUANT_SHIFT. k(S) is a constant table over
S = −31 to 31. It is −1 for S = −1 to −6, −2 for −7 to −12 and so on down to −6 for −31, and 0 for S = 0 to 6,
1 for 7 to 12 and so on up to 5 for 31. q is registered, so a change of S or DET_CFG reaches the quantizer in the
next cycle. S changes in the cycle after the gain handshake and a sample is quantized in the cycle after its
strobe, so the shift of a step applies from the sample strobed in the cycle after the handshake. The loud test and
the loud step keep QUANT_SHIFT, because they refer to the gain of listen.

The shift s used is the smallest s ≥ q at which both rounded parts lie within ±7. For s ≥ 1 that holds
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

**Period flags.** For every sample the detector also drives ``det_ft_flags`` with a one-cycle
``det_ft_flags_valid``, in the cycle of that sample's trigger decision and whether armed or not. The flags are
*full* (i ≥ L + W − 1), *periodic* (the sample is above) and *aperiodic* (it is below). Fine timing uses them to
find the end of the preamble (see the Fine timing document, section Spans and preamble tracking). They add no
flop that runs while the receiver listens.

**Clear.** ``seq_det_clear`` (enable, soft reset, commit and the end of a gain restore) zeroes P, E, the sample
count i and the counter, arms the detector and lowers the trigger. Every sample in flight is dropped, so the first
sample strobed after the clear cycle is i = 0 and no trigger can occur before sample L + W − 1 + K − 1 of the new
run. The blocker's DC estimate and its settle count are kept.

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

**Packet DC estimate.** The blocker's estimate is not handed to the ingress, because at the trigger it already
holds part of the preamble. A second estimator forms the mean of the raw input over blocks of 512 samples taken
while no packet is received, and the take hands over a block that ended before the preamble could have started.

A raw sample is *busy* when ``seq_x_front_en``, ``det_seq_trigger`` or ``seq_det_take`` is high in the cycle of
its strobe, and *quiet* otherwise. ``seq_x_front_en`` is the sequencer's front-end gate enable, which is high from
the start pulses of a packet until its last window has been captured and while a gain step or restore settles. A
sample is *loud* when either part of its blocker output y (above, with the estimate d before the sample) satisfies
y ≥ 8·2\ :sup:`QUANT_SHIFT` or y < −8·2\ :sup:`QUANT_SHIFT`. With the listen noise at 1 to 2 LSB after the
shift, as QUANT_SHIFT must be chosen, that is 4 to 8 noise standard deviations, so noise alone makes a block loud
with a probability below 10\ :sup:`−12`. The data of a packet that is on the air but not received (a refused
trigger, or a packet closed before its end) makes at least 3 % of the samples loud from 10 dB SNR up, about 16 in
a block, and nearly all of them at 20 dB. Below 10 dB its block mean is small against the noise.

The estimator keeps a count c (0 to 511), a sum A per part, a loud count, a guard flag, a newest snapshot with a
state and an older snapshot with a valid flag.

* A busy sample is dropped. It sets c = 0 and the guard flag.
* ``seq_det_clear`` sets c = 0 and drops a sample strobed in its cycle. It leaves the guard flag as it is.
* A quiet sample x sets A = x when c = 0 and A = A + x otherwise, counts itself if it is loud (the count restarts
  with c = 0 and stops at 8), and then c = (c + 1) mod 512. The sample with c = 511 completes a block. With the
  guard flag set, the block is discarded and the flag cleared. Otherwise the block is stored: its mean
  m = ⌊(A + 2\ :sup:`8`)/2\ :sup:`9`⌋ per part (A including x) becomes the newest snapshot, *loud* if the block
  holds 8 or more loud samples and *young* otherwise.

The age of the newest snapshot is the number of quiet samples since the last sample of its block. A young newest
snapshot becomes *trusted* at the quiet sample at which its age reaches

.. math::

   D = L + W + K + 1

with L and W limited as below and K = 0 taken as 1, and it becomes *rejected* at any busy sample or clear before
that. D is at most 512. The sample that completes the next block gives the newest an age of 512, so it is
promoted first when D = 512 and then replaced. A newest snapshot that is trusted when the next block is stored
(after its promotion in the same sample) is copied to older, which sets the older valid flag. Any other newest
snapshot is dropped by the store, so older always holds the last trusted block.

Every trusted block ended before the preamble of the packet that is taken: at high SNR the correlation window is
full L + W − 1 samples after the preamble starts, the trigger follows K − 1 samples later, and the trigger
decision comes 16 cycles after the strobe, by when at most two more samples have been strobed. At lower SNR a
later trigger can leave a few preamble samples in a trusted block, whose sum over whole periods is close to zero
and which stays small against the noise. The guard flag discards the first block after every busy sample, so the
samples of a packet beyond its last window (the timing advance and the channel tail, at most CP samples) never
enter a stored block. The first stored block after a packet ends 1,024 quiet samples after the front-end gate
closed at the earliest.

At ``seq_det_take``, ``det_ing_dc`` is loaded with the first of these that exists:

#. the newest snapshot, if it is trusted,
#. the older snapshot, if it is valid,
#. the newest snapshot, if it is young or rejected,
#. the blocker's estimate d, rounded and saturated to 16 bits.

It holds until the next take. ``rst_n`` empties both snapshots and clears c, the loud count and the guard flag,
so a packet needs 512 + D quiet samples after reset or enable to find a trusted block. Because the blocker
settles on the first sample after reset, only that sample of the first block can be loud, whatever the DC
offset. A later DC step of 8·2\ :sup:`QUANT_SHIFT` or more keeps the samples loud while d moves towards it by
the loud step, so the blocks of that time are loud (one or two at DC_SHIFT = 6 for a step of 1,000 LSB at
QUANT_SHIFT = 5). A packet that triggers before the first trusted block gets a
young or rejected block, which holds fewer than 8 loud samples of its preamble, or, when there is none, the
blocker's estimate, which holds part of the preamble and is therefore neither reloaded nor held.
``seq_det_clear`` keeps the snapshots, because they were taken at the gain of listen, to which every packet's
restore returns.

The error of a trusted snapshot is the mean of 512 noise samples, with variance σ²/512 for a complex noise
variance σ², plus at most half an LSB of rounding per part. After a packet, a fresh snapshot needs 1,024 + D quiet
samples, so packets with shorter gaps reuse the last trusted block from before, which is accurate as long as the
DC offset has not changed since.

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
   * - ``det_ft_flags_valid`` for sample n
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
   * - ``seq_x_front_en``
     - in
     - Front-end gate enable of the sequencer, marks samples of a packet as busy
   * - ``ing_det_gain_sum``
     - in
     - Sum of the gain steps accepted since the gain of listen, sets the quantizer shift
   * - ``ing_det_removed_dc``
     - in
     - DC estimate that the ingress removes, held in d during a header wait and a gain step when the take handed
       over a block mean
   * - ``seq_det_hdr_wait``
     - in
     - The front packet waits for its header result
   * - ``ing_det_gain_busy``
     - in
     - A gain step or restore is requested or settling, holds d at the removed DC after a block-mean take
   * - ``det_seq_trigger``
     - out
     - Trigger level
   * - ``det_ing_dc``
     - out
     - Packet DC estimate, loaded at the take
   * - ``det_x_coarse_valid``, ``det_x_coarse_freq``
     - out
     - Coarse frequency word and its strobe
   * - ``det_ft_flags_valid``, ``det_ft_flags``
     - out
     - Full, periodic and aperiodic flags of one sample and their strobe (see Period flags)

Flops and listen power
----------------------

The detector holds 2,929 flop bits. A flop bit counts as enabled in every cycle in which its gate is open.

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
   * - DC estimate, settle count and quantizer
     - 89
     - 1
     - 11.1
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
   * - Packet DC estimate: count, loud count, guard, reload, states and block sums
     - 69
     - 1
     - 8.6
   * - Packet DC estimate: snapshots
     - 64
     - 1 in 512 samples
     - 0
   * - Reload window, fresh mean, half sums and flags
     - 80
     - 0 in listen
     - 0
   * - Quantizer shift under a held gain, gain step flag
     - 5
     - 0 in listen
     - 0
   * - Total
     - 2,929
     -
     - 155

The widths come from the RTL. The testbench counts the edges of every gated clock and weighs them with these
widths. On noise at one sample every 8 cycles it measures 152 enabled bits per cycle (``detect_noise``).

Verification
------------

``make test-detect`` runs the twenty-seven cases of ``dv/unit/detect``. The testbench drives samples with random
gaps of 8 to 12 cycles (exactly 8 in ``detect_noise``), acts as the sequencer (it takes triggers, lets the first one wait
five samples, holds ``seq_x_front_en`` high from the cycle after a take for 2,600 samples, and clears after every
other packet at a random phase of the sample slot), and dumps every input sample, trigger and event. Where a case
holds a gain step, the testbench also acts as the ingress. It removes the packet estimate from the cycle after the
take, raises ``ing_det_gain_busy`` at the request, makes the handshake a set number of cycles later, changes
``ing_det_gain_sum`` in the cycle after the handshake and ``ing_det_removed_dc`` (the packet estimate scaled by the
rounded gain) one cycle later, counts the settle time in samples strobed from the cycle after the handshake on, and
applies the step to the input, DC included, from a sample strobed two or more cycles after the handshake. At the end
of the packet it restores the gain in the same way, starting one cycle after the restore pulse, and keeps
``seq_x_front_en`` high until the cycle after the restore has settled. ``check.py`` replays the input through a
model written from the equations above, with the held samples taken from the rule in the Gain step paragraph. It
checks the testbench's busy times against that rule, and compares exactly the trigger after every sample, d after
every sample, the period flags of every sample, and the DC estimate at every take against the model's block means,
snapshot states and choice.
It reports which source each take used and the largest error of a block estimate against the true offset, and
compares every coarse word from a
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
       largest single-sample metric is 0.29 (reached with W = 32). 152 flop bits are enabled per cycle
   * - ``detect_reset_cfg``
     - 300,000 samples with the reset values of DET_CFG and DET_THRESH (T = 0.25, T\ :sub:`r` = 0.0625,
       K = 16, W = 64, DC_SHIFT = 6) and a commit that keeps W. All 46 packets are detected inside their
       preamble with no other take. The smallest preamble metric peak is 0.40 and the largest metric outside
       the packets 0.17. The coarse error at the take is 3.2·10\ :sup:`−4` rms (worst 8.2·10\ :sup:`−4`)
       turns per sample. 29 takes use the newest block and 17 the older one, because the newest was still young
   * - ``detect_lag48``
     - 40,000 samples with L = W = 48, a lag that is not a power of two, and a commit to W = 40. All 6 packets
       are detected. The coarse error at the take is 3.8·10\ :sup:`−4` rms (worst 6.6·10\ :sup:`−4`) turns per
       sample
   * - ``detect_weak``
     - 40,000 samples at a 16 times lower input level with QUANT_SHIFT = 5. All 5 packets are detected
   * - ``detect_quant0``
     - 40,000 samples at a 256 times lower input level (noise 4 LSB rms) with QUANT_SHIFT = 0, so that parts of
       −8 to 8 reach the quantizer unshifted and the rule for a shift of 0 decides. All 5 packets are detected
       and the triggers match the model exactly. The noise is 4 LSB after the shift, above the range that
       QUANT_SHIFT must give, so all 44 blocks are loud and every take uses the blocker's estimate
   * - ``detect_short_window``
     - 40,000 samples with L = W = 16 and QUANT_SHIFT = 10, a noise floor of 1 LSB after the shift. The window
       sums at the takes are small (\|P\| of 62 to 118), which tests the normalization ahead of the CORDIC. All 6
       packets are detected and the coarse words are within 0.33 angle LSB of the model
   * - ``detect_dc_quiet``
     - 60,000 samples at 30 dB (noise 45 LSB rms per part), DC_SHIFT = 6, QUANT_SHIFT = 5, the first packet 400
       samples after reset. The first take comes before any block is stored and uses the blocker's estimate. The
       other 8 use a trusted block (5 newest, 3 older), whose error against the true offset is at most 4.2 LSB
       against a limit of 12
   * - ``detect_dc_step``
     - 80,000 samples with the first packet 520 samples after reset, gaps of 600 to 3,600 samples and a DC step
       from (310, −170) to (−520, 260) at sample 40,000. All 18 packets are detected. The first take finds only
       a young block and uses it, 5 takes use a block stored before the previous take
   * - ``detect_dc_refused``
     - 60,000 samples at 20 dB without a DC offset (noise 141 LSB rms, QUANT_SHIFT = 7, DC_SHIFT = 10), gaps of
       200 to 600 samples, and every second packet refused, so that its data runs with the front-end gate closed.
       21 blocks are loud, all 10 takes use the older snapshot, and its error against the true offset is at most
       15.3 LSB against a limit of 30. With the loud count taken out of the design and the model
       (a probe, not committed), a block of refused data is used and the error is 112 LSB
   * - ``detect_dc_long``
     - 60,000 samples with L = W = 128 and K = 255, so D = 512, at 20 dB without a DC offset. A newest block is
       trusted only in the sample that stores the next one, so all 8 takes use the older snapshot, with an error
       of at most 14.3 LSB against a limit of 30
   * - ``detect_loud_re``
     - 60,000 samples with a burst of +6,000 LSB on the real part only for 12 samples every 700 while no
       packet is on the air, so that only the real part is loud. The burst is shorter than L, so it cannot
       trigger. All 9 packets are detected, 42 blocks are loud, and the takes use 1 newest and 8 older blocks.
       A block that holds fewer than 8 burst samples is not loud and is used, so the largest block error
       against the true offset is 79.7 LSB, which is reported and not checked
   * - ``detect_dc_settle``
     - 40,000 samples at 30 dB (noise 45 LSB rms, QUANT_SHIFT = 5, DC_SHIFT = 6) with a DC offset of
       (400, −240), the reset thresholds and the first packet 1,500 samples after reset. No take comes before the
       first packet, and the largest metric outside the packets is 0.24. With a blocker that settles from zero
       instead, the metric stays above T from the first full window and the detector triggers at sample 142,
       which keeps the front end busy through the first packet's preamble
   * - ``detect_tail``
     - 200,000 samples at 30 dB without a DC offset, gaps of 700 to 1,300 samples, and the front-end gate held
       for 2,330 samples after each take, so that it closes 87 to 107 samples before the data ends. All 56
       packets are detected with no other take. With a blocker that takes the full step on loud parts, its
       offset at the end of the data is 163 LSB rms and 6 takes follow 104 to 160 samples after the data
   * - ``detect_dc_shift_commit``
     - 80,000 samples as in ``detect_tail`` with DC_SHIFT = 6 at reset and a commit to 10 halfway, after the
       settle count has stopped at 64. The blocker stays settled, so it neither restarts its running mean nor
       drops the loud step. All 22 packets are detected with no other take. A model in which the
       commit unsettles the blocker differs from the design at a coarse word
   * - ``detect_dc_listen_step``
     - 20,000 samples of noise at 1.41 LSB after the shift (QUANT_SHIFT = 5, DC_SHIFT = 6, L = W = 32, reset
       thresholds) with a DC step of (16, −12)·2\ :sup:`QUANT_SHIFT` at sample 3,000. Every take holds the
       front end for 170 samples and is followed by a clear. Two trigger events are allowed and two occur, the
       second take reloads the fresh mean, and the triggers match the model. A blocker that reloads the block
       mean triggers every 249 samples
   * - ``detect_dc_listen_step_qs7``
     - The same with QUANT_SHIFT = 7 and the noise and step scaled by 4. Two trigger events
   * - ``detect_hdr_wait``
     - 60,000 samples at 30 dB, L = W = 32, QUANT_SHIFT = 5, DC_SHIFT = 6, a gain step of −10 dB about 17 samples
       after each take with AGC_TIME.SETTLE = 32, and a header wait over the last 600 of 2,400 busy samples,
       which begins before the data ends. All 19 packets are detected, no trigger falls in the 11,400 wait
       samples, and the triggers, d and the flags match the model. A blocker that is not held triggers in the
       waits
   * - ``detect_hdr_wait_12db``
     - 200,000 samples as in ``detect_hdr_wait`` with listen noise of 1 LSB after the shift (32 LSB rms) and a
       held step of −12 dB, which leaves 0.25 LSB at QUANT_SHIFT. The shift follows the held sum to 3, and no
       trigger falls in the 39,600 wait samples. With the shift kept at QUANT_SHIFT (a copy, not committed) 14
       trigger events fall in them, and none at −9 dB
   * - ``detect_hold_own``
     - 60,000 samples as in ``detect_hdr_wait`` without a DC offset and with the first packet 400 samples after
       reset. The first take comes before the first block, and with 2,400 busy samples and gaps of 700 to 1,300 no
       block is ever stored after it, so all 19 takes hand over the blocker's estimate and none of the 12,635 wait
       and step samples is held. Every packet is detected with no other take, and the triggers, d and the flags
       match the model. 8 trigger events fall in the waits, which the testbench does not take. With the design
       that held every packet, the trigger differs from the model from sample 2,481 on, in the first wait
   * - ``detect_gain_step_dc``
     - 60,000 samples at 20 dB (noise 141 LSB rms, QUANT_SHIFT = 7, DC_SHIFT = 10), L = W = 32, a DC offset of
       (1,000, 1,000) ahead of the gain, a −16 dB step about 17 samples after each take with the handshake two
       cycles after the request, AGC_TIME.SETTLE = 32, and the input stepped four samples after the removed DC.
       All 10 packets are detected, and 650 samples are held while a step or restore is busy and 10 after it.
       The restores' samples after the busy time are quiet and reload the blocker instead. With the detector of
       the design before the hold (a copy with the new port left open), the trigger differs from the model
       after the first packet
   * - ``detect_gain_step_settle0``
     - The same with AGC_TIME.SETTLE = 0 and the handshake one cycle before a strobe, so that the sample strobed
       after the handshake is held at the DC from before the step and only the sample after the busy time loads
       the new one. 20 samples are held while busy and 10 after it
   * - ``detect_gain_step_slow``
     - The same with AGC_TIME.SETTLE = 0 at one sample every 16 cycles and the handshake 6 cycles after a strobe,
       so that no sample of a step is strobed while it is busy. 10 samples are held after the steps, and 10
       restore samples while busy. A flag that is set only by a strobe that sees the step busy (a copy, not
       committed) holds no sample of a step, and its trigger differs from the model after the first packet
   * - ``detect_reload_window``
     - 60,000 samples at 30 dB (noise 45 LSB rms, QUANT_SHIFT = 5, DC_SHIFT = 6), L = W = 32, the reset
       thresholds, the first packet 1,200 samples after reset, then gaps of 130 to 250 samples and the front-end
       gate held for 2,100 samples after each take, so that the next preamble begins soon after the reload. All 26
       packets are detected, and 24 takes come while the reload window of the packet before is open. 11 of them
       find a fresh mean stored and load it, and 13 find none (rejected by the halves check or not yet latched)
       and load the block mean. With a reload that marks the fresh mean as stored (a copy, not committed), the
       trigger differs from the model at the third packet

The false-alarm target of one per 10\ :sup:`6` samples and the 99 % detection target are measured at the top
level, not here. The bound checker ``mgo_detect_chk`` asserts the sample spacing, that a trigger needs the armed
flag and L + W samples, the effect of take and clear, that no take comes within 21 cycles of the previous one,
the coarse latency, that ``det_ing_dc`` changes only after a take, that the quantizer shift equals
QUANT_SHIFT + ⌊S/6.0206⌋ limited to 0 to 15 one cycle after S or DET_CFG changes, and that a sample in a header
wait, and a busy sample held through a gain step, leaves d at the ingress's estimate when its own record of the
take says that a block mean was handed over. It also asserts that a second take in one busy span, with no quiet
sample since the first, finds the same source, and covers wait and step samples of a packet taken with the
blocker's estimate. ``mgo_detect_dc_chk`` asserts that a fresh mean is latched only at the M-th quiet sample of
an open window and changes only there, that a reload from it finds it stored in an open window, that no window
stays open past min(2D, 512) quiet samples, that a take with a fresh mean stored also finds a valid block
estimate, and that the flag for the holds changes only at a take and is set at every reload. It also keeps its
own record of a gain step busy since the last strobe and asserts the design's step flag against it, that its
gate is closed without a step, and that only a busy sample is held, and it covers a hold after the busy time
with and without a strobe inside it.
