Fine timing
===========

Fine timing (``mgo_finetime``) confirms a trigger, places the LTS1 window, refreshes the coarse frequency and
measures the fine frequency and the noise of a packet. It correlates the derotated stream against two host
tables, the short-preamble period and the head of the long training symbol (LTS). The first short-preamble peak
confirms the trigger. Later peaks on the period refresh the coarse frequency, which is measured at full precision
on the raw ingress stream between the packet's own peaks. The LTS peak and a leading-edge search before it place
the window, and the LTS1 and LTS2 samples give the fine frequency. Short-preamble taps rotated by the offset of a
new trigger answer preemption candidates. On dispersive channels both tests can sum the results of several
consecutive samples, so that they collect the energy of every path (FT_SPAN).

Each sample is reduced once to 12 bits per part with a shift that is fixed early in the packet, and every
threshold is normalized by the energy of the samples actually correlated, so thresholds follow clipping, gain
steps and a second, stronger packet without any power measurement from the ingress. A result whose correlation
holds a sample taken while a gain step settles is not tested at all.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``mgo_finetime``
     - Peak search, abort causes, window decision, array assignment
   * - ``mgo_finetime_corr``
     - Scale, reduction, delay line, tap energies, window energies and threshold tests
   * - ``mgo_finetime_array``
     - One correlator array: tap fetch, Booth products, carry-save sum and accumulator
   * - ``mgo_finetime_code``
     - Monotonic 16-bit code of a magnitude
   * - ``mgo_finetime_edge``
     - History of LTS results and the parallel leading-edge search
   * - ``mgo_finetime_span``
     - Bases of the span sums, from the short-preamble codes and the LTS history
   * - ``mgo_finetime_chain``
     - Gain and detector-flag entries beside the raw queue, test masks, hidden results and the preamble chain
   * - ``mgo_finetime_freq``
     - Raw delay line, coarse products and sums, LTS1 delay reads, fine sums, shared multiplier
   * - ``mgo_finetime_queue``
     - Shift queue with a count, used for the raw samples and for their gain and flag entries
   * - ``mgo_finetime_coarse``
     - Line of waiting coarse segments with their energies, the sum's energy, the head's CORDIC and verdict
   * - ``mgo_finetime_coarse_test``
     - Coherence of the head and of the sum in the log domain, set-aside and restart decision
   * - ``mgo_finetime_angle``
     - Normalization, iterative vectoring CORDIC, coarse and fine frequency words, noise
   * - ``mgo_finetime_taprot``
     - Rotation of the short-preamble taps for a candidate
   * - ``mgo_finetime_cand``
     - Candidate control: hit bits of the last period, confirmation, fail counts and the tap rotation

Correlator
----------

The correlator (``mgo_finetime_corr``) turns every derotated sample into one result. Its arithmetic is exact
integer arithmetic and is specified here bit for bit.

.. list-table:: Correlator ports
   :header-rows: 1
   :widths: 20 6 14 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and asynchronous active-low reset
   * - ``start``
     - in
     - 1
     - Restarts the correlator for a new packet. Drops every sample and result in flight
   * - ``sample_valid``
     - in
     - 1
     - Sample strobe, at least 8 cycles apart and never in the cycle of ``start`` or the one after
   * - ``sample``
     - in
     - ``dsample_t``
     - Sample index (20 bits) and value (16-bit I and Q)
   * - ``a_cand``, ``b_cand``
     - in
     - 1
     - Array A (B) forms the candidate correlation for this sample. Sampled with ``sample_valid``, never both high
   * - ``sp_count``, ``lts_count``
     - in
     - 7
     - FT_CFG.SP_TAPS and FT_CFG.LTS_TAPS
   * - ``sp_threshold``, ``lts_threshold``
     - in
     - 16
     - FT_THRESH.SP_THRESHOLD and FT_THRESH.LTS_THRESHOLD
   * - ``cand_threshold``
     - in
     - 16
     - θ\ :sub:`cand`, the candidate threshold: SP_THRESHOLD, or the value that section Spans and preamble
       tracking gives
   * - ``sp_taps``, ``lts_taps``
     - in
     - 64 × ``tap_t``
     - Short-preamble and LTS tap tables, 4-bit signed parts
   * - ``cand_taps``
     - in
     - 64 × ``tap_t``
     - Rotated short-preamble taps of the candidate
   * - ``cand_energy``
     - in
     - 14
     - Energy of the first M\ :sub:`sp` candidate taps, sampled with ``cand_load``
   * - ``cand_load``
     - in
     - 1
     - New candidate taps are in place
   * - ``cand_ready``
     - out
     - 1
     - The candidate threshold product is up to date. Low after reset and from ``cand_load`` until then
   * - ``half_scale``
     - out
     - 1
     - The packet is loud and is derotated at half the input scale from its 17th sample on (see Scale). Drives
       ``ft_x_half_scale`` to the derotator, the noise and the channel estimator
   * - ``res_valid``
     - out
     - 1
     - One result per sample, 20 cycles after its ``sample_valid``
   * - ``res_raw_valid``
     - out
     - 1
     - Copy of ``res_valid`` that pops the raw queue of the coarse frequency, so that its fanout stays off the
       strobe's
   * - ``res_index``
     - out
     - 20
     - Index of the sample, which is the newest sample of every correlation in the result
   * - ``res_line``
     - out
     - 1
     - The sample entered the delay line
   * - ``sp_valid``, ``lts_valid``, ``cand_valid``
     - out
     - 1
     - The correlation was formed over a full window in this result
   * - ``sp_power``, ``lts_power``
     - out
     - 43
     - \|c\|\ :sup:`2` of the short-preamble and LTS correlations, zero when not valid
   * - ``sp_limit``
     - out
     - 43
     - Threshold T\ :sub:`sp` of the short-preamble test, zero when not valid
   * - ``sp_level``
     - out
     - 18
     - Signed level code(\|c\ :sub:`sp`\|\ :sup:`2`) − code(T\ :sub:`sp`), zero when not valid
   * - ``sp_above``, ``sp_strong``
     - out
     - 1
     - Short-preamble result above T\ :sub:`sp` and above 2T\ :sub:`sp`
   * - ``sp_code``
     - out
     - 16
     - code(\|c\ :sub:`sp`\|\ :sup:`2`), zero when not valid
   * - ``sp_tested``, ``lts_tested``
     - in
     - 1
     - The short-preamble and candidate tests (LTS test) of the next result are made. Stable from 7 cycles before
       ``res_valid``
   * - ``sp_span_log2``, ``lts_span_log2``
     - in
     - 2, 3
     - log2 of the spans W\ :sub:`sp` and W (at most 6)
   * - ``sp_span_base``, ``lts_span_base``
     - in
     - 46, 49
     - Sum of the terms of the last W\ :sub:`sp` − 1 (W − 1) results, stable from 4 cycles after a result
   * - ``sp_span_sum``, ``lts_span_sum``
     - out
     - 46, 49
     - S\ :sub:`sp` and S\ :sub:`lts` of the result
   * - ``sp_span_above``, ``lts_span_above``
     - out
     - 1
     - Span tests of the result
   * - ``sp_span_level``
     - out
     - 18
     - Level of the short-preamble span, zero when not valid
   * - ``sp_test_above``, ``lts_test_above``
     - out
     - 1
     - The test in use: the span test, or ``sp_above`` and ``lts_above`` at a span of one
   * - ``sp_test_level``
     - out
     - 18
     - Level of the short-preamble test in use, zero when not valid
   * - ``lts_test_value``
     - out
     - 49
     - S\ :sub:`lts`, or at a span of one \|c\ :sub:`lts`\|\ :sup:`2` (zero when not valid)
   * - ``lts_above``, ``lts_strong``
     - out
     - 1
     - LTS result above T\ :sub:`lts` and above 2T\ :sub:`lts`
   * - ``cand_above``
     - out
     - 1
     - Candidate result above T\ :sub:`cand`

Every output is registered and held between strobes, and every flag is low when its ``_valid`` is low.

**Scale.** ``start`` clears the strobe count k\ :sub:`s`. The first 16 samples after ``start`` (k\ :sub:`s` = 0 to
15) are scale samples, which the derotator delivers at the input scale. With x the 16-bit parts of a sample,

.. math::

   E_{16} = \sum_{k_s=0}^{15} \left(x_{re}^2 + x_{im}^2\right), \qquad
   s_0 = \max\left(0, \left\lfloor \frac{p - 18}{2} \right\rfloor\right)

where p is the index of the highest set bit of E\ :sub:`16`, and s\ :sub:`0` = 0 when E\ :sub:`16` <
2\ :sup:`18`. The packet is loud when s\ :sub:`0` ≥ 2 (E\ :sub:`16` ≥ 2\ :sup:`22`, a level of 362 LSB rms per
part and above). Then ``half_scale`` (h) rises and the derotator delivers every later sample at half the input
scale (see the Derotator document). Otherwise h stays low and the packet keeps the input scale. The line shift is
s = s\ :sub:`0` − h, between 0 and 7, so the reduced samples are the input over 2\ :sup:`s_0` at either scale.
Both stay fixed until the next ``start``. The shift puts the component RMS of the reduced samples between 90.5
and 181 (for s\ :sub:`0` ≥ 1), 21 to 27 dB below the clipping level, and a gain step of −27 dB after the scale
point still leaves an RMS of 4 to 8. h and s are registered 7 cycles after the strobe of the 16th sample, before
the derotator rounds the 17th, which leaves it at least 8 cycles after the 16th.

**Reduction.** From k\ :sub:`s` = 16 on, every sample is a line sample. Each part x is reduced to

.. math::

   q = \min\left(2047, \max\left(-2047, \left\lfloor \frac{x + 2^{s-1}}{2^s} \right\rfloor\right)\right)

with no rounding term when s = 0.

**Delay line.** The line has 64 positions, oldest at 0 and newest at 63. Every line sample enters at position 63
and moves every other sample down by one. v[j] denotes the line after the current sample has entered, and the
fill F is the number of line samples since ``start``, saturating at 64. Samples held from an earlier packet are
never read as part of a valid result.

**Tap counts.** Taps are right-aligned, and tap counts are whole groups of 8:

.. math::

   G_{sp} = \min(8, \max(1, \lfloor \mathrm{SP\_TAPS}/8 \rfloor)), \qquad M_{sp} = 8 G_{sp}

and likewise M\ :sub:`lts` from LTS_TAPS. Tap i (0 ≤ i < M) meets position 64 − M + i, so the result formed with
sample n + M − 1 is the correlation at position n, whose last sample is the newest one.

**Correlations.** With ``tap_t`` values t = t\ :sub:`re` + j t\ :sub:`im`,

.. math::

   c_{sp} = \sum_{i=0}^{M_{sp}-1} v[64 - M_{sp} + i]\,\overline{t_{sp}[i]}, \quad
   c_{lts} = \sum_{i=0}^{M_{lts}-1} v[64 - M_{lts} + i]\,\overline{t_{lts}[i]}, \quad
   c_{cand} = \sum_{i=0}^{M_{sp}-1} v[64 - M_{sp} + i]\,\overline{t_{cand}[i]}

