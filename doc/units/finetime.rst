Fine timing
===========

Fine timing (``mgo_finetime``) confirms a trigger, places the LTS1 window and measures the fine frequency and the
noise of a packet. It works on the derotated stream. Each sample is reduced to 6 bits per part and correlated
against two host tables, the short-preamble period and the head of the long training symbol (LTS). The first
short-preamble peak confirms the trigger, the LTS peak and a leading-edge search before it place the window, and
the LTS1 and LTS2 samples give the fine frequency. A third correlator, with rotated short-preamble taps, answers
preemption candidates.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``mgo_finetime``
     - Power scaling, thresholds, peak search, abort causes, window start, candidate control
   * - ``mgo_finetime_corr``
     - Sample reduction, delay lines, the three correlators, magnitudes and threshold tests
   * - ``mgo_finetime_edge``
     - Magnitude history and the parallel leading-edge search
   * - ``mgo_finetime_fine``
     - Delay reads of LTS1, the sums C, P1 and P2, angle and noise
   * - ``mgo_finetime_taprot``
     - Rotation of the short-preamble taps for a candidate

Correlators
-----------

**Reduction.** The shift s follows the measured power P (``ing_ft_power``). With p the index of the highest set
bit of P, s = ⌊(p − 1)/2⌋ − 2 for p ≥ 7 and s = 0 otherwise, which puts the RMS of each part at 4 to 5.7 after
the shift. A sample part x becomes

.. math::

   q = \min(31, \max(-31, \lfloor (x + 2^{s-1}) / 2^{s} \rfloor))

with no rounding term when s = 0. s is recomputed at every sample strobe and applies from the next sample.

**Correlation.** With L\ :sub:`s` = FT_CFG.SP_TAPS and M = FT_CFG.LTS_TAPS (each limited to 1 to 64) and the
taps t from the tables,

.. math::

   c_{sp}[n] = \sum_{i=0}^{L_s-1} q[n+i]\,\overline{t_{sp}[i]}, \qquad
   c_{lts}[n] = \sum_{i=0}^{M-1} q[n+i]\,\overline{t_{lts}[i]}

Both are formed when sample n + L\ :sub:`s` − 1 (or n + M − 1) arrives, so every sample gives one result of each
correlator. A result is counted only once the correlator has received its full length of samples since
``seq_ft_start``. Before that it is below every threshold and its magnitude is zero.

Each correlator has its own delay line of 64 reduced samples, into which a new sample enters at position
length − 1, so that position i always meets tap i. The 64 taps are processed in 8 slots of 8 lanes, one slot per
cycle, and the products are summed in an 8-input tree and accumulated over the slots. This time-multiplexed form
needs 8 complex multipliers per correlator instead of 64, uses the 8-cycle sample slot exactly, and costs 16
cycles of latency, which is small against the timing rule below.

**Magnitude and threshold.** Each result gets the magnitude

.. math::

   m = \max(|c_{re}|, |c_{im}|) + \lfloor \min(|c_{re}|,|c_{im}|)/4 \rfloor + \lfloor \min(|c_{re}|,|c_{im}|)/8 \rfloor

which lies between −2.8% and +6.8% of \|c\|. The result is above its threshold when m\ :sup:`2` ≥ T, with

.. math::

   P_q = \min(255, \lfloor P / 4^{s} \rfloor), \qquad
   T_{sp} = \left\lfloor \frac{\mathrm{SP\_THRESHOLD} \cdot L_s \cdot P_q \cdot E_{sp}}{2^{16}} \right\rfloor, \qquad
   T_{lts} = \left\lfloor \frac{\mathrm{LTS\_THRESHOLD} \cdot M \cdot P_q \cdot E_{lts}}{2^{16}} \right\rfloor

where E\ :sub:`sp` and E\ :sub:`lts` are the tap energies Σ\|t[i]\|\ :sup:`2` over the used taps, which the
correlator lanes sum alongside the products. P\ :sub:`q` is the mean power of the reduced samples, so
L·P\ :sub:`q`·E is the correlation power of a matched signal at the full measured power, and the threshold field
is the squared normalized correlation ρ\ :sup:`2` in UQ0.16. A noise-only input gives ρ\ :sup:`2` of about 1/L
on average, and a matched signal at an SNR γ about γ/(1 + γ). The reset value 0x2000 is ρ\ :sup:`2` = 0.125. The
unit test uses 0x4000 (ρ\ :sup:`2` = 0.25). While P is zero no result is above either threshold.

