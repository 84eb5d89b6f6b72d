Verification
============

The top-level testbench is a C++ Verilator harness around ``mgo_ofdmrx`` in ``dv/top``. It drives all four
receivers at once, each with its own configuration, traffic, header decoder and output stalls, and programs the
block through APB as a host would. A seeded channel generator makes the input samples, a double-precision reference
model written from the specification receives the same samples, and a scoreboard checks what leaves the block.
Every run has a cycle watchdog, prints its progress and ends with ``PASS <run>`` or ``FAIL <run>: <reason>``.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - APB driver
     - Runs queued reads and writes with setup and access phases. It checks ``pslverr`` against the expected
       outcome, read data against the expected value, and the access time against the register map (no wait
       state, one wait state for the tone table)
   * - Sample source
     - Produces one sample every 8 cycles (10 MS/s) into a small FIFO that feeds ``s_axis``. A FIFO that
       overflows past 16 entries fails the run, because the receiver must keep up with 10 MS/s
   * - RF front end
     - Applies the accepted gain steps in 1 dB units, rounds to 16 bits and clips, counting clipped samples
   * - Header decoder
     - Answers every packet after its last header tone has left the block, after a programmable delay, with
       ``hdr_ok`` set, the packet's length and the PACKET value of the header tones. A test can instead answer
       with ``hdr_ok`` low or another length, or first send a result with another packet number, followed by
       the real result 150 cycles later or by nothing
   * - Output sink
     - Drives ``m_axis_tready`` with random stalls of programmable probability and length, and checks that
       ``tvalid`` is never withdrawn and the beat never changes while stalled
   * - Scoreboard
     - Checks the framing of every packet exactly and collects the equalized tones and the closing record
   * - Reference model
     - Receives the samples that were fed to the block and produces its own equalized tones and measurements
   * - Watchdog
     - Fails the run when the test has not reached its next step by a cycle limit

The source, the front end, the decoder and the sink are instantiated once per receiver. During ``rst_n`` every
cycle is checked for ``s_axis_tready``, ``m_axis_tvalid`` and ``gain_valid`` low. The bound checkers of the
design are compiled in, and a failed assertion ends the run with a FAIL line. Before any traffic, every run
checks that the model receives each planned packet of its streams, so that a failure points at the block and not
at the test plan.

Test air interface
------------------

The test air interface is defined by the testbench and programmed into the tables at run time. Its values are
drawn from a seeded generator, so a run always loads the same tables.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Content
   * - Short preamble
     - 16 periods of L = 64 samples. A period is the inverse transform of unit tones with random values from
       {1, j, −1, −j} on the 56 tones with 1 ≤ \|k\| ≤ 28 of a 64-point grid
   * - Guard
     - N/4 samples, the cyclic extension of the long training symbol
   * - Long training symbol
     - Two copies. Every used tone carries its training value from {1, j, −1, −j}. Of 40 random draws the one
       is kept whose quantized head has the lowest correlation sidelobes within the guard length of the peak
   * - Tone map
     - Used tones are 1 ≤ \|k\| ≤ 0.4·N (DC and both band edges are null). Tones with k mod 8 = 4 are pilots
       with a random pilot value, the others carry data. This gives 90, 178, 356 and 716 data tones and 12, 26, 52
       and 102 pilots at N = 128, 256, 512 and 1,024
   * - Data symbols
     - Cyclic prefix CP, random QPSK of unit magnitude on data tones, the tone table's pilot value on pilots
   * - Taps
     - The short-preamble period and the head of the long training symbol (64 taps, 32 at N = 128), scaled so
       that the largest component is 7 and rounded to the 4-bit tap format
   * - Level
     - 2,000 LSB rms for every field (other levels in ``agc_levels``), so that data, training and preamble have
       equal power per tone

Because the long training symbol and the data share the per-tone scale, an ideal receiver outputs a data tone
at its sent value, so a unit-magnitude symbol comes out at magnitude 4,096 in Q3.12.

Register settings
-----------------