so that Re c = Σ (v\ :sub:`re` t\ :sub:`re` + v\ :sub:`im` t\ :sub:`im`) and
Im c = Σ (v\ :sub:`im` t\ :sub:`re` − v\ :sub:`re` t\ :sub:`im`). Each part of c lies within ±2,096,128.

Two arrays form the correlations. Array A forms c\ :sub:`sp`, or c\ :sub:`cand` when ``a_cand`` is high. Array
B forms c\ :sub:`lts`, or c\ :sub:`cand` when ``b_cand`` is high. The correlation that an array does not form in a
result does not exist in it. Each array has 8 lanes and runs 8 slots per sample, one per cycle. In slot j, lane m
multiplies position 8j + m with tap 8(j − 8 + G) + m, and slots with j < 8 − G are skipped.

**Validity.**

.. math::

   \mathtt{sp\_valid} = \overline{a\_cand} \wedge F \ge M_{sp}, \quad
   \mathtt{lts\_valid} = \overline{b\_cand} \wedge F \ge M_{lts}, \quad
   \mathtt{cand\_valid} = (a\_cand \vee b\_cand) \wedge F \ge M_{sp}

Scale samples have ``res_line`` low and every ``_valid`` low.

**Tap energies.** ``start`` computes

.. math::

   E_{sp} = \sum_{i=0}^{M_{sp}-1} \left(t_{sp,re}[i]^2 + t_{sp,im}[i]^2\right), \qquad
   E_{lts} = \sum_{i=0}^{M_{lts}-1} \left(t_{lts,re}[i]^2 + t_{lts,im}[i]^2\right)

from the tables, and ``cand_load`` takes E\ :sub:`cand` = ``cand_energy``. The threshold products are

.. math::

   TE_{sp} = \mathrm{SP\_THRESHOLD} \cdot E_{sp}, \qquad
   TE_{lts} = \mathrm{LTS\_THRESHOLD} \cdot E_{lts}, \qquad
   TE_{cand} = \theta_{cand} \cdot E_{cand}

The tables and thresholds must be stable from ``start`` on, and the candidate taps from ``cand_load`` on. TE\
:sub:`sp` and TE\ :sub:`lts` are in place before the first result with a full window.

**Window energies.** The energy of the samples that meet the taps is kept as a running sum:

.. math::

   P_{sp} = \sum_{j=64 - \min(F, M_{sp})}^{63} \left(v_{re}[j]^2 + v_{im}[j]^2\right)

and P\ :sub:`lts` likewise with M\ :sub:`lts`. Every line sample adds its own energy and, once F exceeds M, takes
off the energy of the sample that left the window. The candidate uses P\ :sub:`sp`.

**Threshold test.** For a correlation c with threshold product TE and window energy P,

.. math::

   |c|^2 = c_{re}^2 + c_{im}^2, \qquad T = \left\lfloor \frac{TE \cdot P}{2^{16}} \right\rfloor

A valid result is *above* when \|c\|\ :sup:`2` ≥ T and \|c\|\ :sup:`2` > 0, and *strong* when \|c\|\ :sup:`2` ≥ 2T
and \|c\|\ :sup:`2` > 0. The test flags that the search reads (``sp_test_above``, ``lts_test_above`` and
``cand_above``) are also low when ``sp_tested`` (``lts_tested``) is low. ``sp_above``, ``lts_above``, the codes,
levels and span sums are not affected. The short-preamble and candidate tests use P\ :sub:`sp`, the LTS test P\
:sub:`lts`. Because \|c\|\ :sup:`2` ≤ E·P, the threshold field is the squared normalized correlation ρ\ :sup:`2`
in UQ0.16 of exactly the samples and taps that were correlated. A noise-only input gives ρ\ :sup:`2` of about 1/M
on average, and a matched signal at an SNR γ about γ/(1 + γ). The reset value 0x2000 is ρ\ :sup:`2` = 0.125.

**Timing.** ``res_valid`` rises exactly 20 cycles after ``sample_valid``, for scale samples as well. Each
array fetches the taps and samples of a slot one cycle ahead, forms the slot's products and carry-save sum in
the next cycle and accumulates in the one after, so the correlations are complete 11 cycles after the strobe.
One multiplier, in three pipeline stages, then forms the four squares and the two threshold products of the
sample in turn. The function code() is defined under the leading edge below.

Search and window
-----------------

``seq_ft_start`` restarts the unit for a new packet and ``seq_ft_stop`` returns it to idle. The period L is
DET_CFG.LAG, the detector's lag, and results are counted from the first line sample.

**Gain steps.** A raw sample is *unsettled* when the ingress holds a gain step busy at its strobe, which is from
the step's request until AGC_TIME.SETTLE samples after its acceptance (see the Ingress document, section Gain
control). Each raw sample carries this flag through the raw FIFO to its own result. With K\ :sub:`sp` = M\
:sub:`sp` + W\ :sub:`sp` − 1 and K\ :sub:`lts` = M\ :sub:`lts` + W − 1, the short-preamble and candidate tests
of result k are made only when none of the samples k − K\ :sub:`sp` + 1 to k is unsettled, and the LTS test only
when none of k − K\ :sub:`lts` + 1 to k is. A result that is not tested is never above. Its values still enter the
span sums and the edge history. Samples before ``seq_ft_start`` count as settled.

A window across a step is dominated by the samples on its louder side, so it behaves like a short correlation
that is normalized as a full one. At an alignment off the period such a window can cross the threshold, which is
why it is not tested.

A result whose short-preamble test is not made is *hidden* when the busy stretch of its newest unsettled sample
had lasted fewer than U = AGC_TIME.SETTLE + K\ :sub:`sp` samples at that sample. Hidden results do not count
towards the confirmation and candidate counts, and they hold NO_LTS and the LTS search as described below. A
step that the front end accepts late is therefore still not tested, but the counts run on after U samples, and
one busy stretch hides at most U + K\ :sub:`sp` − 1 results.

**Confirmation.** The first short-preamble result that is above T\ :sub:`sp` confirms the trigger.
``ft_seq_confirm`` and ``ft_x_sp_peak`` pulse one cycle after that result, and its sample becomes the end e\
:sub:`1` of the first peak. If CONFIRM_PERIODS × L line results that are not hidden pass without one,
``ft_seq_abort`` pulses with ``CauseNotConfirmed``.

**Later peaks.** After the confirmation, a result at sample k with r = k − e\ :sub:`last` is accepted as a
short-preamble peak when all of these hold:

* it is above T\ :sub:`sp` and r ≥ ⌊L/2⌋ (blanking),
* it lies on the period, (r mod L) ≤ 2 or (r mod L) ≥ L − 2, which allows missed peaks in between,
* its level v = code(\|c\|\ :sup:`2`) − code(T\ :sub:`sp`) is at least the level of the previous accepted
  peak minus 2048, which is half its normalized magnitude (code is defined under the leading edge below),
* no LTS peak is kept while r ≥ ⌊5L/4⌋ (the preamble has gone quiet).

The level is taken against the threshold, which follows the window energy, so a gain step between two peaks
does not change it.

A crossing off the period is ignored however strong it is. Every accepted peak pulses ``ft_x_sp_peak``, becomes
e\ :sub:`last`, clears the LTS search and cuts a coarse segment. Peaks are taken only until the window is decided.

**LTS peak.** An LTS result at sample k belongs to position n = k − M\ :sub:`lts` + 1. With n\ :sub:`last` =
e\ :sub:`last` − M\ :sub:`sp` + 1, the start of the last accepted peak's period, the result is *eligible* when

.. math::

   L \le n - n_{last} < L + N - 8

and it comes at least 2L + 2 results after the last hidden result. The unit keeps the largest eligible result above T\ :sub:`lts`. Once H = 16 results have passed without a
larger one it is kept as the LTS peak at position n\ :sub:`p`, and the leading edge and the window start are
computed at once. After that, only an eligible result with \|c\|\ :sup:`2` more than 2.25 times the kept one
(1.5 times in magnitude) replaces it. The LTS2 head lies at least G + N + L positions after n\ :sub:`last`, so it
is never eligible, and a missed LTS1 peak ends in NO_LTS rather than a window one symbol late.

**Leading edge.** The magnitudes of the last 80 LTS results are kept as 16-bit codes that compare like the
values. For v = \|c\|\ :sup:`2`,

.. math::

   \mathrm{code}(v) = v \ \text{ for } v < 2^{10}, \qquad
   \mathrm{code}(v) = 2^{10}(b - 9) + \left\lfloor v / 2^{b-10} \right\rfloor \bmod 2^{10} \ \text{ otherwise}

with b the index of the highest set bit of v. Results that do not exist enter the history as zero. When the
peak is kept, the codes of the D = HISTORY_DEPTH positions n\ :sub:`p` − 1 to n\ :sub:`p` − D are compared in
parallel against the code of the limit, and a priority encoder picks the earliest one that reaches it:

.. math::

   \lambda = \left\lfloor \frac{|c_p|^2 \cdot \mathrm{EDGE\_FRACTION}^2}{2^{16}} \right\rfloor, \qquad
   k = \max\{\,j \in 1..D : \mathrm{code}(|c[n_p - j]|^2) \ge \mathrm{code}(\lambda)\,\}, \qquad
   k = 0 \text{ if none}

**Window.** The LTS1 window starts at

.. math::

   s = n_p - k - \mathrm{TIMING\_ADVANCE} \pmod{2^{20}}

The window is held until the result of sample s + N − 6, the last moment its deadline allows, and released there
once r ≥ ⌊5L/4⌋. A replacing LTS result or a new short-preamble peak before then discards it.
``ft_x_window_valid`` then pulses with s. The LTS is preceded by its guard, which may be a cyclic prefix of the
LTS, so a window that starts up to the guard length before the first path still holds a clean copy of the
symbol.

**NO_LTS.** While no LTS result is held, ``ft_seq_abort`` pulses with ``CauseNoLts`` at the first result for
which r ≥ SEARCH_TIMEOUT or n − n\ :sub:`last` ≥ L + N − 8, and which comes at least 2L + 2 results after the last
hidden result. A step that hides peaks of the preamble therefore neither ends the search inside the preamble nor
lets the LTS test run on it. With TRACK, NO_LTS also waits until the chain of peaks has ended (see Preamble
tracking).

Spans and preamble tracking
---------------------------

On a dispersive channel a single result carries one path, which can hold a small part of the channel energy.
FT_SPAN lets both tests sum consecutive results and, with TRACK, changes the rules of the short-preamble chain. With its
reset value the search is exactly the one described above.

**Spans.** Each term of a span is the value of the code of \|c\|\ :sup:`2`, which keeps the 11 leading bits:

.. math::

   t(v) = v \ \text{ for } v < 2^{10}, \qquad
   t(v) = \left\lfloor v / 2^{b-10} \right\rfloor \cdot 2^{b-10} \ \text{ otherwise}

with b the index of the highest set bit of v. With W\ :sub:`sp` = 2\ :sup:`SP_SPAN` and W =
2\ :sup:`min(6, LTS_SPAN)`, the sums at result k are