Every result reaches the control logic 16 cycles after the strobe of its newest sample.

Search and window
-----------------

``seq_ft_start`` restarts the unit for a new packet and ``seq_ft_stop`` returns it to idle.

**Scaling.** Samples enter the delay lines reduced by a shift taken from the measured power. When the shift
changes, the lines rescale the samples they hold, so no correlation mixes two scales. LTS magnitudes are compared
in input units for the same reason.

**Confirmation.** A short-preamble peak is a result above T\ :sub:`sp` while the blanking count is zero. The peak
loads the blanking count with ⌊SP_TAPS/2⌋ (at least 1), and every later result decrements it. ``ft_x_sp_peak``
pulses one cycle after the result of each peak, and ``ft_seq_confirm`` with the first. After the confirmation a
later crossing counts as a peak only if it is twice the threshold, or if it comes one whole period after the
previous peak at no less than half its strength with no strong LTS result since. Once an LTS peak is pending and the
preamble has gone quiet, crossings are ignored. The preemption exclusion uses the same test. Peaks are reported only
until the window is decided. If CONFIRM_PERIODS × SP_TAPS results pass after ``seq_ft_start`` without a peak,
``ft_seq_abort`` pulses with ``CauseNotConfirmed``.

**LTS peak.** After the confirmation the unit keeps the largest LTS magnitude above T\ :sub:`lts` and counts
the results since it was found. Every short-preamble peak clears it, and only results that come at least M
results after the last short-preamble peak are eligible, so that the kept position lies after the last
short-preamble period. When 16 results (the peak confirmation delay H) have passed without a larger one, the kept
result is the LTS peak, at position n\ :sub:`p`. It is the position of the first LTS sample as seen through the
strongest path. The leading edge and the window start are computed at once, but the window is released only
when at least ⌊5·SP_TAPS/4⌋ results have passed since the last short-preamble peak, because the short preamble
has then ended. A larger eligible LTS magnitude or a new short-preamble peak before that discards the result. If
SEARCH_TIMEOUT results pass after the last short-preamble peak without a released window or a pending one,
``ft_seq_abort`` pulses with ``CauseNoLts``.

**Leading edge.** The last 80 LTS magnitudes are kept in a shift register. When the peak is confirmed, the
magnitudes of the D = HISTORY_DEPTH positions n\ :sub:`p` − 1 to n\ :sub:`p` − D are compared in parallel
against ⌊m\ :sub:`p`·EDGE_FRACTION/256⌋, and a priority encoder picks the earliest one that reaches it:

.. math::

   k = \max\{\,j \in 1..D : m[n_p - j] \ge \lfloor m_p \cdot \mathrm{EDGE\_FRACTION}/256 \rfloor\,\}, \qquad
   k = 0 \text{ if none}

**Window.** The LTS1 window starts at

.. math::

   s = n_p - k - \mathrm{TIMING\_ADVANCE} \pmod{2^{20}}

The window is held until the result of sample s + N − 6, the last moment its deadline allows, and an LTS result
at least 1.5 times the held peak, or a new short-preamble peak, before then replaces it. A sidelobe early in a long
guard therefore cannot win over the true peak, while a correlation inside LTS1 that only matches a peak spread by
multipath (seen at N = 128) does not move the window. ``ft_x_window_valid`` then pulses with s. The LTS is
preceded by its guard, which may be a cyclic prefix of the LTS, so a window that starts up to the guard length
before the first path still holds a clean copy of the symbol. Only the guard must cover the advance plus the
delay spread.

**Timing rules.** The window must be decided before sample s + N − 1 leaves the derotator. With G the guard
length, this holds when both

.. math::

   M + H + D + \mathrm{TIMING\_ADVANCE} < N - 16, \quad H = 16, \qquad
   \lfloor 5 \cdot \mathrm{SP\_TAPS} / 4 \rfloor + D + \mathrm{TIMING\_ADVANCE} + 3 \le N + G