Every run programs the registers below before it enables a receiver, then loads the tables and commits.
Registers not listed keep their reset values.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Setting
   * - DET_CFG
     - L = 64, W = 64, K = 16, DC_SHIFT = 6, and QUANT_SHIFT = floor(log2 of the noise rms per part), which puts
       the listen noise floor at 1 to 2 LSB after the shift
   * - DET_THRESH
     - T = 0x4000 (0.25), re-arm 0x1000
   * - AGC_CFG, AGC_TIME
     - Window of 32 samples, target 132 (66 dB), hysteresis 6, 3 steps, DC_SHIFT = 6, settle 32, span 256. The AGC
       is enabled only in ``agc_levels``
   * - FT_CFG, FT_THRESH, FT_TIMING
     - 64 short-preamble taps, M = 64 long-training taps (32 at N = 128), 4 confirmation periods, edge fraction
       0.5, both thresholds 0x2000 (ρ² = 0.125), D = 16, timing advance 4, search timeout 1,024
   * - CE_CFG, CE_WEIGHTS
     - Smoothing per run, weights 64 and 32 (three taps) and 48, 32 and 8 (five taps)
   * - PILOT_CFG, PILOT_LOOP
     - Every pilot of the tone map. Loop gains of 0 or 64 in all four fields, per run
   * - HDR_CFG
     - H = 2 (1 in ``detect_3db``), largest length 1,024

Channel
-------

The generator renders each packet through an optional multipath channel at the drifted sampling instants, then
applies the carrier offset, a DC offset and white Gaussian noise. The sampling offset is the carrier offset
expressed in ppm of 915 MHz, as when one crystal sets both, and it is applied by windowed-sinc interpolation
(48 taps, Blackman window). The start of every packet is placed at a fractional sample time, which
gives each receiver its own fixed timing offset. The channel SNR is the signal power over the noise power in the
full 10 MHz sample band. The multipath profiles have taps with exponentially decaying power and random complex
Gaussian values, normalized to unit energy and cut 8 samples short of the cyclic prefix, so that a window placed
the timing advance (4 samples) before the first path stays free of intersymbol interference. Profile 1 has an RMS
delay spread of CP/8 and profile 2 of CP/4.

Reference model
---------------

The model follows the algorithms of the architecture document in double precision on the exact samples that the
source fed to the block:

#. DC removal with the detector's time constant, delayed autocorrelation over W samples at lag L with R the mean
   of the energies of the current and the delayed samples, and a trigger when \|P\|² ≥ T·R² has held for K
   samples. The model does not quantize the samples as the detector does.
#. Coarse frequency from the window sum at the trigger for the short-preamble search, then from the correlation
   accumulated from the trigger to the last short-preamble peak.
#. Short-preamble and long-training correlation with the quantized taps, leading-edge search over the D
   magnitudes before the long-training peak, and the LTS1 window start the timing advance before the edge.
#. Fine frequency and noise variance from the training pair, least-squares estimate on the LTS2 transform,
   smoothing with the programmed weights and the 5, 3, 1 fallback at the edges of the training tones.
#. Per data symbol, the pilot slope from the lower and upper pilot halves after the timing loop's predicted
   drift, the common phase from the slope-corrected sum, and MMSE equalization.
#. The carrier and timing loops of pilot tracking with the programmed gains. Their tracking frequency, phase step
   and window adjustments take effect at the start of window m+2, as in the block.

The specification leaves the peak rules of fine timing to the unit, so the model uses its own. They decide only
where the model's window lands:

* A short-preamble peak confirms the trigger when its correlation magnitude, normalized by the tap and sample
  energies, reaches the square root of SP_THRESHOLD (0.35 at the value used), is the largest within half a
  period on either side, and the last L samples repeat the L before them (normalized lag-L correlation of at
  least 0.5 with the means removed). The mean removal keeps the decaying DC-filter tail after a strong packet
  from passing as a preamble.
* Later peaks are followed one period apart (within 2 samples) while the last period still repeats the one
  before. The last of them ends the coarse accumulation and starts the long-training search.
* The long-training peak is the largest correlation magnitude within guard + M + CP samples after the last
  short-preamble peak whose normalized value reaches the square root of LTS_THRESHOLD.

