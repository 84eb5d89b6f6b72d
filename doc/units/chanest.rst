Channel estimator
=================

The channel estimator (``mgo_chanest``) turns the transform of the second long training symbol (LTS2) into the
per-tone estimate that the equalizer uses for every data symbol of the packet. It reads the LTS2 buffer once in
ascending tone order, one bin every other cycle, and writes one estimate word per bin into the estimate store.
When the store is complete it pulses ``ce_eq_lts_valid`` with the packet and the LTS2 exponent, and one cycle later
it releases the buffer with ``ce_fft_sym_ready``.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``mgo_chanest``
     - Control, noise scaling, reads, LS estimate, power, denominator, reliability and the store write
   * - ``mgo_chanest_smooth``
     - Five-tone window and the weighted sum, one part per cycle
   * - ``mgo_chanest_recip``
     - Reciprocal with an 11-bit mantissa, used once for the noise and then once per bin for the gain

Operation
---------

The estimator starts when a descriptor of kind ``SymLts`` is presented. It first scales the packet's noise into
transform units, one bit per cycle (at most 19 cycles), and forms its reciprocal. It then issues N reads to the
FFT readout and the tone table, one every other cycle, for bins N/2 to N−1 and then 0 to N/2−1, followed by two
padding slots that close the smoothing window at the upper band edge. Each bin owns a slot of two cycles, in
which the shared arithmetic handles first the real and then the imaginary part, or the two halves of a product.

From the descriptor to the release the estimator takes 2N + 31 + \|s\| cycles, with s the noise shift below, so
2,079 to 2,095 cycles at N = 1024 (``make test-chanest``). The buffer must be released before data window 1
needs it, (N + 2·CP + 1)·8 cycles after the end of LTS2 less the transform time of data symbol 0. With CP = 8
and the transform times measured by ``make test-fft`` that leaves 655, 1,095, 1,855 and 3,127 cycles at
N = 128, 256, 512 and 1,024.

The noise and its scale flag are latched from ``ft_ce_noise`` and ``ft_ce_half_scale`` at every
``ft_ce_noise_valid`` into one register per packet slot
(indexed by ``seq_ce_pkt``), so the estimator always uses the noise of the packet named in the descriptor. The
register is read one cycle after the descriptor is taken, so a noise word that arrives in the same cycle as the
descriptor is used.

Algorithm
---------

All quantities are in stored LTS2 units, that is, the LSB of the transform as stored with exponent e.

**LS estimate.** On a training tone with value X from the tone table (``train_value``), the estimate is
H = Y·conj(X). Because X is +1, +j, −1 or −j, this is a swap and negation of Y, kept at 17 bits.

**Smoothing.** The smoothed estimate of tone k uses the widest symmetric window whose tones are all training
tones, limited by ``SMOOTH_TAPS``. Tone k−1 and k+1 are the neighbouring tone indices, so the window shrinks at
the band edges, at DC and at any null. Tones outside −N/2 to N/2−1 count as non-training.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Window
     - Condition
     - Smoothed estimate
   * - 5 tones
     - ``SMOOTH_TAPS`` ≥ 2 and tones k−2 to k+2 are training tones
     - (W5_CENTER·H\ :sub:`k` + W5_INNER·(H\ :sub:`k−1` + H\ :sub:`k+1`) + W5_OUTER·(H\ :sub:`k−2` + H\ :sub:`k+2`)) / 128
   * - 3 tones
     - otherwise, ``SMOOTH_TAPS`` ≥ 1 and tones k−1 to k+1 are training tones
     - (W3_CENTER·H\ :sub:`k` + W3_SIDE·(H\ :sub:`k−1` + H\ :sub:`k+1`)) / 128
   * - 1 tone
     - otherwise
     - H\ :sub:`k`

The weights are UQ1.7. The sum is rounded (half up) and saturated to signed 16 bits. The value 3 of
``SMOOTH_TAPS`` behaves as 2. No renormalization is done, so you must load weights that sum to 128.

**Noise.** The per-bin noise variance is σ² = N·noise/4\ :sup:`e+h`, where noise is ``ft_ce_noise`` of the
packet, in LSB² of the input, h is its ``ft_ce_half_scale`` and e is the LTS2 exponent. The factor 4\ :sup:`h`
takes the noise of a packet derotated at half scale to the unit of the samples that the FFT transforms. It is
held with 6 fraction bits as σ²\ :sub:`q` = noise·2\ :sup:`s` with s = 13 − 2h + log2(N/128) − 2e (−19 to 16). A right shift by k = −s rounds half up once,
σ²\ :sub:`q` = floor((noise + 2\ :sup:`k−1`)/2\ :sup:`k`), which the unit forms by shifting one bit per cycle and
adding the last bit shifted out at the end.

**Reciprocal.** The shared reciprocal finds the leading one of its 48-bit input x at bit position x_e, takes the
16 bits from there as a mantissa m in [1, 2), looks up an 8-bit seed y from the top six fraction bits of m and
makes one Newton step, y·(2 − m·y), rounded to an 11-bit mantissa (2047 when it rounds up to 2048). It returns
mant and x_e with 1/x ≈ mant·2\ :sup:`−(11 + x_e)`, and for x = 0 the zero flag with mant = 2047 and x_e = 0.
The result is within 2\ :sup:`−11` + 2\ :sup:`−14` of 1/x. The unit computes the reciprocal of σ²\ :sub:`q`
once before the pass, giving m_s, e_s and the zero flag, and then that of the denominator of every bin.

