Channel estimator
=================

The channel estimator (``mgo_chanest``) turns the transform of the second long training symbol (LTS2) into the
per-tone estimate that the equalizer uses for every data symbol of the packet. It reads the LTS2 buffer once in
ascending tone order, one bin per cycle, and writes one estimate word per bin into the estimate store. When the
store is complete it pulses ``ce_eq_lts_valid`` with the packet and the LTS2 exponent, and one cycle later it
releases the buffer with ``ce_fft_sym_ready``.

Operation
---------

The estimator starts when a descriptor of kind ``SymLts`` is presented. It first scales the packet's noise into
transform units and computes its reciprocal, which takes about 10 cycles. It then issues N reads to the FFT
readout and the tone table, for bins N/2 to N−1 and then 0 to N/2−1, followed by two padding slots that close the
smoothing window at the upper band edge. Each bin flows through a fixed pipeline of about 20 stages and the
gain reciprocal, and is written to the store at its bin address. The smoothing stages sit in the submodule
``mgo_chanest_smooth``. From the descriptor to the release the
estimator takes N + 35 cycles (163 cycles at N = 128, 1,059 cycles at N = 1024), which is far below the
transform time of the first data symbol.

The noise is latched from ``ft_ce_noise`` at every ``ft_ce_noise_valid`` into one register per packet slot
(indexed by ``seq_ce_pkt``), so the estimator always uses the noise of the packet named in the descriptor.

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

**Noise.** The per-bin noise variance is σ² = N·noise/4\ :sup:`e`, where noise is ``ft_ce_noise`` of the
packet and e is the LTS2 exponent. It is held with 6 fraction bits, and a right shift rounds half up.

**Gain.** The gain is g = 1/(\|H\|² + σ²), with H the smoothed and rounded estimate. The denominator is formed with
6 fraction bits and passed to ``mgo_recip`` with an 11-bit output, so g = ``gain_mant``·2\ :sup:`−(gain_exp+11)`
with ``gain_exp`` = floor(log2(\|H\|² + σ²)). A denominator below 1.0 saturates the word to ``gain_mant`` = 2047,
``gain_exp`` = 0. A denominator of 2\ :sup:`32` or more gives an all-zero gain.

**Reliability.** The reliability is \|H\|²/σ², computed as \|H\|² times the per-packet reciprocal of σ² (16-bit
mantissa). It is coded UQ10.6 (1.0 = 64), rounded, and saturated at 0xFFFF. With σ² = 0 it is 0xFFFF, or 0 when
\|H\|² is also 0.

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
   * - ``ft_ce_noise_valid``, ``ft_ce_noise``, ``seq_ce_pkt``
     - in
     - Per-sample noise of a packet from fine timing
   * - ``ce_store_wr_en``, ``ce_store_addr``, ``ce_store_wdata``
     - out
     - Estimate store write, one word per bin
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
the unit owns the buffer, that read bins lie inside the transform, that only ``SymLts`` descriptors reach the unit,
and that the control outputs are never unknown.

Unit test
---------

``make test-chanest`` runs a testbench that models the FFT readout (latency 2), the tone table (latency 1) and the
store. The unit runs on a clock gated as in the receiver core, so ``ce_x_busy`` must cover all its work. It builds a channel of two paths at an LTS2 level of about 2\ :sup:`12`, adds Gaussian noise at a chosen SNR,
and derives the per-sample noise word from the per-bin variance and the exponent. The tone plan has guard bands,
a DC null, a two-tone null and an isolated training tone, so every window width occurs. Eleven packets cover all
four FFT sizes, every smoothing mode, exponents 3 to 10, SNR from 0 to 30 dB and zero noise. Two of them are reset
in the middle of the pass and offered again, with the noise, in the first cycle after the reset. A
double-precision model written from the rules above gives the expected words.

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
     - 1.1·10\ :sup:`−3`
   * - Reliability
     - 0.5 % or 2 LSB
     - 0.35 of the bound
   * - Bins checked
     - every bin, written exactly once
     - 4,224 bins, 1,884 / 678 / 551 training tones with 5 / 3 / 1 taps