A trigger that no short-preamble peak confirms is skipped, and the search goes on after its confirmation window.

Checks
------

Framing is checked exactly. For every packet the scoreboard expects the programmed length of data symbols, each
with every data tone of the tone map in ascending frequency order, the FIRST_TONE and LAST_TONE flags on the first
and last tone, HEADER on the first H symbols, FIRST_SYMBOL on symbol 0, and PACKET incremented modulo 4 from one
packet to the next. The packet number of the first packet after reset is not fixed by the specification, so it is
taken as seen. The closing record must have five beats with END_RECORD (or ABORT_RECORD) on every beat, the beat
number in BIN, ``tlast`` on beat 4 only, zero in the unused bits, the expected cause, and tone and symbol counts
equal to what was output.

A packet that a test aborts on purpose is expected with its cause. After a header failure (HEADER_ERROR,
BAD_LENGTH or HEADER_TIMEOUT) no tone beyond the H header symbols may leave, because the length is not known.
After a host abort or a soft reset the packet may close after any number of tones, and its record must count the
tones and symbols that left. A soft reset resets the sequencer and the specification does not fix the packet
number after it, so the first packet number after a soft reset is taken as seen, like the first one after
``rst_n``.

A detection that closes with NOT_CONFIRMED, NO_LTS or PREEMPTED before any tone of it has left is counted as a
detection without a packet and does not take the place of the expected packet. Each receiver may close at most
one such detection per run, because the false-alarm target allows about one in 10^6 samples and every run is
shorter than that.

After the traffic, COUNT_PKT and COUNT_ABORT must equal the end and abort records seen, IRQ_STATUS.PACKET_END
must be set, and after ones are written to IRQ_STATUS it must read zero with ``irq`` low. Every run except
``detect_3db``, ``mode_change``, ``noise_only`` and ``reset_first_cycle`` makes this check.

Numerics are checked per packet against the model and the channel:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Pass condition
   * - Post-equalization SNR
     - The block's SNR is at most 0.5 dB below the model's. Both are 10·log10(Σ\|X\|² / Σ\|Z − X\|²) over every
       data tone of the packet, with X the sent symbol
   * - Frequency
     - Coarse plus fine word within 0.02·fs/N of the true carrier offset
   * - Noise variance
     - Within 1 dB of the model's (P1 + P2 − 2\|C\|)/(2N)
   * - Reliability
     - Mean over the packet within 1 dB of the model's mean \|H\|²/σ², each tone limited to the largest
       UQ10.6 value (65,535/64) as in the output format
   * - Power
     - Between 0.9 times the smallest and 1.1 times the largest 32-sample mean power from the trigger to the
       model's LTS2 start

Tests
-----