.. math::

   S_{sp}(k) = \sum_{j=0}^{W_{sp}-1} t\left(|c_{sp}(k-j)|^2\right), \qquad
   S_{lts}(k) = \sum_{j=0}^{W-1} t\left(|c_{lts}(k-j)|^2\right)

where k − j counts every result since ``seq_ft_start``, scale samples included. A result that does not exist,
for example a candidate result of array A, counts as zero, and so does a result before the start. The correlator
adds the new term to a base that ``mgo_finetime_span`` forms from the code histories after the previous result,
and tests the sums while the result moves to its output, so the search sees registered span flags.

**Short-preamble span.** With W\ :sub:`sp` > 1 a short-preamble result is above when it is valid, S\ :sub:`sp`
> 0 and S\ :sub:`sp` ≥ W\ :sub:`sp` T\ :sub:`sp`, with T\ :sub:`sp` of result k, and its level is

.. math::

   v = \mathrm{code}(S_{sp}) - \mathrm{code}(W_{sp} T_{sp})

This test and level replace the single result in the confirmation and in the later peaks. The candidate keeps
a single-result test with the threshold product TE\ :sub:`cand` = min(65,535, W\ :sub:`sp` SP_THRESHOLD) E\
:sub:`cand`, and the rule that a short-preamble result takes precedence over a candidate before the confirmation
then needs \|c\ :sub:`sp`\|\ :sup:`2` ≥ W\ :sub:`sp` T\ :sub:`sp` and \|c\ :sub:`sp`\|\ :sup:`2` > 0. A
lower SP_THRESHOLD for the span therefore leaves the candidate's noise rate as it was.

**LTS span.** With W > 1 an LTS result is above when it is valid, S\ :sub:`lts` > 0 and S\ :sub:`lts` ≥ W
T\ :sub:`lts`. The result of position n stands for the positions n − W + 1 to n and is eligible when

.. math::

   L \le n - W + 1 - n_{last}, \qquad n - n_{last} < L + N - 8

The unit keeps the largest eligible S\ :sub:`lts` that is above, and H = 16 results without a larger one keep it
at position n\ :sub:`p`, the newest position of the span. Until then any eligible result with a larger S\
:sub:`lts` replaces it. The span decides presence and the peak, and the leading edge places the window.
The edge search works as for a single result with n\ :sub:`p`, but it compares D' = min(63, W − 1 +
HISTORY_DEPTH) positions and takes the limit from the largest single result of the span:

.. math::

   \lambda = \left\lfloor \frac{t(|c|^2_{max}) \cdot \mathrm{EDGE\_FRACTION}^2}{2^{16}} \right\rfloor, \qquad
   |c|^2_{max} = \max_{0 \le j < W} |c_{lts}(n_p - j)|^2

The window then starts at s = n\ :sub:`p` − k − TIMING_ADVANCE as above. Because the strongest result of the
span reaches its own limit, k is at least the distance from n\ :sub:`p` back to it, and a weaker first path up
to D' positions before n\ :sub:`p` is found even when a later path is stronger. The NO_LTS rule is unchanged.

A kept span is replaced only by an eligible span that is above, has a larger S\ :sub:`lts` and holds a larger
single result than the kept span, the two largest results compared as codes:

.. math::

   S_{lts}(n) > S_{lts}(n_p) \quad \text{and} \quad
   \mathrm{code}\Bigl(\max_{0 \le j < W} |c_{lts}(n - j)|^2\Bigr) >
   \mathrm{code}\Bigl(\max_{0 \le j < W} |c_{lts}(n_p - j)|^2\Bigr)

The edge search and window start are then computed again for the new span. Every path's correlation with the
LTS head is a copy of the sequence's autocorrelation scaled by the path's gain, so a span of LTS1 content after
the kept paths holds only their sidelobes. On a channel with a dominant path none of these reaches the kept
span's largest result, however many of them the span adds up. A span kept on noise or weak content in the guard
is still corrected by the LTS1 span, whose strongest path lies above it. A span that is not yet kept is replaced
by any larger span, as before. Once the window has been released the search is over and nothing replaces it.

**Preamble tracking.** With TRACK set the chain of later peaks ends with the preamble, and the detector tells
where that is. A channel keeps a periodic input periodic after its own memory, so the detector's lag-L metric
(see the Detector document) stays high through the preamble on every channel and falls once the window of its
products leaves it, whatever the level of the fine-timing results. The detector hands two flags per raw sample,
*periodic* (the metric is at or above DET_THRESH.THRESHOLD, the trigger test) and *aperiodic* (it is below
DET_THRESH.REARM_THRESHOLD, the re-arm test), and each travels with its raw sample to that sample's result. The
flags of a result are *known* when the detector's sums held at least L + W\ :sub:`det` − 1 samples and none of the
samples k − L − W\ :sub:`det` + 2 to k is unsettled, W\ :sub:`det` being DET_CFG.WINDOW.

The chain is *open* from the confirmation until the first result at which either holds:

* the last ⌈W\ :sub:`det`/2⌉ results with known flags were all aperiodic, counting from the result after the
  confirming one (results with unknown flags neither count nor break the run),
* SEARCH_TIMEOUT results have passed since the confirming result e\ :sub:`1`, every result counted.

It then stays closed until ``seq_ft_start``. A later short-preamble result k is accepted as a peak when the chain
is open, its flags are not known to be aperiodic, and:

* one of the results k − L + 1 to k has known periodic flags, or none of the results k − 2L + 1 to k has known
  aperiodic flags, counting every result since ``seq_ft_start``,
* it is above T\ :sub:`sp`, r ≥ ⌊L/2⌋ and it lies on the period, as without TRACK,
* v ≥ v\ :sub:`max` − 1536, where v\ :sub:`max` is the largest level of the confirming result and of the peaks
  accepted since, in place of v ≥ v\ :sub:`prev` − 2048,
* no LTS peak is kept while the preamble is quiet (q ≥ ⌊5L/4⌋, below),
* no LTS result is held (kept or not) while *aperiodic seen* is set (below).

The period that a true peak ends lies in the preamble, so its detector windows hold preamble products, and at
3 dB and above the metric of at least one of its results reaches DET_THRESH.THRESHOLD. After the preamble the
results stay periodic for about W\ :sub:`det`/2 results plus the channel's memory, and the first aperiodic result
comes about 3W\ :sub:`det`/4 results plus that memory after it, sooner at low SNR. A crossing on the period is
therefore accepted up to about max(L + W\ :sub:`det`/2, 3W\ :sub:`det`/4) results plus the channel's memory after
the preamble and refused after that. With W\ :sub:`det` ≤ 2L, which the interface specification requires with
TRACK, the reach is about L + W\ :sub:`det`/2 results plus the memory. At 0 dB the preamble's metric, about (S/(S +
N))\ :sup:`2` = 0.25, lies at DET_THRESH.THRESHOLD, so a period can pass without a periodic result. The metric
then seldom falls below DET_THRESH.REARM_THRESHOLD, and the second term keeps those peaks, while after the
preamble aperiodic results come within a few results of each other. A result whose own metric lies between the
two thresholds does not refuse its peak. Any number of peaks may be missed while the chain is open.

A result counts for q when it is above and r mod L lies from L − 2 to ⌊L/8⌋ + 2, r counted from the last
accepted peak. The unit keeps k\ :sub:`1`, the last such result, and k\ :sub:`0`. The confirming result sets
both. A later such result at k first sets k\ :sub:`0` = k\ :sub:`1` if k − k\ :sub:`1` ≥ ⌊L/2⌋, and then k\
:sub:`1` = k. At result k, q = k − k\ :sub:`1` if k − k\
:sub:`1` ≥ ⌊L/2⌋, and q = k − k\ :sub:`0` otherwise, both taken before k updates them.

The unit keeps one flag, *aperiodic seen*. The confirmation and every accepted later peak clear it, and a result
with known aperiodic flags sets it. The decisions of a result use the flag as it stood before that result, which
is the same because a result with aperiodic flags is neither periodic nor accepted as a later peak. While the flag
is clear, an LTS result whose flags are known and periodic is not eligible, because its window can lie on preamble
content. Once a known aperiodic result has followed the last accepted peak the detector window has left the
preamble, and periodic flags no longer refuse LTS results. The LTS1 head seen through a dispersive channel and
the detector's 4-bit quantizer can itself reach DET_THRESH.THRESHOLD over W\ :sub:`det` products, and refusing it
would leave only later LTS1 content for the search. The same LTS1 content can cross T\ :sub:`sp` on the period
while the chain is open, so a later peak is refused while the flag is set and an LTS result is held. A crossing
on LTS1 content after a held head then no longer moves the LTS range.

The detector's flag of a result covers the products of the last W\ :sub:`det` samples, so at the LTS1 head it
still holds W\ :sub:`det` − G − M\ :sub:`lts` products of the preamble when that is positive. When no result
with known aperiodic flags lies between the last peak and the head, the head is then refused. With TRACK the
detector window must therefore not exceed G + M\ :sub:`lts`, nor 2L, which bounds the reach of later peaks (see
the interface specification, section Configuration rules).

Once the chain has closed, array A forms the candidate at every sample, as after the window is decided. The
window is released at the first result at or after sample s + N − 6 without waiting for quiet, so a crossing
after the preamble never holds it past its deadline.

**Search bound.** With TRACK the last accepted peak e\ :sub:`last` lies less than SEARCH_TIMEOUT results after
e\ :sub:`1`, and the chain closes no later than SEARCH_TIMEOUT results after it. While no LTS result is held,
NO_LTS comes at the first result after the close at which r ≥ B or n − n\ :sub:`last` ≥ L + N − 8, with

.. math::

   B = \min(\mathrm{SEARCH\_TIMEOUT},\ L + N - 8 + M_{lts} - M_{sp})

so no later than SEARCH_TIMEOUT − 1 + B results after e\ :sub:`1`, or 2L + 2 results after the last hidden
result if that is later. Hidden results end within U + K\ :sub:`sp` − 1 results of a step's request, and steps are
requested only within the AGC span. A held
LTS result is kept within H results of the end of the eligible range, and its window is released by sample
s + N − 6.

The decisions on the LTS result (new best, keep, release, NO_LTS) are registered and take effect one cycle after
the result, where a short-preamble peak of the same result cancels them. The short-preamble peak, the
confirmation and the coarse segment keep their timing.

Coarse frequency
----------------

The coarse frequency is measured on the raw ingress stream (DC removed, before the derotator, 17 bits per part
and in input units), so derotator changes never enter it. Every raw sample r[k] waits in an 8-entry FIFO until
the correlator result of sample k, together with the ingress's flag of a part at a rail of the 16-bit input
(``ing_ft_saturated``). The FIFO is a shift queue (``mgo_finetime_queue``) that moves every entry
towards the head at a pop, so the head needs no read multiplexer. The gain and flag entries of each sample wait
in two more such queues, which pop one cycle after the raw queue. The gain queue pushes with the raw queue and
takes its count from it (the raw count plus that late pop), and the flag queue, written 15 cycles after the push,
keeps its own. The raw delay line holds the last L samples, two per word, with bits 15:0 of
every part in a 64 × 64 SRAM and bit 16 of every part in a 64 × 4 flop array at the same address. At the result
of sample k the unit reads r[k − L] from slot k mod L, writes r[k] there and forms