**Gain.** The gain is g = 1/(\|H\|² + σ²), with H the smoothed and rounded estimate. The denominator is formed with
6 fraction bits, saturated to 48 bits and passed to the reciprocal, so g = ``gain_mant``·2\ :sup:`−(gain_exp+11)`
with ``gain_exp`` = floor(log2(\|H\|² + σ²)). A denominator below 1.0 saturates the word to ``gain_mant`` = 2047,
``gain_exp`` = 0. A denominator of 2\ :sup:`32` or more gives an all-zero gain.

**Reliability.** The reliability is \|H\|²/σ², coded UQ10.6 (1.0 = 64). With the 11-bit reciprocal of σ²\ :sub:`q`
it is

   ρ = floor((2·\|H\|²·m_s + 2\ :sup:`e_s−1`) / 2\ :sup:`e_s`) for e_s ≥ 1, and ρ = 2·\|H\|²·m_s for e_s = 0,

saturated at 0xFFFF. With σ²\ :sub:`q` = 0 it is 0xFFFF, or 0 when \|H\|² is also 0.

**Store word.** Training tones get ``h_conj`` = conj(H) (the imaginary part saturates at +32767), ``gain_mant``,
``gain_exp`` and ``reliability``. Every other bin gets an all-zero word.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Function
   * - ``cfg_ce``, ``cfg_ce_size``
     - in
     - Smoothing mode and weights, FFT size. Sampled when a descriptor is accepted
   * - ``fft_ce_sym_valid``, ``fft_ce_sym``, ``ce_fft_sym_ready``
     - in, in, out
     - LTS2 descriptor. Ready is a one-cycle pulse after the report
   * - ``ce_fft_rd_valid``, ``ce_fft_rd_bin``, ``fft_ce_rd_data``
     - out, out, in
     - Buffer readout, data two cycles after the request
   * - ``ce_cfg_tone_rd_en``, ``ce_cfg_tone_rd_bin``, ``cfg_ce_tone_rd_data``
     - out, out, in
     - Tone table read, data one cycle after the request
   * - ``ft_ce_noise_valid``, ``ft_ce_noise``, ``ft_ce_half_scale``, ``seq_ce_pkt``
     - in
     - Per-sample noise of a packet from fine timing, in LSB² of the input, and the packet's scale
   * - ``ce_store_wr_en``, ``ce_store_addr``, ``ce_store_wdata``
     - out
     - Estimate store write, one word per bin, at most one in any two cycles
   * - ``ce_eq_lts_valid``, ``ce_eq_lts_pkt``, ``ce_eq_lts_exp``
     - out
     - The store is complete, with the packet and the LTS2 exponent
   * - ``ce_x_busy``
     - out
     - High from the accepted descriptor to the release, and keeps the unit clock running

Checker
-------

``mgo_chanest_chk`` asserts that the release follows the report by one cycle and only while a descriptor is
presented, that every bin of the transform was written before the report, that reads and writes happen only while
the unit owns the buffer and never in consecutive cycles, that read bins lie inside the transform, that only
``SymLts`` descriptors reach the unit, and that the control outputs are never unknown. Every property looks at one
clock edge, with the previous cycle held in flops on the unit's reset, so the properties hold on the gated clock
across a reset with ``test_en`` low.

Unit test
---------

``make test-chanest`` runs a testbench that models the FFT readout (latency 2), the tone table (latency 1) and the
store. The unit runs on a clock gated as in the receiver core, so ``ce_x_busy`` must cover all its work. It builds a
channel of two paths at an LTS2 level of about 2\ :sup:`12`, adds Gaussian noise at a chosen SNR, and derives the
per-sample noise word from the per-bin variance and the exponent. The tone plan has guard bands, a DC null, a
two-tone null and an isolated training tone, so every window width occurs. A double-precision model written from
the rules above gives the expected words, with H rounded and σ² held as the unit holds them. Twenty packets
cover these cases:

* all four FFT sizes, every smoothing mode, exponents 0 to 15, SNR from 0 to 30 dB and zero noise
* noise shifts of −19 (half scale) and +16 (input scale), the latter with the largest noise word, so σ² fills 48
  bits and the gain is flushed, and both scales at the same exponent
* noise 3 shifted right by 3, which rounds once to σ² = 0, and a zero noise word, both on a channel of a few LSB,
  so that \|H\|² takes small values
* resets in the middle of the pass in both cycles of a slot, with the noise and the descriptor offered again in the
  first cycle after the reset
* the release time of every packet against the deadline above

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - Bound
     - Measured (``make test-chanest``)
   * - conj(H) against the model
     - 1 LSB
     - 1 LSB
   * - Gain, relative error
     - 2\ :sup:`−9`
     - 5.1·10\ :sup:`−4`
   * - Reliability
     - 0.5 % or 2 LSB
     - 0.28 of the bound
   * - Release at N = 1024
     - 3,127 cycles
     - 2,095 cycles
   * - Bins checked
     - every bin, written exactly once
     - 7,552 bins, 3,650 / 1,364 / 550 training tones with 5 / 3 / 1 taps, 512 bins with σ² = 0