The runs are listed in ``dv/top/runs.txt`` and use fixed seeds.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Content
   * - ``e2e_quad``
     - All four receivers at once at N = 128, 256, 512 and 1,024, AWGN at 20 dB, carrier offsets of +36.0,
       −25.0, +12.5 and −36.0 kHz with the matching sampling offsets, fractional timing offsets, 2 to 4 packets
       of 6 to 10 data symbols per receiver, header decoder delays of 15 to 200 cycles, random output stalls,
       channel smoothing off, three taps and five taps, and the tracking loops off (N = 128 and 512) or at the
       recommended gains of 64 (N = 256 and 1,024)
   * - ``multipath_quad``
     - Profile 1 or 2 on every receiver with CP = 32 (RMS delay spreads of 4 and 8 samples), 12 to 30 dB, carrier
       offsets up to 33 kHz, random output stalls
   * - ``drift_slip``
     - One packet of 150 symbols at N = 128 and one of 80 symbols at N = 256, both with CP = 16 and the full
       ±40 ppm (±36.6 kHz) offset, loops at gain 64. The sampling drift reaches about 0.9 sample, so the timing
       loop must move a window in the middle of the packet
   * - ``agc_levels``
     - AGC enabled on all four receivers with packets at 400, 16,000 (clipped before the first step), 2,000 and
       700 LSB rms. Gain steps must come before the LTS1 window and within SPAN of the trigger (with 64 samples
       of slack on the model's trigger), number at most STEP_LIMIT, sum to zero over each packet, and bring the
       training field within 1 dB of the target window. COUNT_SAT must equal the clipped samples that the front
       end fed
   * - ``detect_3db``
     - 50 packets per receiver (200 in all) at N = 128, CP = 32, 3 dB in AWGN, carrier offsets from +36 to
       −36 kHz, one header symbol and a length of one symbol. Every closed packet is matched to the sent packet
       at whose stream position its header was decided. A packet counts as detected with a correctly placed
       window when it closes with an end record and its SNR is no more than 3 dB below the model's, a margin of
       about six times the spread of a one-symbol SNR estimate. At least 99 % must count. A missed packet may
       close as a detection without a packet, at most two per receiver
   * - ``mode_change``
     - Receiver 1 takes one packet at N = 128, is disabled, gets tables and registers for N = 512 and takes two
       more packets, while receivers 0 (N = 256) and 2 (N = 1,024) receive throughout. Every packet of all three
       must pass every check
   * - ``noise_only``
     - 250,000 samples of noise per receiver (10^6 in all) at 1,024, 141, 500 and 1,024 LSB rms per part, the
       second and fourth with a DC offset. The level of 141 LSB is the noise floor between the packets of the
       other runs. The false alarms, counted as the larger of COUNT_TRIGGER and the closing records, must not
       exceed one
   * - ``latency_1024``
     - One packet of 8 symbols at N = 1,024 and CP = 256 with the output always ready. The latency of every data
       symbol is measured to the cycle in which its last tone leaves, from the cycle in which the last sample of
       the sent symbol is accepted and from the one in which the last sample of the model's FFT window is
       accepted. The larger of the two must not exceed the 8,000-cycle limit for every symbol
   * - ``reset_first_cycle``
     - A sample is offered during ``rst_n`` and an APB write is started in the first cycle after it. The write
       must wait with ``pready`` low until the reset synchronizer has released, then complete and read back, the reset values must read back, and the disabled
       receiver must not accept the sample. Two receivers then carry traffic, ``rst_n`` is asserted in the middle
       of a packet with the output stalled at random, and after the release the registers and counters must read
       their reset values and two fresh packets per receiver must pass every check

   * - ``soft_reset_traffic``
     - Receivers 0, 2 and 3 (N = 128, 512 and 1,024) receive throughout. Receiver 1 (N = 256) gets CTRL.SOFT_RESET
       after four symbols of a 12-symbol packet, with its output held not ready for 3,000 cycles and its source
       paused. STATUS of receiver 1 is then read back to back until SOFT_RESET clears. Every read with SOFT_RESET
       set must show STATE = SOFT_RESET with CTRL.ENABLE still set, and ``s_axis_tready`` of receiver 1 must have
       been low in every cycle up to that read. Because the reads leave no idle cycle, an access is in progress in
       the first cycle after the soft reset ends, and it must complete without a wait state. The first read after
       the end must show LISTEN. The open packet must close with HOST_ABORT, with counts equal to the tones that
       left, and the next packet of receiver 1 must pass every check
   * - ``host_abort_and_header``
     - With H = 2 on every receiver. Receiver 0 (N = 128) gets CTRL.ABORT after four symbols of a 10-symbol
       packet (HOST_ABORT), then takes a header-only packet (length H) and a 6-symbol packet. Receiver 1
       (N = 256) gets a result with ``hdr_ok`` low (HEADER_ERROR), lengths of MAX_LENGTH + 1 and H − 1
       (BAD_LENGTH) and then a normal packet. Receiver 2 (N = 512) gets only a result with another packet number,
       which must be discarded so that the packet ends by HEADER_TIMEOUT, then a foreign result followed by the
       real one, which must give a normal packet. Receiver 3 (N = 1,024) takes a header-only packet, a 6-symbol
       packet and another header-only packet. Every packet that ends normally must pass the numeric checks
   * - ``false_alarm_then_packet``
     - A periodic burst of period L = 64 with a random period, 6,000 LSB rms, 160 samples (L + W + 2K) long and at
       −70 kHz, ends 20, 60, 120 and 200 samples before a real packet at +36.6 kHz on receivers 0 to 3 (N = 128
       to 1,024). The burst's detection must close with exactly one abort record, NOT_CONFIRMED or PREEMPTED,
       and both packets of every receiver must end normally and pass the numeric checks
   * - ``weak_after_strong``
     - AGC enabled on two receivers (N = 128 and 256). A packet at 16,000 LSB rms without noise of its own is
       followed 3,000 samples later by one at 200 LSB rms and 3 dB in the noise floor of 141 LSB rms per part.
       The first gain step must be downwards, the gain must be back at 0 dB at the end, the strong packet must
       pass the numeric checks, and the weak one must end normally with an SNR no more than 3 dB below the
       model's (the criterion of ``detect_3db``)
   * - ``abort_while_older_finishes``
     - One 6-symbol packet at N = 1,024 and CP = 256 on receiver 3. Sixteen samples after its last sample, a
       periodic burst made only of tones that the short preamble leaves empty (bins −32 to −30 of the 64-point
       period, at −70 kHz) starts a detection that the model does not confirm, while the output is held for
       6,000 cycles. STATUS is polled for the new detection's ACQUIRE and return to LISTEN. The older packet must
       deliver every symbol and its end record first, and the detection must then close with one NOT_CONFIRMED
       record. The run fails if the older packet's last tone leaves before the detection has closed, because
       the case was then not reached

Every run except ``reset_first_cycle`` waits 16 cycles after ``rst_n`` before its first APB access, so that only
that run tests the first cycle.

Running the tests
-----------------

You run every top-level test with ``make test-top``. The runner builds the harness once into ``build/test/top``
and starts each line of ``runs.txt`` from a random initial state (``+verilator+rand+reset+2`` with the runner's
seed). To repeat one run by hand, start the built simulator with the same plusargs, for example
``build/test/top/obj/sim +verilator+rand+reset+2 +verilator+seed+20261220 +test=latency_1024 +seed=12``.
``+dump`` writes one CSV file per packet with the sent, block and model value and the reliability of every data
tone, which helps to tell a channel-estimate error (the same error on a tone in every symbol) from a per-symbol
one.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Run
     - Target
     - Measured with ``make test-top``
   * - ``e2e_quad``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.01 dB (11 packets)
   * - ``multipath_quad``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (9 packets)
   * - ``drift_slip``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.01 dB (2 packets)
   * - ``agc_levels``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.03 dB (8 packets)
   * - ``detect_3db``
     - At least 99 % detected with a correctly placed window
     - Pass, 200 of 200 (100 %)
   * - ``mode_change``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.01 dB (9 packets)
   * - ``noise_only``
     - At most one false alarm in 10^6 samples
     - Pass, no false alarm in 10^6 samples
   * - ``latency_1024``
     - At most 8,000 cycles
     - Pass, 6,568 cycles
   * - ``reset_first_cycle``
     - Checks as listed
     - Pass, largest loss 0.02 dB (4 packets)
   * - ``soft_reset_traffic``
     - Checks as listed
     - Pass, SOFT_RESET last read as set 26 cycles after the write, largest loss 0.06 dB (7 packets)
   * - ``host_abort_and_header``
     - Causes as listed, loss within 0.5 dB of the model
     - Fail. Every cause and count is as expected, but the 6-symbol packet after a header-only packet at
       N = 1,024 is 2.17 dB below the model on every symbol
   * - ``false_alarm_then_packet``
     - One NOT_CONFIRMED or PREEMPTED record, both packets received
     - Fail. PREEMPTED at N = 256, 512 and 1,024. At N = 128 (burst ending 20 samples before the packet) no abort
       record is sent. The burst's detection takes the real packet as its own with a coarse word of −71 kHz,
       where the model skips the burst's trigger and finds the packet
   * - ``weak_after_strong``
     - Weak packet received, gain restored
     - Pass, weak packets 0.0 and 0.1 dB below the model
   * - ``abort_while_older_finishes``
     - Older packet first, then one NOT_CONFIRMED record
     - Fail. The burst's detection stays in ACQUIRE for about 1,540 samples and closes with NO_LTS, after the
       older packet has finished, so the case is not reached

Performance sweep
-----------------

The performance targets are measured by three parametrized runs of the top-level harness. One simulation is one
point of the sweep, with all four receivers at once. ``make test`` runs the nine points of ``runs.txt`` whose
names begin with ``perf_``. ``make perf`` runs the full sweep outside CI, one simulation per point and
``MGO_TEST_JOBS`` points at a time (every core by default), and prints one table: the worst point per FFT size and
channel, the detection rate per size with its one-sided 95 % lower confidence bound (Clopper-Pearson), and the
false alarms. It exits non-zero when any point fails. The full sweep takes about an hour with three points at a
time.

The registers are those of Register settings, with three differences. AGC_CFG.DC_SHIFT keeps its reset value of
12, which every sweep run reads back after reset and compares with the register map. The loop gains are 64, and
receivers 0 to 3 use no smoothing, three taps, five taps and no smoothing. The output is stalled at random (ready
with probability 0.8, stalls of up to 6 cycles).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Run
     - Content and pass condition
   * - ``perf_loss``
     - Six packets of six data symbols per receiver (24 per point), H = 2, all receivers at the same N, CP,
       channel, SNR, carrier offset and sampling offset (``+n``, ``+cp``, ``+profile``, ``+snr``, ``+carrier``,
       ``+ppm``), and optionally a DC offset (``+dc``). Each end record is matched to a sent packet by its window
       start. The loss is the model's SNR minus the block's, each 10·log10(Σ\|X\|² / Σ\|Z − X\|²) over every
       packet that both receive, so it is taken on the mean error over the packets. The point passes with at
       least 20 packets scored and a loss of at most 0.5 dB
   * - ``perf_detect``
     - One-symbol packets with H = 1 at 3 dB in AWGN, each at its own carrier offset drawn from a stratified
       spread over ±36.6 kHz with the matching sampling offset. A packet counts when an end record is matched to
       it and its first data window (closing-record beat 5) starts in the ISI-free part of the cyclic prefix, from
       CP samples before to exactly at the first sample of data symbol 0 after the channel's timing. At least
       99 % must count
   * - ``perf_false_alarm``
     - Noise only, with QUANT_SHIFT set to ``+qs`` on every receiver and levels of 2^qs·{1, 2^(1/3), 2^(2/3), 2}
       LSB rms per part on receivers 0 to 3, which spans the input range that the register map gives for that
       setting. A false alarm is a trigger (the larger of COUNT_TRIGGER and the closing records). At most one
       per 10^6 samples is allowed

The multipath profiles of the sweep have an RMS delay spread of exactly CP/8 (profile 1) and CP/4 (profile 2).
Their taps reach CP samples, and the decay constant is chosen so that the profile cut at CP has the stated spread.
The other runs cut the taps 8 samples short of the CP, which lowers the spread. With a DC offset, the model
receives the input with the known DC subtracted and removes DC with the ingress time constant, so the block's DC
removal is compared with a DC-free ideal.

.. list-table:: Full sweep
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Points
   * - Loss
     - N = 128 to 1,024, every CP of 8, 16, 32 up to N/4, AWGN and both profiles, 0 to 30 dB in steps of 5 dB,
       and offsets of 0, +36.6 kHz with +40 ppm, and −36.6 kHz with −40 ppm (1,134 points)
   * - Loss with DC
     - A DC of 400 − 240j LSB, every N with CP = N/8, AWGN at 0, 15 and 30 dB, carrier offsets from −36.6 to
       +36.6 kHz in steps of 9.15 kHz and at every multiple of the tone spacing in that range, each with its
       sampling offset (132 points)
   * - Detection
     - N = 128 and 1,024, each with CP = N/8 and N/4, 1,024 packets per size and CP
   * - False alarms
     - QUANT_SHIFT of 4 to 13, 256,000 samples per receiver and setting, 10,240,000 samples in all