.. math::

   p[k] = r[k]\,\overline{r[k-L]} \quad (k \ge L), \qquad p[k] = 0 \quad (k < L)

at full precision (34-bit parts), which is added to the segment sum S (48-bit parts). The energy of the same
two samples is added to the segment energy E (48 bits),

.. math::

   E = \sum_k \tfrac{1}{2}\left(|r[k]|^2 + |r[k-L]|^2\right)
     = \sum_k \left(\mathrm{Re}\, p[k] + \tfrac{1}{2}\,|r[k] - r[k-L]|^2\right)

and the unit forms it in the second way. The two squares of the 18-bit difference are formed on a squarer of its
own, which leaves the shared multiplier's schedule as it is, shifted as the products are, and summed into F (48
bits). At every accepted short-preamble peak e\ :sub:`j`, after p[e\ :sub:`j`] has been added, the segment
S\ :sub:`j` of the products from e\ :sub:`j−1` + 1 to e\ :sub:`j` is closed with its energy E = Re S + ⌊F/2⌋
(0 if that is negative), its product count, its step flag and its clip flag, and S and F are cleared. The step
flag is set when the result of any of its products is one that a gain step keeps from the short-preamble test
(see Gain steps). The clip flag is set when one of the samples k − L to k of any of its products was flagged at a
rail. An 8-bit count of the samples since the last flagged one, saturating and set to its top at ``start``, gives
that as an age of at most L when sample k leaves the FIFO. The segment before the first peak is discarded.

A short-preamble test whose window and span end up to M\ :sub:`sp` + W\ :sub:`sp` − 2 samples after the end of
the preamble still holds part of it, so peaks on the period can follow the last full one, and their segments hold
products of the guard with the preamble. Closed segments therefore wait in a line of

.. math::

   Q = \left\lfloor \frac{M_{sp} + W_{sp} - 2}{L} \right\rfloor + 1

segments (1 to 5), and at peak e\ :sub:`j` the segment S\ :sub:`j−Q` leaves the line. After the test below it is
added into the packet sum A, with its energy into E\ :sub:`A` and its step and clip flags into the sum's, or set
aside, or it restarts the sum. Segments still in the line when the window is decided are never used, so A holds the
products from e\ :sub:`1` to the last peak less Q periods (less when peaks were missed or segments set aside).
When a part of S or A reaches 2\ :sup:`46` in magnitude, or F or E\ :sub:`A` reaches 2\ :sup:`46`, all sums and
energies are shifted right by one bit and every later product and square is shifted right by one bit more. The
F and E\ :sub:`A` conditions are registered top-bit checks, so they act one sample late, and E\ :sub:`A` stays
below 2\ :sup:`48`. An energy bounds both parts of its sum, so the parts of a segment in the line stay below
2\ :sup:`47`.

**Restart.** One packet has one carrier, so every segment of its preamble has the same expected angle, and a
new preamble that the chain takes on the same period has the angle of its own carrier. A linear channel keeps a
periodic input periodic once its memory has passed, so the lag-L products of one preamble are coherent to the
same degree on any channel. The coherence of a segment or sum

.. math::

   \kappa = \frac{|S|}{E} \le 1

is about γ/(1 + γ) for a per-sample SNR γ, whatever the channel, the taps or the carrier, and the derotator's
residual offset does not enter it because the products are taken before the derotator. A segment that holds the
end of one preamble and the start of another, a gain step, or guard samples against the last period is less
coherent than the sum. When S\ :sub:`j−Q` leaves the line and A already holds a segment, the segment's κ\
:sub:`S` and n\ :sub:`S` products and the sum's κ\ :sub:`A` and n\ :sub:`A` products decide as follows:

* The segment is set aside when κ\ :sub:`S` < κ\ :sub:`A`/2, or when κ\ :sub:`S` < 15κ\ :sub:`A`/16 and
  κ\ :sub:`S` < κ\ :sub:`A` − 5 √((1 − κ\ :sub:`A`\ :sup:`2`)/(2n\ :sub:`S`)). The second rule is five
  standard deviations of a segment's coherence below the sum's. It catches a guard segment at high SNR, whose κ\
  :sub:`S` of 0.5 to 0.7 passes the first rule, and the 1/16 keeps it clear of the rounding of the fixed-point
  test. A segment that is set aside is not added, no refresh is made at e\ :sub:`j`, and A and its energy are
  kept, but its step and clip flags enter the sum's. The line still moves (S\ :sub:`j` enters it).
* Otherwise, with

  .. math::

     \Delta = \arg S - \arg A \in [-\pi, \pi), \qquad
     \sigma^2 = \frac{1}{2}\left(\frac{1/\kappa_S^2 - 1}{n_S} + \frac{1/\kappa_A^2 - 1}{n_A}\right)

  the segment departs when \|Δ\| > max(7σ, 2π/256). A departing segment restarts the sum unless its own step
  flag or the sum's is set, in which case it is set aside as above. A gain step with the packet DC removed
  before it leaves a DC error in every later product that can be as large as the signal, so segments after a
  step are never trusted to start a new sum.
* A departing segment with neither step flag is kept when its own clip flag or the sum's is set. It is added
  and the refresh of e\ :sub:`j` is made, as for a segment that does not depart. It restarts the sum instead
  when the segment that left at e\ :sub:`j−1` was kept this way and the two agree, \|Δ\ :sub:`d`\| ≤
  max(7σ\ :sub:`d`, 2π/256), with Δ\ :sub:`d` the angle between the two segments and σ\ :sub:`d` formed as
  σ from their coherences and counts. Clipping each part at its rail is not linear. As the carrier turns the
  samples, it bends the angle of each period's products by a different amount while their coherence stays high,
  so segments of one preamble at 24 times the level of ``full_scale_clip_24`` depart from the sum by up to 6.7σ
  (side calculation with the reference model, 1,200 packets). A new preamble departs in every segment by its
  carrier step, so two successive departures that agree restart the sum.
* Otherwise the segment is added and the refresh of e\ :sub:`j` is made.

A restart acts at the move of e\ :sub:`j`: S\ :sub:`j` enters the line and is cleared with it, A, E\ :sub:`A`,
the count and the sum's step flag are cleared, no refresh is made at e\ :sub:`j`, and the next accepted peak
starts a new sum as the first peak does (its segment S\ :sub:`j+1` is discarded), so the first refresh after
the restart comes at e\ :sub:`j+Q+2`. The derotator keeps the previous refresh until then. A segment that leaves
into an empty A (the first one, or the first after a restart) is added without a test.

With a clip flag the first departing segment of a new preamble is kept and refreshes at e\ :sub:`j`, the restart
acts at the move of e\ :sub:`j+1`, and the first refresh after it comes at e\ :sub:`j+Q+3`, one period later.
When the kept segment holds the junction of the two preambles and the next one does not agree with it, both are
kept, and the restart and its first refresh come one period later again. Until the restart the derotator runs on
words that blend the old sum with the kept segments. In a sweep of a clipped second preamble over every junction
phase with the reference model (N = 512 and 1,024, L = 32, six carrier steps, three seeds, 5,724 cases per
level, side calculation) the restart came one period after the first departing segment in 4,780 and 5,167
cases at 10 and 24 times the level and two periods after it in 63 and 75, and never later. The final words
were within 2.7·10\ :sup:`−5` and 1.8·10\ :sup:`−4` turns per sample of the new carrier.

σ is the standard deviation of Δ for two independent sums of products with these coherences. A segment and the
sum before it share the samples of one period, which makes the true spread of Δ up to 1.22 times σ at high SNR
when n\ :sub:`A` = n\ :sub:`S`, so for an input without a clipped sample the bound is at least 5.7 standard
deviations. The set-aside, the restart
and the refresh leave the chain of peaks, the LTS search and the window alone.

The test is made in the log domain with code′(x) = code(x) + T(x), where code() is the one of the leading-edge
search in Search and window, 1024 (b + f) − 9·1024 for a value 2\ :sup:`b`\ (1 + f) of 1,024 or more, and T a
64-entry table of 1024 (log\ :sub:`2`\ (1 + f) − f) at the lower end of each bin of the six leading bits of f.
For S and for A, the vectoring CORDIC gives the magnitude m = K\|X\|/2\ :sup:`b` of the sum X shifted right by
its b, with K the CORDIC gain (the integer part of its x register). With E\ :sub:`b` the energy taken in the
cycle in which the CORDIC takes X and shifted right by the same b (saturated at 2\ :sup:`24` − 1), and
F = ⌊K E\ :sub:`b`\ ⌋ (K to 2\ :sup:`−18`, on the scale of m),

.. math::

   u = \mathrm{code'}(2^{10} F) - \mathrm{code'}(2^{10} m), \qquad
   \Gamma = \mathrm{code'}(2^{10}(F - m)) - \mathrm{code'}(2^{10} F) + 2u + P(u), \qquad
   P(t) = 1024 \log_2\left(1 + 2^{-t/1024}\right)

where u = −1024 log\ :sub:`2` κ is limited to 0 and 8,191, Γ = 1024 log\ :sub:`2`\ (1/κ\ :sup:`2` − 1) is
−∞ when F ≤ m, and P is a table of 128 entries, one for every 64 of t at the lower end of its bin, and 0 from
8,192. The factor 2\ :sup:`10` keeps every code′ argument in the logarithmic range of code(). With
d = u\ :sub:`S` − u\ :sub:`A`, a segment is set aside when d > 1,024, or when d > 95 and