hold at every FFT size in use. At N = 128 with M = 64 the first leaves D + TIMING_ADVANCE < 32. The guard must
also cover TIMING_ADVANCE plus the delay spread, and G ≥ D + TIMING_ADVANCE keeps the edge search inside it.

Fine frequency and noise
------------------------

After the window is decided, every derotated sample with index s + N + k (k = 0 to N − 1) issues
``ft_fft_delay_req`` with ``ft_fft_delay_addr`` = (s + k) mod N one cycle after its strobe, and the LTS1 sample
r\ :sub:`1` returns FftReadLatency cycles later. With r\ :sub:`2` the LTS2 sample, the unit sums at full
precision (44 bits)

.. math::

   C = \sum_{k} r_2 \overline{r_1}, \qquad P_1 = \sum_k |r_1|^2, \qquad P_2 = \sum_k |r_2|^2

C is shifted right by b, the smallest shift that brings both parts below 2\ :sup:`18`, and a CORDIC in
vectoring mode (20 iterations) gives its angle θ in turns times 2\ :sup:`20` and its magnitude \|C\ :sub:`b`\|.
The results are

.. math::

   \mathtt{ft\_x\_fine\_freq} = \theta \cdot 2^{12 - \log_2 N}, \qquad
   \mathtt{ft\_x\_noise} = \left\lfloor \frac{P_1 + P_2 - 2 \cdot 2^{b} |C_b|}{2N} \right\rfloor

with the noise limited to 0 and 2\ :sup:`32` − 1. ``ft_x_fine_valid`` pulses 35 cycles after the strobe of
sample s + 2N − 1, which is 60 cycles after that sample entered the derotator. The first data sample enters the
derotator at least 8·(CP + 1) = 72 cycles after it, so the fine term is in place before the first data window.

Preemption candidate
--------------------

``seq_ft_candidate`` takes the difference Δ = ``det_ft_coarse_freq`` − ``derot_ft_freq`` between the new
trigger's coarse frequency and the derotator. In the derotated stream a new packet carries the residual offset
Δ, so its short preamble correlates with the rotated taps

.. math::

   t'[i] = \mathrm{round}(4 \cdot t_{sp}[i] \cdot e^{+j 2\pi \phi_i}), \qquad
   \phi_i = \mathrm{round}_{16}(i\,\Delta \bmod 2^{32})