.. math::

   2 D(d) > \Gamma_A - \mathrm{code'}(2^{10} n_S) + 4{,}755, \qquad D(d) = 1024 \log_2\left(1 - 2^{-d/1024}\right)

(always when Γ\ :sub:`A` = −∞), with D a table of 128 entries, one for every 8 of d at the lower end of its bin.
4,755 is 1024 log\ :sub:`2`\ (25/2) plus the code offset of the count. Otherwise the segment departs when
\|Δ\| > 2\ :sup:`12` (Δ in turns times 2\ :sup:`20`, the floor) and 2 code′(\|Δ\|) > B with

.. math::

   B = \max(x, y) + P(|x - y|) + 22{,}848, \qquad
   x = \Gamma_S - \mathrm{code'}(2^{10} n_S), \qquad y = \Gamma_A - \mathrm{code'}(2^{10} n_A)

(when x and y are both −∞ only the floor applies, and when one is, B is the other plus 22,848). The agreement
test has the same form: two kept segments agree unless \|Δ\ :sub:`d`\| > 2\ :sup:`12` and
2 code′(\|Δ\ :sub:`d`\|) > B\ :sub:`d`, with B\ :sub:`d` formed as B from x and x\ :sub:`D`, the term x of the
segment kept at the last move. The tables are
computed at elaboration from constant functions in the RTL. The code′ and P terms move the compared ratio
\|Δ\|/max(7σ, 2π/256) by less than 3% and the first set-aside boundary by less than 2%. The CORDIC's magnitude
is truncated to an integer and E\ :sub:`b` is floored. Near κ = 1, where F − m is only 40 to 240 when 7σ meets
the floor, that moves σ by up to about 8% (a bound up to 8% low). The codes and the D table put the second
set-aside boundary between 0.92 and 1.13 times the exact limit on κ\ :sub:`A` − κ\ :sub:`S`. These figures hold
while m is 1,024 or more, which every sum of magnitude 622 or more in input units squared gives. Below that the
truncation of m adds up to 1/m to κ.

Every peak at which A holds at least one segment and the segment is added refreshes the coarse frequency, so the
first refresh comes with peak Q + 2, counting the first peak, or the first peak after a restart, as peak 1. A is
shifted right by the smallest b for which both parts lie in [−2\ :sup:`18`, 2\ :sup:`18`), a vectoring CORDIC of
20 iterations gives its angle θ in turns times 2\ :sup:`20`, and

.. math::

   \theta_{18} = \lfloor (\theta + 2)/4 \rfloor, \qquad R_L = \mathrm{round}(2^{20}/L), \qquad
   \mathtt{ft\_x\_coarse\_freq} = \left\lfloor \frac{\theta_{18} R_L + 2^5}{2^6} \right\rfloor

in turns per sample times 2\ :sup:`32`, pulsed with ``ft_x_coarse_valid``. The value is the absolute estimate
angle(A)/(2πL), which the sequencer loads into the derotator's coarse term at once. Its difference from the
double-precision value lies within 2\ :sup:`14`/L + 1,100 words, below 3 Hz at 10 MS/s. If fewer than Q + 2
peaks are found before the window is decided, no refresh is made and the derotator keeps the detector's trigger
estimate.

The refresh of peak e\ :sub:`j` pulses 58 to 62 cycles after the derotated strobe of e\ :sub:`j` (38 to 42
after its result), the spread coming from the multiplier that the coarse products of later samples also use. At
the full input rate the first sample derotated with it is e\ :sub:`j` + R with R = 11. The test needs nothing of
e\ :sub:`j`, because the segment that leaves at e\ :sub:`j` has headed the line since the move of e\ :sub:`j−1`,
and A, its angle and its κ are those of the last refresh made. The move of e\ :sub:`j−1` shifts the line at
coarse stages 9 and 10 of its result. At stage 11 the refresh CORDIC takes A with E\ :sub:`A`, and one cycle
later, at stage 12, a second CORDIC takes the new head with its energy, so both read the line and the sums after
the move. The two sides then share one pipeline of seven stages for κ, one cycle apart, and the decision follows
in four more, about 45 cycles after the result of e\ :sub:`j−1`. A second distance path and a second bound
form the agreement test in the same stages, so the decision time is unchanged. The test keeps the angle and
the term x of every head it takes, and the line remembers until its next move whether that head was kept. The verdict is registered and held until the
move of e\ :sub:`j`, which comes at least 70 cycles later because the next peak lies at least L − 2 samples
later. A set-aside or a restart therefore starts no refresh, and a refresh that is made pulses at the same time
as without the test. When e\ :sub:`j−1` made no refresh, κ\ :sub:`A` and the angle of A are those of the last
refresh, which A has not changed since.

Fine frequency and noise
------------------------

After the window is decided, every derotated sample with index s + N + k (k = 0 to N − 1) issues
``ft_fft_delay_req`` with ``ft_fft_delay_addr`` = (s + k) mod N one cycle after its strobe, and the LTS1 sample
r\ :sub:`1` returns FftReadLatency cycles later. With r\ :sub:`2` the LTS2 sample, both at the packet's scale
as the FFT holds them, the unit sums at full precision

.. math::

   C = \sum_{k} r_2 \overline{r_1}, \qquad P_1 = \sum_k |r_1|^2, \qquad P_2 = \sum_k |r_2|^2

C is shifted right by b, the smallest shift that brings both parts into [−2\ :sup:`18`, 2\ :sup:`18`), and the
CORDIC gives its angle θ in turns times 2\ :sup:`20` and its magnitude \|C\ :sub:`b`\|. The results are

.. math::

   \mathtt{ft\_x\_fine\_freq} = \theta \cdot 2^{12 - \log_2 N}, \qquad
   \mathtt{ft\_x\_noise} = \left\lfloor \frac{4^h \left(P_1 + P_2 - 2 \cdot 2^{b} |C_b|\right)}{2N} \right\rfloor

with the noise limited to 0 and 2\ :sup:`32` − 1. The factor 4\ :sup:`h` gives the noise variance per derotated
sample in LSB² of the input for a packet at half scale. ``ft_x_fine_valid`` pulses 42 cycles after the strobe of
sample s + 2N − 1, which is 67 cycles after that sample entered the derotator. The first data window sample
enters the derotator at least 8·(CP + 1) = 72 cycles after it, so the fine term is in place before the first data
window. For two repeated blocks of N samples at a per-sample SNR ρ, the lower bound on the variance of the
estimate in turns per sample is 1/(4π\ :sup:`2` N\ :sup:`3` ρ).

Preemption candidate
--------------------

``seq_ft_candidate`` takes the difference Δ = ``det_ft_coarse_freq`` − ``derot_ft_freq`` between the new
trigger's coarse frequency and the derotator. In the derotated stream a new packet carries the residual offset
Δ, so its short preamble correlates with the rotated taps

.. math::

   \phi_i = i\,\Delta \bmod 2^{32}, \qquad u_i = \lfloor (\phi_i + 2^{22}) / 2^{23} \rfloor \bmod 512, \qquad
   t_{cand}[i] = \mathrm{sat}\left(\left\lfloor \frac{t_{sp}[i]\,(C_{u_i} + j S_{u_i}) + (1 + j)\,2^{7}}{2^{8}}
   \right\rfloor\right)

where C\ :sub:`u` = round(256 cos(2πu/512)), S\ :sub:`u` = round(256 sin(2πu/512)), the floor applies to each
part, and sat limits each part to −8 and 7. One tap is rotated per cycle from a quarter-wave table, and the
energy of the first M\ :sub:`sp` rotated taps is summed alongside. ``cand_load`` follows the last tap, and the
candidate search starts when ``cand_ready`` rises, about 80 cycles after the pulse.

The sequencer starts a candidate in ACQUIRE and TRAIN, and in TRACK while its packet waits for the header result.
A candidate of the header wait runs on after its packet has left TRACK, until it answers, because the sequencer
holds ``seq_ft_stop`` back meanwhile. The candidate shares the two arrays with the packet in flight. Before the
confirmation array B forms it, because no LTS result is needed yet. After the confirmation array A forms the
short-preamble correlation at every sample whose r mod L lies from L − 2 to ⌊L/8⌋ + 2 around the last peak's
period, and the candidate at every other sample. The window reaches past the period so that the later paths of the
current preamble are not taken for a candidate. Once the window is decided, array A forms the candidate at every
sample, in TRACK as well. LTS results that array B did not form enter the edge history as zero. The assignment of
a sample is made at its strobe from the peaks decided by then.

A candidate result is a *hit* when it is above T\ :sub:`cand`, unless the short-preamble result of the same
sample is also above T\ :sub:`sp` before the confirmation. Such a peak belongs to the current packet, whose search
takes it, so a trigger that repeats the current packet's own preamble is not confirmed. After the confirmation a
candidate result exists only where the current search cannot take a peak. A result that does not exist, or whose
candidate test is not made, is no hit.

The candidate is confirmed by two hits exactly L results apart. The unit keeps one bit per result for the last L
results since the candidate pulse, and the first hit whose result L results earlier was also a hit pulses
``ft_seq_candidate_confirm``. Every result moves the bits on by one, and a result whose candidate test is not
made enters them as no hit. A short preamble repeats every L samples through any channel, so its candidate
results cross at the same position in consecutive periods. A crossing on training content, data or noise has no
such partner, except by chance or at N = L, where the LTS and the cyclic prefixes of the data repeat at lag L.

``ft_seq_candidate_fail`` pulses at the first result without a confirmation at which both of these hold:

* CONFIRM_PERIODS × L results that are not hidden (see Gain steps) have passed since the candidate pulse.
* At least 2L + 1 results have passed since the last result after the pulse whose candidate test was not made.

A gain step splits the window into two parts whose results cannot pair across the untested stretch, and the
second condition leaves every phase of the period a pair of tested results after it. ``seq_ft_start`` and
``seq_ft_stop`` cancel a candidate without an answer, and a new candidate pulse clears the bits and restarts it.
Nothing else cancels it, so a candidate that the sequencer has dropped still answers.

A single hit is not enough, because a trigger during the front packet's training field or data is taken as a
candidate, and T\ :sub:`cand` lies only a few noise means of ρ² above the floor (six at L = M\ :sub:`sp` = 32
with the settings for dispersive channels). A hit on that content would close a packet that is being received
with PREEMPTED. The second hit costs the candidate one period, so it confirms after at least two periods of its
own preamble have passed the correlator. The confirmation window of CONFIRM_PERIODS × L results must therefore
hold at least 2L results after the taps are rotated (see the interface specification, section Configuration
rules).

On content that does not repeat the short preamble, such as noise, data symbols or a training field, one
result crosses T\ :sub:`cand` with about the probability that ρ\ :sup:`2` of M\ :sub:`sp` independent
complex Gaussian samples exceeds it,

.. math::

   P(\rho^2 \ge T) = (1 - T)^{M_{sp} - 1}, \qquad T = T_{cand}/2^{16}

and with up to a few times that on band-limited content. With M\ :sub:`sp` = 64 and T\ :sub:`cand` = 0x3000
(SP_THRESHOLD 0x0C00 with SP_SPAN 2) the tail is 2·10\ :sup:`−6` per result, and with M\ :sub:`sp` = 32 it is
1.6·10\ :sup:`−3`. At N = L the detector triggers on a packet's own training field and on the cyclic prefixes of
its data symbols, and a hit on a correlation window that holds a prefix finds its partner one period later on
the same samples. In a side calculation on data at N = L = 128, CP 32 and 30 dB (not a ``make`` target),
candidates confirmed in none of 18,740 windows of 512 results with M\ :sub:`sp` = 64 and T\ :sub:`cand` =
0x3000, in 7.5·10\ :sup:`−4` of them with T\ :sub:`cand` = 0x2000, and in 10% with M\ :sub:`sp` = 32 and
T\ :sub:`cand` = 0x3000. Such a trigger therefore costs the packet nothing only when M\ :sub:`sp` is large and
T\ :sub:`cand` well above 65,536/M\ :sub:`sp`.

Timing rules
------------

The window must be decided before sample s + N − 1 leaves the derotator, and the last coarse refresh must be in
place before the first window sample is derotated. With G the guard length, D' = HISTORY_DEPTH when W = 1 and
D' = min(63, W − 1 + HISTORY_DEPTH) otherwise, these hold when the following hold at every FFT size in use:

.. math::

   M_{lts} + H + D' + \mathrm{TIMING\_ADVANCE} < N - 16, \qquad
   G \ge R + D' + \mathrm{TIMING\_ADVANCE} + M_{sp} + W_{sp} - 1 - L - 1, \qquad R = 11

and, with TRACK clear, because the window then waits for quiet,

.. math::

   \lfloor 5L/4 \rfloor + D' + \mathrm{TIMING\_ADVANCE} + 5 \le N + G + L - M_{sp}

The LTS1 peak stays eligible after one missed last short-preamble peak when
G + L plus the delay spread of the channel is below N − 8.

Limitations
-----------

* A candidate whose own short-preamble peaks fall from two samples before to L/8 + 2 samples after the current
  packet's period is not seen while the current packet searches its LTS, because array A forms the current
  packet's short-preamble result there.
* A preemption candidate needs two hits one period apart, and each is a single result. On channels whose energy
  is spread over many paths a real preamble's single results are weak, and a candidate then fails where one hit
  would have confirmed it. A side calculation with the specified rotation and test on the test air interface
  (N = 512, L = M\ :sub:`sp` = 32, settings for dispersive channels, 22 dB, 200 packets per channel, not a
  ``make`` target) searched 4L results from 12 samples after the trigger, which is CONFIRM_PERIODS 4 after the
  rotation. It confirmed candidates on a real preamble in 200, 163 and 112 packets at RMS delay spreads of 4, 8
  and 16 (200, 169 and 119 with one hit), and in every packet on AWGN at 3 dB with L = 16, 32 and 64. With
  CONFIRM_PERIODS 3, whose window is 3L − 10 results after the rotation, it confirmed 199, 160 and 102 (200, 166
  and 117 with one hit).
* Candidates on the training field or data of a packet confirm at most 0.32% of the time at L = 32 in the same
  calculation (38% to 52% with one hit) and never at L = 64. T\ :sub:`cand` scales with SP_THRESHOLD, so the
  exposure grows at L = M\ :sub:`sp` = 16. On AWGN at 3 dB (N = 256) with the settings for dispersive channels,
  where T\ :sub:`cand` is three noise means of ρ², 8.5% of candidates on noise and 18% to 20% on training
  content or data still confirm. With SP_THRESHOLD 0x2000 and SP_SPAN 0 at L = M\ :sub:`sp` = 16 it is 54.6% on
  noise and 74.7% on training content or data, the worst case measured, and at L = M\ :sub:`sp` = 32 it is
  2.5% and 7.4% to 7.8%. The exposure is therefore a host that sets SP_TAPS = L = 16. Kept at 64 with L = 16
  and SP_THRESHOLD 0x2000, as the configuration for dispersive channels below a CP of 32 does, the taps give
  0.06% on noise and 0.7% on training content (CONFIRM_PERIODS 5, 100 packets).
* A candidate that is still pending when the front packet enters TRACK is dropped (see the Sequencer document,
  section Preemption). The front packet then continues, as with a collision, and the new packet is lost. The
  second hit comes one period later than a single one, so more candidates are still pending there. For a real
  packet whose trigger falls uniformly over the front packet's TRAIN and whose candidate has a hit in every
  period, the share confirmed in time falls from about 66% to 18% at N = 128, L = 64 and from 94.5% to 88% at
  N = 512, L = 32 (arithmetic on the state timing, not a ``make`` target).
* At N = L the LTS and the cyclic prefixes of the data repeat at lag L, so a candidate hit on that content has a
  partner one period later, and the second hit does not keep such a candidate from closing the front packet.
* Before the confirmation, a new preamble whose residual offset is small enough for the unrotated taps to cross
  their threshold confirms the current detection instead of the candidate. The current search then receives
  that packet. The segment before its first peak is discarded, so the coarse sum holds only that packet's
  products, and the refreshes from peak Q + 2 on correct its frequency.
* After the confirmation, a candidate on the current packet's period is taken by the current search as a later
  peak if its level is within two octaves of the previous peak, or with TRACK if it reaches F within two periods
  of the last peak. The coarse sum restarts when a segment of the new preamble departs from it by more than
  max(7σ, 2π/256) (see Coarse frequency). A new preamble whose carrier differs by less is blended into the sum,
  with an error of at most that bound divided by 2πL. With 32-product segments and a sum of 300 products that is
  about 4.1·10\ :sup:`−4` turns per sample at 24 dB and 2.1·10\ :sup:`−3` at 10 dB (L = 32), and with
  16-product segments 0.014 at L = 16 and 3 dB, on any channel. A carrier difference of a whole multiple of 1/L turns per sample is not seen
  at all. After a restart the new preamble gets its own refresh only from the peak Q + 2 of the new sum, so it
  must continue for Q + 2 more peaks, or for Q + 3 after its first departing segment when a clip flag is set
  (Q + 4 when that segment holds the junction, see Coarse frequency), and a departing segment after a clipped
  sum is kept even when the new preamble itself is not clipped. Until then the derotator holds the old
  frequency, and a new preamble whose residual offset keeps its results below SP_THRESHOLD loses peaks, so the
  restart can come too late for a refresh.
* A new preamble much weaker than the one in the sum is less coherent than the sum by more than the five
  standard deviations of the set-aside rule, so its segments are set aside one by one and never restart the sum.
  The packet is then received with the old packet's frequency. In a side calculation with the reference model
  (N = 512, L = M\ :sub:`sp` = 32, the cut packet at 24 dB and −0.002 turns per sample, the new one at +0.008,
  100 packets per row, not a ``make`` target) the sum restarted on the new preamble in 100 packets when it was
  10 dB weaker, in 4 at 15 dB weaker, and in none at 20 and 24 dB weaker.
* More than Q crossings on the guard after the last full peak bring segments of guard samples against the last
  period to the test. Their coherence is well below the sum's, so they are set aside by one of the two rules,
  except at low SNR, where κ\ :sub:`A` lies near 0.5 and the five-sigma rule is weaker than the half rule. In a
  side calculation with the reference model (L = M\ :sub:`sp` = 16, N = 256, CP 32, guard 64, settings for
  dispersive channels, AWGN, 2,000 to 3,000 packets per point, not a ``make`` target) no packet added a
  segment that is at least half guard at 20 and 30 dB. At 10 dB 62 of 1,988 packets did, 6 of them with the
  refresh reaching LTS1, with coarse errors of at most 3.1·10\ :sup:`−4` turns per sample. At 3 and 0 dB it was
  134 and 120 of about 2,970 packets (21 and 26 with the refresh reaching LTS1). At L = 16 and M\ :sub:`sp` =
  32 it was 4 of 1,998 at 10 dB and none at 20 and 30 dB.
* The coarse sum weights each product by the gain at its two samples. After a falling gain step of x dB between
  the first and the last peak, the products before the step count 10\ :sup:`x/10` times more than those after it,
  so the accuracy is that of the products on the louder side of the step. A falling step a few samples after the
  first peak leaves only those few products in charge, and at low SNR the coarse estimate can then fall outside
  ±1/(2N) turns per sample.
* A segment that holds or follows a gain step accepted since the sum's first product never restarts the sum, so
  a new preamble that arrives after such a step is set aside or blended as a segment of the same packet would
  be. With AGC_CFG.DC_GAIN clear, the packet DC estimate is not scaled with the step and leaves a DC error in
  every later product. In the same side calculation at L = M\ :sub:`sp` = 16 with a −27 dB step 128 or 192
  samples into the preamble (20 and 30 dB, 400 packets per point) no packet restarted, and the coarse error
  stayed within 1.1·10\ :sup:`−3` turns per sample in one packet at 30 dB and within 2.6·10\ :sup:`−4` in the
  others. Without the step flag 8 to 21 packets per point restarted on the post-step products, and up to 15
  ended with errors beyond 1/(4N), up to 2.6·10\ :sup:`−3`.
* With L = M\ :sub:`sp` = 32 and the settings for dispersive channels, SP_THRESHOLD 0x0C00 is 1.5/M\ :sub:`sp`,
  one standard deviation of a span mean of noise above its mean. A detector false alarm is then confirmed
  almost always and ends in NO_LTS within the search bound, or in a window on a span of noise that crosses
  LTS_THRESHOLD.
* With TRACK, a preamble peak is missed when its detector flag is aperiodic, or when none of its last L results
  is periodic and one of its last 2L is aperiodic, which happens near 0 dB. If that happens to the last peaks
  and the LTS test then crosses on preamble content whose flag is not periodic, the window is placed there, or
  the LTS range ends before LTS1. A single missed peak does the same while an LTS result on preamble content is
  held, because the gap then counts as quiet. The flags are noisiest at low SNR with a short detector window.
  At N = L = 128, G = 32 and 3 dB with W\ :sub:`det` = 64, the longest window that the LTS rule allows there,
  about 1 packet in 1,000 is lost this way.
* With TRACK, a crossing on guard or training content is still accepted as a peak while a result of its own
  period is periodic, or while the last 2L results hold no aperiodic one, that is up to about one period plus
  W\ :sub:`det`/2 results plus the channel's memory after the preamble. Each accepted crossing moves the LTS
  range and clears a held LTS result. With M\ :sub:`sp` = L, one that comes more than about G − W results after
  the preamble leaves the LTS1 head outside the range, and one more than about G + 8 results after it lets the
  LTS2 head in. On a channel whose taps reach the CP the metric can stay periodic until about CP +
  W\ :sub:`det`/2 results after the preamble, and a training sequence whose lag-L metric reaches THRESHOLD on
  part of the guard or LTS1 admits crossings there. With the settings for dispersive channels, L = 32, CP = G = 64 and
  22 dB, this moves fewer than 1% of windows into LTS2 at RMS delay spreads 4 to 16. The short guard at N = 128
  (CP = G = 32, W = 8) leaves less room. A crossing more than G − W + 1 = 25 results after the preamble moves the
  range past the LTS1 head, and with L = M\ :sub:`sp` = 16 or 32 SP_THRESHOLD 0x0C00 lies within about one
  standard deviation of a span mean of noise, so such crossings are frequent. At 3 dB on AWGN 11 of 500
  windows miss the CP with L = 16 (W\ :sub:`det` = 32), and 7 and 25 of 500 with L = 32 (W\ :sub:`det` = 32
  and 64), all but two of them in LTS2 or NO_LTS, against 1 of 500 with L = 64 (side calculation with the
  reference model, not a ``make`` target).
* The refusal relies on the detector's metric falling below DET_THRESH.REARM_THRESHOLD after the preamble, which
  a DC residue at the detector's input of a third or more of the content's power prevents, so crossings are
  then accepted until SEARCH_TIMEOUT closes the chain.
* With TRACK, peaks whose first crossing wanders more than two samples off the period, which happens on channels
  longer than L, are missed, and a confirmation on a crossing off the period leaves the chain with one peak.
* The replacement of a kept span relies on a dominant path. On a channel without one, a single result of a span
  of LTS sidelobes can exceed every main-lobe result of LTS1. A span kept on such content in the guard (the
  guard is the LTS's own cyclic prefix, so the head taps meet the LTS tail there) then stays, and the window can
  start more than D' + TIMING_ADVANCE samples before the first path, before the part of the CP that is free of
  intersymbol interference. With the settings for dispersive channels at N = 1,024, CP = 256 (W = 32, D = 32,
  TIMING_ADVANCE 63) on the CP/4 loss profile at 10 dB, ``perf_loss`` with seed 7003 and 24 packets, the
  reference model placed 7 packets where it had placed 11 with the former rule, which replaced a kept span by any
  larger one. Receiver 3 kept a span about 191 positions before LTS1 in each packet, and 4 of its 7 first data
  windows started at −268.7 to −312.8 samples, where the taps allow −256 to 0. Over perf_loss points at
  CP = N/4 for N = 128 to 1,024 on the CP/8 and CP/4 profiles from 0 to 20 dB (6,912 packets) the model placed
  5,376 packets against 5,369 with the former rule, with 889 windows late against 965, and lost up to 8 of 216
  packets at single points (N = 1,024, CP/8, 0 dB). These are side calculations with the reference model alone
  (``+model_only``), not ``make`` targets.
* With TRACK, an LTS1 head whose detector flags are periodic is refused when no result with known aperiodic
  flags lies between the last peak and the head, and a span kept after it can then be replaced by a later span of
  LTS1 sidelobes with a larger sum and a larger single result, which moves the window late. The head itself can
  be periodic at lag L. On the input of the top-level run ``lts_span_late_replace_512`` (N = 512, L = 32,
  W\ :sub:`det` = 32, RMS delay spread 2 with taps 0 to 6, 22 dB) the lag-32 metric over the head windows of one
  packet is 0.06 to 0.11 for the sent LTS, 0.19 to 0.29 through the packet's taps and 0.25 to 0.40 after the
  detector's quantizer, against DET_THRESH.THRESHOLD 0.25. In the top-level run ``lts_head_periodic_512`` the
  flags of receiver 1's second packet stay periodic from the preamble through the head, and its first data
  window starts 158.19 samples after the first path.
* With TRACK, a short-preamble crossing on LTS1 content at the head itself, before any LTS result is held, is
  still accepted as a later peak while the chain is open, and the LTS range can then reach LTS2. The top-level
  run ``lts_span_row128_s1112`` (the interface's N = 128 example for dispersive channels) ends receiver 2's
  second packet with END on a first data window 124.48 samples after the first path.
* At 0 dB a single known aperiodic result inside the preamble sets aperiodic seen early. Periodic LTS results on
  preamble content after it become eligible, and one that is held refuses the true peaks that follow, so the
  window can be released on the preamble. At N = 128, CP = 32, L = 16 and DET_CFG.WINDOW 16 (``perf_detect`` at
  0 dB, seeds 7, 8, 10, 11 and 12, 64 packets each) the reference model placed 291 of 320 packets, against 295
  when periodic flags refused LTS results until the chain's close and later peaks were not refused. With
  DET_CFG.WINDOW 32, which the interface gives at L = 16, it placed 303 of 320 on seeds 5 to 9. A refusal only
  behind a held result at twice its threshold placed 296 and 304 there, but lost 8 of 24,000 packets of the
  N = 128 example below at 22 dB, some with a kept span replaced by one after the first path, because a held LTS1
  head on a dispersive channel lies close to its threshold (ρ² 0.07 to 0.22). No quantity was found that
  separates the two, and the rule refuses behind every held result.

The following figures are side calculations with the reference model alone (``+model_only``), not ``make``
targets. On the input of ``lts_span_late_replace_512`` (DET_CFG.WINDOW 32) over seeds 1 to 1,500 and 3,001 to
3,100 (19,200 packets) the model placed 18,889 packets, no kept span was replaced by one after the first path,
and no first data window started more than 20 samples after it (314 started up to 20 samples after it). With the
interface's settings for dispersive channels at N = 128, CP = G = 32, L = M\ :sub:`sp` = 16, M\ :sub:`lts` = 32,
W = 8 and W\ :sub:`det` = 32 on the same channel (24,000 packets over 2,000 seeds) it placed 23,776 packets, and
87 first data windows started more than 20 samples after the first path, 70 of them in LTS2 and 16 after a kept
span was replaced by one after the first path. At the 48 ``dv/perf.py`` loss points at 0 dB (N = 128 to 1,024,
CP = N/8 and N/4) it placed the same 726 of 1,152 packets as with the refusal until the chain's
close, and at 3 dB on AWGN at N = 1,024, CP = 256 1,024 of 1,024.
* The scale is fixed by the first 16 samples after the trigger. A packet whose level rises by more than about
  21 dB after them clips at ±2047 in the correlator line. The fine frequency, the noise and the FFT do not use
  that line.
* A detection on an interferer can confirm on a real preamble that follows it while the derotator still holds
  the interferer's frequency. With about 0.7 turns of error per period (107 kHz at L = 64 and 10 MS/s) only one
  short-preamble result crosses the threshold, so there is no second peak and no refresh. That preamble's
  candidate then lies on the current period, where it is not seen (first item), and the detection ends in NO_LTS
  after L + N − 8 results. The packet is received only through a new trigger on the rest of its preamble. The
  top-level run ``false_alarm_then_packet`` (receiver 1, N = 256, an interferer 60 samples before the packet)
  shows this case.
* On a channel whose delay spread is several periods L long, a short-preamble result carries a small part of
  the energy even with a span, so the chain of peaks can stop inside the preamble and the LTS range end before
  LTS1.
* On a dense channel the first path can stay below the edge limit, because the strongest single result can hold
  two paths (see the interface specification, section Configuration rules, Fine-timing window placement). In the
  top-level run ``span_noise_tail_512`` (receiver 0, packet 2, taps 0 to 12 with path 2 at 0.28 and paths 11 and
  12 at 0.45 and 0.55 of the channel's magnitude) the strongest result held paths 11 and 12, path 2 reached
  0.088 of its \|c\|\ :sup:`2` against a limit of 0.25, two results 18 and 22 positions before the first tap
  reached 0.079 and 0.070, and the first data window started 6.8 samples after the first tap and 4.8 after path
  2, block and model alike. EDGE_FRACTION 74 or 75 would separate path 2 from the guard results of this packet,
  but no single EDGE_FRACTION separates such paths from the results before them across channels. In a side
  calculation with the reference model (settings for dispersive channels, N = 512, 22 dB, 500 packets per
  channel, not a ``make`` target) EDGE_FRACTION 0.5
  placed 8, 4 and 12 windows after the first path that reaches half the magnitude of the largest path, at RMS
  delay spreads of 4, 8 and 16, most of them by 0.1 to 2 samples, with the median window 4 samples before the
  first tap at RMS 4 and 8. At 0.3 and 0.25, 1, 1 and 4 windows stayed late, but the median window moved to 32
  to 35 samples before the first tap, and on the channel of RMS 8 with taps to 32, 292 and 367 windows started before the part of
  the CP that is free of intersymbol interference, against 47 at 0.5.
* The edge search of a span reaches D' positions back from n\ :sub:`p`, which can lie W − 1 positions after the
  strongest result, so a first path more than D' − W + 1 samples before a stronger one can be missed. At N = 128
  with a guard of 32 the guard rule leaves D' + TIMING_ADVANCE ≤ 19 with SP_SPAN 2, which is 8 samples.
* In ``make synth`` of the quad the unit maps to 209,315 cells and 11,519 flops, against a budget of 40,000,
  and meets 12.5 ns with 1.50 ns of setup slack on the edge search's group maximum, short of the 1.9 ns per unit
  (see the synthesis document, section Results). Its logic area puts it in the largest wire-load class that abc selects, which buffers almost every net
  with more than three loads. With each submodule mapped on its own it is about 79,500 cells, and without
  buffers about 60,000. The two correlator arrays are about 9,100 cells each, and the correlator's own line, tap
  selection, multiplier and squares about 29,000.

Verification
------------

``make test-finetime`` drives both input streams of the unit. A packet starts 48 samples into its short
preamble (L/2 + 16 in general), as a trigger would, followed by a guard that is a cyclic prefix of the LTS, LTS1,
LTS2 and data, through two paths (gain 0.8, and 1.0 four samples later) with AWGN and a carrier offset. The
testbench models the derotator: each raw sample reaches the unit's raw input and, 25 cycles later, its derotated
input, derotated with the frequency in force at its raw strobe. Every coarse refresh replaces that frequency from
the next raw sample on, as the sequencer and derotator do. The testbench also models buffer A and the delay-read
port.

Every window must start at the first path's LTS1 position minus the advance and be decided before its deadline.
With an LTS span the window must start no earlier than the first path minus the CP and no later than the first
path whose magnitude reaches half that of the strongest.
A double-precision model of the coarse sum follows the observed peaks: it discards the segment before the first
peak, keeps Q segments waiting with their energies, step flags (a product whose result the testbench's own
gain-step stretches keep from the short-preamble test) and clip flags (a product with a sample from k − L to k
that the testbench clipped at its rail, which it flags with the sample), and makes the set-aside, restart and
keep decisions of Coarse frequency. The unit's registered verdict for the head is read at each peak and must be the model's. Every peak
at which the model adds a segment must bring exactly one refresh, within 2\ :sup:`14`/L + 1,100 words of
angle(A)/(2πL), and a peak at which it sets aside or restarts must bring none. A decision whose \|Δ\| lies
between 0.9 and 1.1 times its bound, whose κ\ :sub:`S` lies between 0.95 and 1.05 times κ\ :sub:`A`/2, or
whose κ\ :sub:`A` − κ\ :sub:`S` lies between 0.8 and 1.2 times the five-sigma rule's limit is within the
precision of the unit's arithmetic, and the model then takes the unit's verdict if one side of the boundary
gives it, and reports it. The agreement of two kept segments has the same band as the departure bound. The coarse term must end within a quarter bin of the true
offset, the derotator frequency must be the same over LTS1 and LTS2, and the fine frequency and noise are compared
with a double-precision model of the sums over the decided window, taken on the samples that the modelled
derotator delivers at the packet's scale (8·2\ :sup:`12`/N words, and 2% plus 3·10\ :sup:`−5` of the mean power).
The scale shift and ``ft_x_half_scale`` are compared with the values computed from the first 16 samples, and the
modelled derotator switches to half scale from the 17th sample when the flag is high.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Run
     - Packets
   * - ``finetime_timing128``
     - N = 128 with 32 LTS taps, no offset, +0.2 bin with a start error of 0.0004 turns, and an LTS
       threshold of ρ² = 0.05 that the LTS head crosses inside the preamble
   * - ``finetime_timing1024``
     - N = 1,024, D = 32 and 16, offset −0.3 bin, start errors of −0.0002 and 0.0003 turns
   * - ``finetime_fine``
     - N = 128 at 30 and 10 dB, N = 256 and 1,024 at 20 and 10 dB, offsets up to 0.45 bin
   * - ``finetime_scale``
     - Levels of 60 LSB (input scale) and 9,000 LSB (half scale), gain steps of −20 and +12 dB in the preamble
       after the scale point, and a level of 30,000 LSB whose raw input reaches 17 bits
   * - ``finetime_taps``
     - SP taps 8, 40 and 16 with LTS taps 64, 24 and 8, and L = 32 with 32 and 48 taps
   * - ``finetime_lag128``
     - L = 128 with 64 SP taps at N = 1,024 and 512, the second at 6 dB
   * - ``finetime_guard``
     - The shortest guard the refresh rule allows (26 samples for D = TIMING_ADVANCE = 8), and a
       short-preamble period copied into a 128-sample guard half a period off, which must not become a peak
   * - ``finetime_not_confirmed``
     - Noise only. NOT_CONFIRMED after CONFIRM_PERIODS × L results (measured after 274 samples)
   * - ``finetime_no_lts``
     - A short preamble with no training field, and a packet whose LTS1 is replaced by data. Both end in
       NO_LTS, the second without a window from the LTS2 peak
   * - ``finetime_span128``
     - The N = 128, CP = 32 setting for dispersive channels (W = 8, D = 8, TIMING_ADVANCE 4): two and three
       paths, a path 6 samples before a stronger one, exponential profiles of RMS CP/8 at 10 dB and CP/4 at 20
       and 10 dB (+0.2 bin), and TRACK alone on the two-path channel with the exact window check
   * - ``finetime_span1024``
     - The largest span at N = 1,024, CP = 256 (W = 64, D = 0, TIMING_ADVANCE 63): two and three paths, a
       path 48 samples before a stronger one, and RMS CP/8 at 20 dB
   * - ``finetime_span1024_cp4``
     - The same setting with RMS CP/4 (64 samples) at 20 dB
   * - ``finetime_coarse_taps``
     - L = 16 with 25 periods, SP taps 32 and 48 (Q = 2 and 3), carriers of +0.002, −0.002 and +0.0129 turns
       per sample at 26 dB on one path, a guard of 64, and L = 32 with 40 taps. Windows past the preamble are
       taken as peaks, and their segments must stay out of the sum
   * - ``finetime_coarse_second``
     - L = M\ :sub:`sp` = 32, N = 512 and 1,024, 24 dB on one path: a preamble at −c/4 cut 40 samples before
       its end, and 6 samples later a packet on its period at c = +0.008, −0.008, +0.004 and −0.011. The sum
       must restart and the window and coarse term must be the new packet's
   * - ``finetime_coarse_second_two_path``
     - The same at c = +0.008, N = 512 on the two-path channel, where the junction of the two preambles is set
       aside and the next segment restarts the sum
   * - ``finetime_coarse_clipped``
     - L = M\ :sub:`sp` = 32, N = 256, 24 dB on one path at 36,000 LSB per part, so that most samples have a
       part at a rail, and a carrier of 0.0027 turns per sample: the preamble as it is, and with one period
       turned by 1 rad, so that two of its segments depart by +1 and −1 rad. Neither may restart the sum, and the
       turned one must keep two segments. The turned preamble at 2,000 LSB must restart. Then four clipped second
       preambles at N = 512 as in ``finetime_coarse_second``, each restarting right after a kept segment
   * - ``finetime_coarse_second_step``
     - A carrier step from −0.001 to +0.002 turns per sample at N = 512 with a gain step held busy for 35
       samples after the first refreshes. The second preamble's segments must be set aside, the sum must not
       restart, and the coarse term must end within a quarter bin of the first preamble's carrier
   * - ``finetime_chain_end``
     - TRACK with detector flags that turn aperiodic W\ :sub:`det`/2 samples after the preamble (W\ :sub:`det`
       32 and 64), and a short-preamble period copied into a 192-sample guard on the period. No peak may come
       at or after the result at which the rules close the chain, and the window must be exact. A third packet
       has flags that are neither periodic nor aperiodic in the preamble, with 12 aperiodic results over one
       peak: no later peak may lie on an aperiodic result, the chain must reach the last period, and the
       window must be exact
   * - ``finetime_chain_near``
     - TRACK at N = 512, L = 64, W\ :sub:`det` 32, a short-preamble period copied into a 256-sample guard
       two periods after the preamble, and flags between the thresholds after the preamble except for single
       marked results. With the newest periodic flag L − 1 results before the copy's peak and an aperiodic one
       40 results before it the copy must be taken, and with that periodic flag L results before it refused.
       Every later peak must meet the rule of the chain, and the window must be exact
   * - ``finetime_chain_clear``
     - The same copy without a periodic flag after the preamble: taken with an aperiodic flag 2L results before
       its peak, refused with one 2L − 1 results before it, and taken with a flag that is not full (unknown)
       40 results before it
   * - ``finetime_chain_head``
     - TRACK with flags that turn aperiodic W\ :sub:`det`/2 samples after the preamble and are periodic again on
       LTS1 positions 0 to +20. With single results at N = 256 the window must be exact, and with W = 8 at
       N = 128 it must lie in the span range. With flags periodic from the preamble through the head, and with
       flags periodic throughout and SEARCH_TIMEOUT 960, no aperiodic result precedes the head, which must be
       refused, and NO_LTS must come at the result that the rules give. In every packet no new best LTS result
       may lie on a result that the bench's own rule refuses
   * - ``finetime_chain_seen``
     - TRACK at N = 256 unless stated. Flags periodic from the preamble through the LTS1 head with one aperiodic
       result in the guard, so the chain is still open at the head: the window must be exact. A short-preamble
       period added onto LTS1 on the period 128 results after the last peak, one path, flags between the
       thresholds with one aperiodic result after the preamble: the head is held and the crossing must be
       refused, with the window exact. Two periods of data in place of preamble periods at N = 128 with
       LTS_THRESHOLD 3,277 and flags periodic through the preamble: LTS crossings on preamble content must be
       refused and the next peak taken, with the window exact. With DET_CFG.WINDOW 16, aperiodic flags up to 7
       results after the confirmation and before it: the chain must stay open to the preamble end. In every
       packet no later peak may follow a held LTS result after an aperiodic result
   * - ``finetime_track_no_lts``
     - TRACK without a training field, with flags periodic throughout (the chain ends at SEARCH_TIMEOUT 1,300)
       and with flags that end with the preamble. NO_LTS must come at the result that the chain and search
       rules give, within the 1 to 5 samples of the pulse latency
   * - ``finetime_gain_step``
     - Gain steps of −27 dB before and after the confirmation and −20 dB with TRACK, each busy for 35 samples,
       and −20 dB steps held busy for 123 and 201 samples. No peak may come from an untested result, all peaks
       must lie on one period and the window must be exact. With 201 busy samples the last peak before the step
       is L + N − 8 results back before the first tested one, so NO_LTS must come at the result that the rules
       give
   * - ``finetime_span_replace``
     - An LTS span (W = 8, N = 256, 128-sample guard) first kept on a half-amplitude copy of the LTS head early
       in the guard, then replaced by the LTS1 span before the release. Two more packets add copies of the LTS
       96 samples into LTS1 after the LTS1 span is kept. Three copies at 0.7 of the amplitude on consecutive
       delays give a span with at least 1.25 times the LTS1 span's sum and no single result above 0.8 times
       its largest, and the window must stay on LTS1. One copy at 1.2 of the amplitude gives both at least 1.25
       times, and the window must move to the copy. The bench checks these ratios with its own correlation of
       the sent samples and turns the copies by quarter turns until they hold
   * - ``finetime_candidate``
     - Candidates at residual offsets of +0.012 and −0.014 turns (20 dB) and +0.008 (3 dB) confirm after the
       new preamble's second period, within 3L samples of its start. A candidate on noise, one whose Δ is forced
       to zero at +0.012, and one on the current packet's own preamble fail. After the window, second preambles
       of 16 and 2 periods confirm after their second period, and a single period fails after CONFIRM_PERIODS ×
       L results
   * - ``finetime_candidate_step``
     - CONFIRM_PERIODS 3, N = 1,024 and L = 64 with the front packet searching its LTS, and a gain step held
       busy for 201 samples from 24 results after the candidate pulse, so that the count ends inside the
       untested stretch. A second preamble half a period off the front packet's peaks must confirm between L
       and 2L + 6 samples after the last untested result, and on noise the fail must come 2L + 1 results after it

In every timing run the window lay at its expected position, the refreshes were within
677 words of the model at L = 16, 372 at L = 32, 173 at L = 64 and 78 at L = 128, and pulsed at most 62 cycles
after the derotated strobe of their peak, and the fine result came 42 cycles after the last LTS2 sample. The fine
frequency stayed within 42 words of the model.

The checker (``mgo_finetime_chk``) reads only the present cycle and flops that the reset clears, so that no
property attempt outlives a reset on the gated clock, whether ``test_en`` is high or low. It asserts the input
rates, one result per sample, that a raw sample waits for every result of the coarse line and that its queue never
fills, one confirm, window and fine result per packet in that order, exactly N delay reads before the fine
result, refreshes only after two peaks and before the window, a segment line that fills without gaps up to Q
places, a sum that holds segments only behind a full line, refreshes only from a non-empty sum, no segment
move while a test is open, a restart that empties the sum and the line,
abort causes that match the phase of the search, one-cycle pulses, and candidate answers only for an open
candidate. From its own history of candidate hits, one bit per slot of the period, it gives the exact cycle of
every confirmation (a hit whose result L results earlier was a hit, at least L + 1 results after the pulse) and
of every fail (CONFIRM_PERIODS × L results that are not hidden and 2L + 1 results after the last untested one). With TRACK it asserts that no later peak comes with the chain closed or SEARCH_TIMEOUT results after the confirmation, and that the chain is closed by
then. From its own counts of results since the newest known periodic and aperiodic flags it asserts that every
later peak has a periodic result among its last L or no aperiodic one among its last 2L. It also asserts that the
unit's own counts stay within L and 2L, are full at the first result after a start, and that the registered
gate agrees with them and the result's flags whenever a result of the open chain arrives. NO_LTS never comes within 2L + 2 results of a hidden result or with the chain open, and with TRACK it comes
within the search bound. The checker keeps its own copy of aperiodic seen and asserts that the unit's flag equals
it at every result. With TRACK no new best LTS result comes on known periodic flags while the copy is clear, no
later peak comes while an LTS result is held and the copy is set, and the chain's aperiodic run is zero at
the first result after the confirmation. Hidden results advance no count, the kept LTS result and the window start do not change
after the window, a kept span is replaced only by a span whose largest code in the history exceeds the kept
span's, and the gain and flag queues follow the raw queue, with the flags of a sample in place before
its result. Each of the three queues carries its own checker (``mgo_finetime_queue_chk``), which asserts that no
entry is pushed into a full queue or popped from an empty one, that the count stays within the depth, and that
the head is the oldest entry pushed since the last flush. The coarse line carries its own checker
(``mgo_finetime_coarse_chk``), which asserts that every energy in the line and the sum's energy bound both parts
of their sums within the floor of four scaled products per product, that no line energy reaches 2\ :sup:`47`,
that the head's CORDIC starts only after the line has shifted, that every move of a head into a non-empty sum
finds a registered verdict and no open test, that a set-aside keeps the sum, its energy, its count and the full
line and makes no refresh, that a restart clears the sum, its energy, its count, its step and clip flags, the
memory of a kept segment and the line at the move and makes no refresh, and that every refresh follows an added
segment. At the move that uses a verdict, on the flags the test read, it asserts that a restart with a clip flag
follows a kept segment, that a kept segment departs with a clip flag and no step flag, and that at most one
verdict is set. The memory of a kept segment equals the verdict of the last move and changes only at a move or a
clear, and the sum's clip flag falls only at a restart or a clear. These properties also have a one-expression
form for the formal tools, which no ``make formal`` task runs.