where round\ :sub:`16` keeps the upper 16 bits of the phase with rounding. The magnitude of
Σ q[n+i]·conj(t'[i]) then equals that of the unrotated correlation of an offset-free preamble. The taps are
rotated once per candidate in a CORDIC (12 iterations), one tap per cycle, and the rotation is done in about 80
cycles. Rotating the taps instead of the samples costs 64 CORDIC operations per candidate and lets the candidate
correlator share the short-preamble delay line, while rotating the samples would need a second phase accumulator,
a CORDIC per sample and a delay line of its own, because the short-preamble correlator keeps serving the current
packet. Δ is taken once, at the candidate pulse.

The candidate correlator sums at four times the tap scale and is scaled back by ⌊(c + 2)/4⌋ per part before the
magnitude. Its first result above T\ :sub:`sp` after the rotation pulses ``ft_seq_candidate_confirm``, unless
the unrotated correlator is above T\ :sub:`sp` in the same result while the unit still looks for short-preamble
peaks (before the window is decided). Such a peak belongs to the current packet, whose search takes it, so a
trigger that repeats the current packet's own preamble is not confirmed. If
CONFIRM_PERIODS × SP_TAPS results pass after the candidate pulse without one, ``ft_seq_candidate_fail`` pulses.
``seq_ft_start`` and ``seq_ft_stop`` cancel a candidate without an answer, and a new candidate pulse restarts it.

Limitations
-----------

* The unit takes the short-preamble period L as SP_TAPS, for the confirmation window, the candidate window and
  the blanking. It therefore needs L = SP_TAPS, which limits L to 64 until the detector lag is routed to it.
* The thresholds follow ``ing_ft_power`` as it stands. Until the ingress has measured the first power window of
  a packet, the value of the previous packet is used (after reset it is zero, and no peak is accepted).
* If the LTS1 peak stays below T\ :sub:`lts`, the LTS2 peak is taken and the window lands one symbol late.

Verification
------------

``make test-finetime`` drives the derotated stream directly with a generated packet: 40 samples of noise, 16
periods of a 64-sample short preamble, a guard that is a cyclic prefix of the LTS (N/4 samples), LTS1, LTS2 and
data, through a channel of two paths (gain 0.8, and gain 1.0 four samples later), with AWGN and a residual
frequency offset. The testbench models buffer A and the delay-read port. The expected window start is the first
path's LTS1 position minus the advance, taken from the channel. The expected fine frequency and noise come from a
double-precision model of the sums over the decided window. The LTS sequence is the best of up to 40 random QPSK
draws by head sidelobe level, as an air interface would choose it. Thresholds are ρ\ :sup:`2` = 0.25 except in
two packets that lower the LTS threshold to 0.05, so that the LTS head crosses it inside the short preamble. With
M = 32 the head also fits between two short-preamble peaks, and only the quiet period keeps the window in place
(the run fails with that rule removed).

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 10 6 12 14 14

   * - Run
     - N
     - SNR
     - Offset (bins)
     - M
     - Window error
     - Fine − model (words)
     - Noise vs model
   * - ``finetime_timing128``
     - 128
     - 20 dB
     - 0
     - 64
     - 0
     - −28
     - +0.02%
   * - ``finetime_timing128``
     - 128
     - 20 dB
     - +0.2
     - 64
     - 0
     - −2
     - +0.04%
   * - ``finetime_timing128`` (ρ² 0.05)
     - 128
     - 20 dB
     - 0
     - 64
     - 0
     - −10
     - +0.07%
   * - ``finetime_timing128`` (ρ² 0.05)
     - 128
     - 20 dB
     - 0
     - 32
     - 0
     - +5
     - +0.04%
   * - ``finetime_timing1024``
     - 1024
     - 20 dB
     - 0
     - 64
     - 0
     - +1
     - +0.02%
   * - ``finetime_timing1024``
     - 1024
     - 20 dB
     - −0.3
     - 64
     - 0
     - −1
     - −0.04%
   * - ``finetime_fine``
     - 128
     - 30 dB
     - +0.1
     - 64
     - 0
     - +16
     - +0.4%
   * - ``finetime_fine``
     - 128
     - 10 dB
     - −0.4
     - 64
     - 0
     - +13
     - −0.002%
   * - ``finetime_fine``
     - 256
     - 20 dB
     - +0.3
     - 64
     - 0
     - +14
     - +0.01%
   * - ``finetime_fine``
     - 1024
     - 10 dB
     - +0.45
     - 64
     - 0
     - +2
     - −0.001%

The fine frequency tolerance is 8·2\ :sup:`12`/N words (about 2\ :sup:`−17` turns of angle), the noise tolerance
2% plus 3·10\ :sup:`−5` of the mean power. Every window was decided at least 33 samples before its deadline.

The other runs check the aborts and the candidate. ``finetime_not_confirmed`` sends noise only and expects
``CauseNotConfirmed`` after CONFIRM_PERIODS × 64 samples (measured 257). ``finetime_no_lts`` sends a short
preamble with no training field and expects ``CauseNoLts`` SEARCH_TIMEOUT samples after the last peak.
``finetime_candidate`` starts a packet on noise and sends a candidate pulse before a short preamble with a
residual offset of +0.012, −0.014 (at 20 dB) and +0.003 turns per sample (at 3 dB). Each is confirmed within
65 samples of the preamble start. A candidate on noise fails after CONFIRM_PERIODS × 64 samples, and so does a
candidate whose Δ is forced to zero on a preamble at +0.012, which shows that the rotation is what recovers the
peak. A candidate whose preamble is taken by the current packet's own search also fails, and the current packet
is confirmed. After the window is decided, a candidate on a second preamble at the same offset is confirmed 65
samples after that preamble starts.

The checker (``mgo_finetime_chk``) asserts the input rate, that no sample arrives while the correlator slots of
the previous one still run, one confirm, window and fine result per packet in that order, exactly N delay reads
before the fine result, abort causes that match the phase of the search, and candidate answers only for an open
candidate.
