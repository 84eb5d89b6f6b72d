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
       with ``hdr_ok`` low or another length, send a result with another packet number first, followed by
       the real result 150 cycles later or by nothing, drop the result, or answer at a point of its own choosing
       (for example once STATUS shows that a newer packet was taken)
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
     - Window of 32 samples, target 132 (66 dB), hysteresis 6, 3 steps, DC_GAIN at its reset value of 1, settle
       32, span 256. The AGC is enabled only in ``agc_levels``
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

The model (``dv/top/model.h``) works in double precision on the exact samples that the source fed to the block.
Its fine timing follows the rules of the fine-timing unit document, with the two exceptions given after the list:

#. DC removal with the detector's time constant, delayed autocorrelation over W samples at lag L with R the mean
   of the energies of the current and the delayed samples, and a trigger when \|P\|² ≥ T·R² has held for K
   samples. The detector's coarse estimate is the angle of P at the trigger over L. The trigger is taken on
   samples that are not quantized. For FT_SPAN.TRACK the model also forms the detector's period flags as the
   detector document defines them, with its quantizer and the exact tests against THRESHOLD and
   REARM_THRESHOLD, on the blocker's output with every sample from the take on treated as busy.
#. The packet DC estimate of the detector: means of 512-sample blocks of quiet input in integer arithmetic, the
   guard block after every busy span, the loud count against the blocker's output, the young, trusted and
   rejected snapshots and the choice at the take, taken two samples after the trigger. The busy spans run from
   the third sample after each earlier trigger to the detection's end, or to the last sample of its data windows
   with the length of the packet asked for, and on through a wait for the header result that the run gives and
   the busy samples of a gain step whose hold starts within 16 samples of that end, which is where the restore
   falls. The estimate is removed from every sample from the trigger on, scaled with DC_GAIN by the sum of the
   accepted gain steps from the first sample the harness feeds after each step.
#. The blocker's hold through a gain step and the quantizer shift per sample as the Detector document gives them,
   from the cycles in which the harness saw each sample accepted, ``gain_valid`` rise and the handshake. A step
   that returns the sum of the steps to zero is taken as a restore. The hold, in a gain step and in a header
   wait that the run gives, applies only to a packet whose estimate came from a block, as does the reload.
#. From the sample after the trigger, 16 scale samples, then short-preamble and long-training correlation of the
   derotated stream with the quantized taps (tap counts in whole groups of 8). A result is above its threshold
   when \|c\|² ≥ ρ²·E·P, with E the tap energy and P the energy of the samples correlated.
#. Confirmation by the first short-preamble result above SP_THRESHOLD within CONFIRM_PERIODS·L results that
   are not hidden by a gain step, and later peaks under the unit's blanking, period, level and quiet rules,
   with the spans of FT_SPAN and, with TRACK, the chain that the detector's flags end. Results whose window holds
   a sample from a step's request to the end of its settle time are not tested, with the steps and their
   request and handshake samples as the harness saw them. The largest eligible long-training result or span is
   kept once 16 results have passed without a larger one. Until the window is released, a larger span replaces a
   kept one if its largest single result also exceeds the kept span's, and a single result must be 2.25 times
   larger. The leading edge is the earliest of the D positions before the peak whose magnitude code reaches the
   EDGE_FRACTION limit, and the LTS1 window starts the timing advance before it. The window is released with the
   result of sample s + N − 6 once the preamble has gone quiet. NOT_CONFIRMED and NO_LTS end a detection at the
   results the unit document gives.
#. Coarse frequency from the lag-L products of the DC-removed stream before the derotator, in segments between
   the packet's own short-preamble peaks that wait Q peaks before they enter the sum, with the restart test on
   each segment's angle. Every peak that adds a segment refreshes it, and the refresh applies from 11 samples
   after the peak, as in the block. Without such a peak the detector's estimate stays.
#. Fine frequency and noise variance (P1 + P2 − 2\|C\|)/(2N) from the training pair, least-squares estimate on
   the LTS2 transform, smoothing with the programmed weights and the fallback from five to three to one tap at
   the edges of the training tones.
#. Per data symbol, the pilot slope from the lower and upper pilot halves after the timing loop's predicted
   drift, the common phase from the slope-corrected sum, and MMSE equalization with reliability \|H\|²/σ².
   Each part of the equalized tone is rounded to Q3.12 and saturated to 16 bits after the phase correction.
#. The carrier and timing loops of pilot tracking with the programmed gains. Their tracking frequency, phase step
   and window adjustments take effect at the start of window m+2, as in the block.

The model leaves out two parts of the unit. It correlates the derotated samples at full precision instead of
reducing them to 12 bits per part with the packet's shift, and it has no preemption candidates, so a trigger
during a detection is never considered. The reduction adds rounding noise of 1/12 LSB² per part, which on noise
moves the ratio of an LTS span to its threshold by several percent when the reduced noise is a few LSB rms, as
after a gain step. Rounding its own samples would not bring the model closer, because its derotation phase differs
from the block's, so the model cannot decide an LTS test that close to its threshold (see the README's known
issues). A detection that ends with NOT_CONFIRMED or NO_LTS is skipped, and the detector search starts again after
the sample that ended it. Of the detector's hold through a gain step it leaves out the restore with a sum of zero,
which has no handshake to time it. That hold of one or two samples at the unchanged DC falls at the end of the
busy span, which the model places from its own last sample, and it acts only for a block estimate, which the
reload then loads in the same way.

Checks
------

Framing is checked exactly. For every packet the scoreboard expects the programmed length of data symbols, each
with every data tone of the tone map in ascending frequency order, the FIRST_TONE and LAST_TONE flags on the first
and last tone, HEADER on the first H symbols, FIRST_SYMBOL on symbol 0, and PACKET incremented modulo 4 from one
packet to the next. The packet number of the first packet after reset is not fixed by the specification, so it is
taken as seen. The closing record must have six beats with END_RECORD (or ABORT_RECORD) on every beat, the beat
number in BIN, ``tlast`` on beat 5 only, zero in the unused bits, the expected cause, and tone and symbol counts
equal to what was output. The corner and fine-timing runs also check beat 5, the start of data window 0, against
the model's window (within one sample) or against the ISI-free part of the cyclic prefix, and the runs built on
the corner helpers read MEAS_COARSE, MEAS_FINE, MEAS_POWER, MEAS_NOISE, MEAS_CLOSE, MEAS_TONES and IRQ_STATUS
after every closing record that is not followed by a newer one before the reads end, and compare them with the
record.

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
must be set, and after ones are written to IRQ_STATUS it must read zero with ``irq`` low. Every run makes this
check except ``detect_3db``, ``mode_change``, ``noise_only``, ``reset_first_cycle``, ``scan_reset``, the
``fine_freq_`` and ``multipath_cp4_`` runs and the ``perf_`` points.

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

The runs are listed in ``dv/top/runs.txt`` and use fixed seeds. The first group below exercises the receiver as
a whole, the corner group the abort causes, resets, mode changes and the header wait, and the fine-timing group
the detection, the window and the frequency estimates. The nine ``perf_`` points of the performance sweep
complete the list.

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
       to 1,024). The burst's detection has no packet of its own, so it must close with exactly one abort record
       whose cause is one that the cause table allows for it (NOT_CONFIRMED, NO_LTS or PREEMPTED), and both
       packets of every receiver must end normally and pass the numeric checks, loss within 0.5 dB included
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
   * - ``coarse_edge``
     - A short preamble of 8 periods of L = 128 and carrier offsets of ±36.6 kHz and ±0.97 of the coarse range
       fs/(2L), three packets per receiver at N = 1,024, 512, 256 and 1,024. The coarse word must be within
       fs/(2N) of the true offset, and every packet must pass the numeric checks
   * - ``drift_slip_1024``
     - Two packets of 200 symbols at N = 1,024, CP = 128, ±36.6 kHz with ±40 ppm and loop gains of 64, each
       symbol within 0.5 dB of the model. The model's windows must move with the sampling drift (within 2
       samples of it), or the case is not reached. Receivers 2 and 3 carry 28 packets of 40 symbols (N = 128)
       and 20 of 30 symbols (N = 256)
   * - ``mode_change_isolation``
     - Receiver 3 is disabled, loaded with another FFT size, CP, tone map, header length and thresholds,
       committed and enabled, and gets a commit while the first packet of the new mode is open, while receivers
       0 to 2 receive. The run is repeated without the change, and the output beats and input transfers of
       receivers 0 to 2 must be identical in both, cycle for cycle, with the same number of gain steps
   * - ``abort_records``
     - Every abort cause on four receivers: NOT_CONFIRMED on a burst, NO_LTS on a preamble without training,
       HOST_ABORT in ACQUIRE and TRACK and by clearing CTRL.ENABLE, HEADER_ERROR, BAD_LENGTH (0, H − 1 and
       MAX_LENGTH + 1), HEADER_TIMEOUT by the timer and by the buffer rule, INPUT_STALL in ACQUIRE and TRACK,
       PREEMPTED, OVERRUN, and packets taken while the previous one waits for its header result (ending it by a
       length of H or preempting it by a longer one). Every record is checked beat by beat against the model and
       the channel. After a host abort or a cleared CTRL.ENABLE the state must reach LISTEN or DISABLED within
       the abort bound, and an input stall must abort STALL_TIMEOUT cycles after the last sample
   * - ``abort_records_stalled``
     - The same with the output held, so that the abort records wait behind stalled tones
   * - ``saturation``
     - Long stretches beyond full scale in the preamble, in data and in listen, with the AGC on receivers 0 to 2.
       COUNT_SAT must equal the saturated samples fed, the gain steps must follow the AGC rules and the gain must
       return to 0 dB. Symbols that hold saturated samples are left out of the numerics and checked for
       wrap-around instead of saturation
   * - ``soft_reset_isolation``
     - A soft reset of receiver 1 in mid-packet while the others receive, compared with the same traffic without
       it. Receivers 0, 2 and 3 must be identical in both runs, cycle for cycle
   * - ``rst_n_mid_packet``
     - ``rst_n`` while receiver 2 is in the middle of a packet after AGC steps. In the first cycle after the
       release an APB write and read wait for the synchronizer, the registers and counters checked read their
       reset values, no receiver accepts the offered sample and no gain step is requested. Fresh traffic on all
       four receivers must then pass every check, with the gain steps of receiver 2 netting to zero
   * - ``scan_reset``
     - A soft reset of receiver 0 in functional mode must assert its core reset once, which shows that the reset
       probes see it. With ``test_en`` and ``rst_n`` high, every receiver is enabled and gets CTRL.SOFT_RESET.
       STATUS.SOFT_RESET must clear, STATUS.STATE must then read SOFT_RESET, and neither the block reset nor any
       core reset may assert. A 4-cycle pulse of ``rst_n`` must then assert and release all eight receiver resets
       in the cycle it changes, and CTRL and STATUS must read their reset values
   * - ``output_rate``, ``output_stall``
     - One packet of 24 data symbols per receiver at N = 128, 256, 512 and 1,024, CP = 8, with the sink ready at
       the lowest rate of the interface specification (section Output rate), evenly spread, or stalled for its
       longest stall once every three symbols, drifting across them. Every packet must end normally and pass the
       numeric checks
   * - ``late_header_lost``
     - Receiver 0 at N = 128, CP = 32, H = 2 and HDR_TIMEOUT = 0, with the other three receiving. Packet A
       (2 symbols) gets only a result with another packet number, packet B (4 symbols) follows 100 samples after
       A and is taken in TRACK, then packet C. A must close with HEADER_TIMEOUT after its 2 header symbols,
       after the last sample of B's LTS2 window was accepted and before B's first tone. B and C must end
       normally, and a commit written while A waits must be applied (COMMIT_PENDING clear) after the traffic
   * - ``late_header_end``
     - The same receiver with HDR_TIMEOUT at its reset value. Packet B is placed so that its trigger falls in
       A's data window 3, and the decoder answers A with L = 2 once STATUS shows B in ACQUIRE. STATUS must have
       read TRACK after the start of A's window 3, and the answer must come before B's LTS2 window. A must end
       with 2 symbols and no tone of symbols 2 or 3, and B must end within 0.5 dB of the model
   * - ``late_header_preempted``
     - As ``late_header_end`` with A answered L = 5. A must close with PREEMPTED after its 2 header symbols and
       B must end normally
   * - ``late_header_overrun``
     - As ``late_header_end`` with 400 noise samples between A and B. A's data window 4 needs the buffer that
       holds symbol 2 before B triggers, so A must close with HEADER_TIMEOUT (2 symbols) after the first sample of
       that window and before B is taken, with the receiver in LISTEN in between. The later answer is discarded
       and B must end normally
   * - ``header_race_end_4``, ``header_race_end_5``, ``header_race_end_16``
     - Receiver 0 alone at N = 128, CP = 32, L = 64, H = 2. Packet A carries only its 2 header symbols, and
       packet B (4 symbols) keeps the last 4, 5 or all 16 periods of its short preamble and is placed so that its
       trigger falls in A's data window 3. The decoder answers A with L = 2 in the cycle after COUNT_TRIGGER
       shows B's trigger. A's result must reach the sequencer after that and before any confirmation of a
       candidate. A must end with 2 symbols at the model's window, and B must end within 0.5 dB of the model with
       the model's window and its frequency within 0.02·fs/N of the true offset
   * - ``header_race_preempted_4``, ``header_race_preempted_5``, ``header_race_preempted_16``
     - As ``header_race_end_`` with A answered L = 5, so that A goes on if it is still at the front. A must close
       with PREEMPTED, and B must end as above
   * - ``header_race_end_16_after_48``, ``header_race_preempted_16_after_48``
     - As ``header_race_end_16`` and ``header_race_preempted_16`` with A answered 48 samples after COUNT_TRIGGER
       shows B's trigger, which lies between the first two short-preamble peaks after it
   * - ``false_alarm_128`` to ``false_alarm_1024``
     - The burst of ``false_alarm_then_packet`` ahead of a packet of 4 and one of 3 symbols, all four receivers
       at one FFT size, with carrier offsets of +36.6, −36.6, +25 and −12 kHz. At most one detection without a
       packet per receiver, closed with NOT_CONFIRMED, NO_LTS or PREEMPTED. Every packet must be within 0.5 dB of
       the model, with coarse plus fine frequency within 0.02·fs/N of the true offset and data window 0 in the
       ISI-free part of the cyclic prefix
   * - ``window_position``
     - Six 2-symbol packets per receiver at N = 128 to 1,024 with CP of 8, 16, 24 and 40 samples and fractional
       timing offsets, in AWGN. The checks of the ``false_alarm_`` runs, and the spread of the block's window
       starts against the model's is printed
   * - ``leading_edge_128``, ``leading_edge_1024``
     - Sixteen channels of two and three paths with a later path up to 10 dB stronger than the first, four per
       receiver, EDGE_FRACTION 0.2. The same checks, with the ISI-free part taken from the last path
   * - ``fine_freq_128`` to ``fine_freq_1024``
     - 50 one-symbol packets per receiver (200 per run) at 10 dB in AWGN with H = 1. Every packet must be
       received, and the mean square error of the fine estimate and of coarse plus fine must not exceed twice
       the lower bound 1/(4π²N³ρ)
   * - ``multipath_cp4_0db``, ``multipath_cp4_20db``
     - Profile 2 with an RMS delay spread of CP/4 (8 samples at CP = 32), three 4-symbol packets per receiver at
       N = 128 to 1,024, at 0 dB (detector threshold 0.125) and 20 dB. Every packet that the model receives must
       be received within 0.5 dB of the model, with the frequency within 0.02·fs/N of the model's
   * - ``lag_32_128``
     - Short-preamble periods of 32 (N = 256 and 1,024) and 128 samples (N = 512 and 1,024) with SP_THRESHOLD
       0.25, three packets per receiver, with the checks of the ``false_alarm_`` runs
   * - ``track_lag_128``
     - N = L = 128 with TRACK at 30 dB in AWGN, four 3-symbol packets per receiver, with the largest detector
       window that the LTS guard and taps allow: 128 with a guard of 64 and 64 LTS taps, and 64 with 32 and 32,
       at CP = 32 and 16. Every packet must end with its window in the ISI-free part of the CP and its frequency
       within 0.02·fs/N of the true offset, as the model receives it, with no detection without a packet. A
       trigger on a packet's own prefixes must have been taken during a header wait at least once, which shows as
       a preemption candidate answered while the receiver is in TRACK or, after the packet's end, in LISTEN
   * - ``track_lag_128_20db``, ``track_lag_128_10db``, ``track_lag_128_delay_1000``
     - ``track_lag_128`` at 20 and 10 dB, and at 30 dB with 6-symbol packets and every header result 1,000 cycles
       after the header's last tone instead of 40. The header wait then ends about 220 samples after the start
       of symbol 2 instead of about 100, past the prefix of symbol 3. The same checks
   * - ``agc_dc_step_track``
     - A DC offset of 1,000 + 1,000j LSB ahead of the gain, AGC_CFG.DC_GAIN set, DET_CFG.DC_SHIFT 10, TRACK and
       packets 16 dB above the AGC target (N = 128, CP = 16, L = 32, 12 periods, 30 dB), so that a −16 dB step
       falls inside every short preamble. The same checks as ``track_lag_128``, and the gain must return to 0 dB
   * - ``coarse_guard_segments_16``
     - L = M\ :sub:`sp` = 16 (28 periods, N = 256, CP = 32, guard 64) with the settings for dispersive channels
       at 30 dB in AWGN, eight 3-symbol packets per receiver at four carriers, STATUS read every sample. Every
       packet that the model receives must be received, and every coarse word must lie within 2\ :sup:`14`/L +
       1,100 words, plus the spread of peaks two samples early or late, of the angle of the preamble's own
       lag-L products from a first peak between one period into the preamble and the block's trigger to a last
       peak up to Q periods before the preamble's end
   * - ``perf_loss_128_cp8_0db``
     - Sweep point (see Performance sweep): N = 128, CP = 8, AWGN, 0 dB, +36.6 kHz and +40 ppm
   * - ``perf_loss_512_cp32_cp4_30db``
     - Sweep point: N = 512, CP = 32, profile 2, 30 dB, −36.6 kHz and −40 ppm
   * - ``perf_loss_1024_cp256_30db``
     - Sweep point: N = 1,024, CP = 256, AWGN, 30 dB, −36.6 kHz and −40 ppm
   * - ``perf_loss_128_cp32_cp8_0db``
     - Sweep point: N = 128, CP = 32, profile 1, 0 dB, −36.6 kHz and −40 ppm
   * - ``perf_loss_256_cp64_cp4_30db``
     - Sweep point: N = 256, CP = 64, profile 2, 30 dB, +36.6 kHz and +40 ppm
   * - ``perf_dc_1024``
     - Sweep point with a DC offset of 400 − 240j LSB: N = 1,024, CP = 128, AWGN, 20 dB, 19,531 Hz and 21.345 ppm
   * - ``perf_dc_1024_30db``
     - The same at 30 dB and 29,297 Hz with 32.019 ppm, which moves the DC onto data tone −3
   * - ``perf_detect_128``, ``perf_detect_1024``
     - Detection points: 200 packets at N = 128, CP = 16 and 100 packets at N = 1,024, CP = 128
   * - ``perf_detect_128_l16``
     - Detection point at a short-preamble period of 16: 1,024 packets at N = 128, CP = 32, L = 16,
       DET_CFG.WINDOW 32
   * - ``perf_detect_128_l32``
     - Detection point at a short-preamble period of 32: 1,024 packets at N = 128, CP = 32, L = 32,
       SP_THRESHOLD 0x1800 (the interface's value for short spreads there), DET_CFG.WINDOW 32
   * - ``perf_false_alarm``
     - False-alarm point: QUANT_SHIFT 9, 250,000 noise samples per receiver
   * - ``dc_tone_256``, ``dc_tone_1024``
     - A DC offset of 1,600 − 960j LSB (0.9 times the signal's rms level) on two 6-symbol packets per receiver at
       30 dB in AWGN with CP = N/8 and the sweep's registers. The carrier moves the DC onto a data tone: 29,297 Hz
       puts it on tone −3 at N = 1,024, and at N = 256, where one tone spacing exceeds the carrier range,
       36.6 kHz puts it 0.94 spacings off, nearest tone −1. Every packet must be received, with the
       post-equalization SNR within 0.5 dB of the model and within 0.5 dB of the model with an ideal DC removal.
       The SNR on the struck tone is printed for the block, the model and the ideal DC removal
   * - ``dc_first_packet_soft_reset``
     - Three rounds on four receivers (N = 128 and 256, CP = N/8, guard 32, L = M\ :sub:`sp` = 32, 14 periods,
       DET_CFG.WINDOW 32, QUANT_SHIFT 6, AGC off), each started by CTRL.SOFT_RESET with ENABLE set, the first
       right after ``rst_n`` and the enable. Noise of 90 LSB rms per part and no DC offset, and a short-preamble
       period with 20 of its 32 chips +1, so that the preamble carries DC. One packet of two symbols at 24 dB
       arrives 150 to 270 samples after the soft reset, before the first trusted DC block, with a carrier within
       ±0.003 turns per sample, and its header result (ok, length 2) comes 1 to 40 cycles after its last header
       tone. 3,000 samples of noise follow. Every packet must close with its end record, and no other record may
       appear. The block's SNR against the model is not checked, because packets taken with the blocker's own
       estimate fall short of the model by an amount that was not traced (see the README's known issues)
   * - ``full_scale_clip_24``
     - Every receiver at N = 256, CP 32, guard 32, L = M\ :sub:`sp` = 32, 14 periods, AGC off, QUANT_SHIFT 6,
       two packets of two symbols at 24 dB with noise of 90 LSB rms per part, every packet sample multiplied by
       24 before the front end rounds and clips it to 16 bits. Carriers from 0.002 to 0.003 turns per sample in
       magnitude. Every packet and every symbol is scored against the model on the same samples with the restart
       of its coarse sum turned off, so that its coarse frequency comes from every product from the first peak to
       the last peak less Q, less the segments set aside (see the Fine timing document, section Coarse frequency).
       A packet more than 0.5 dB below that model fails
   * - ``eq_saturation``
     - Data symbols 20 times (26 dB) louder than the training field and turned by a common phase of 0.11 to
       −0.46 turns, which the pilots carry, so that the equalized tone is 20·X. The data values have one part of
       ±1.2 and one of ±0.25, or both of ±0.25, so that \|Z\| reaches 24.5 with one part beyond the output range
       and the other inside it. One receiver per N, 30 dB. Every part that the model saturates must sit at the
       same rail, and the parts inside the range must be within 0.5 dB of the model

Every run except ``reset_first_cycle`` and ``rst_n_mid_packet`` waits 16 cycles after ``rst_n`` before its first
APB access, so that only those runs test the first cycle.

The runs in ``dv/top_macros/runs.txt`` build the same harness with ``MGO_IHP_MACROS`` defined, so that the SRAM
wrapper instantiates the SG13G2 macro models of ``dv/sram`` instead of its behavioural array. They repeat
``e2e_quad``, ``multipath_quad``, ``detect_3db``, ``latency_1024`` and ``mode_change`` with the same seeds and
checks. A checker bound to every macro asserts that the macro is never enabled while its receiver listens.

Unit tests
----------

Each folder of ``dv/unit`` holds one testbench, run by ``make test-<name>``. A folder with a ``runs.txt`` is run
once per line, and a ``check.py`` checks the run's output files after the simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Content
   * - ``cfg``
     - Configuration unit: reset values, access types, byte strobes, table access while open and refused while
       not, commit timing and the write in the copy cycle, every field to the active configuration, interrupts,
       measurements, counters and the soft-reset handshake, and the register gate's edges
   * - ``detect``
     - Detector in seven runs (preambles at lags of 16, 48 and 64, noise only, the reset configuration, a weak
       input and QUANT_SHIFT 0), with the triggers against the detector equations and 2,000 metric vectors at
       and next to the trigger and re-arm boundaries
   * - ``ingress``
     - DC removal at 17 bits, power windows and their limit, AGC steps with slow front ends, the gain restore, a
       soft reset while a step settles, clipping and a reset in traffic, against a model of the equations
   * - ``derot``
     - Coarse, fine and tracking terms loaded around the sample strobe, a restart, and the output at both scales
       against a double-precision model
   * - ``finetime``
     - Fine timing over ten cases: window timing at N = 128 and 1,024, fine frequency, scale, taps, L = 128, the
       guard, NOT_CONFIRMED, NO_LTS and a preemption candidate, against double-precision models of the coarse
       and fine estimates and the channel geometry
   * - ``finetime_corr``
     - The fine-timing correlator in C++ against a bit-exact model of the unit document's arithmetic (reduction,
       correlations, energies, threshold products and level codes) for eleven packets of changing level, tap
       count, threshold and period, candidate taps and results exactly on the thresholds
   * - ``fft``
     - Transforms at every size against NumPy (``check.py``), cycles per transform, overruns and resets
   * - ``chanest``
     - Channel estimator against a model: least-squares estimate, smoothing, noise at both scales, MMSE gain and
       reliability, with directed and random packets and resets in mid-pass
   * - ``pilot``
     - Pilot estimator and both loops against a double-precision model, the slope accuracy at N = 1,024, slips,
       inserts and a long packet
   * - ``eq``
     - Equalizer at N = 128 and 1,024 against a double-precision model with pilot, credit and abort models
   * - ``egress``
     - Records in reservation order, credits, abort records behind older end records and random backpressure
   * - ``seq``
     - Sequencer scenarios: start sequence, abort causes and the abort bound, coarse loads, header results and
       the candidates and takes in TRACK while a packet waits for its result, and random packet paths
   * - ``listen_power``
     - The whole block in listen over 10\ :sup:`6` noise samples per receiver: share of flop bits enabled and
       SRAM enables, at two noise levels
   * - ``fifo``, ``sram``, ``clock_gate``, ``reset_sync``
     - FIFO against a reference queue, the SRAM wrapper against an array model, the clock gate, and the reset
       synchronizer's release after ``rst_n`` and after a request, and in scan mode its outputs following
       ``rst_n`` at once while random requests assert nothing

Running the tests
-----------------

You run every top-level test with ``make test-top``. The runner builds the harness once into ``build/test/top``
and starts each line of ``runs.txt`` from a random initial state (``+verilator+rand+reset+2`` with the runner's
seed). To repeat one run by hand, start the built simulator with the same plusargs, for example
``build/test/top/obj/sim +verilator+rand+reset+2 +verilator+seed+20261220 +test=latency_1024 +seed=12``.
``+dump`` writes one CSV file per packet with the sent, block and model value and the reliability of every data
tone, which helps to tell a channel-estimate error (the same error on a tone in every symbol) from a per-symbol
one.

To check the fine-timing correlator of every receiver bit for bit in a top-level run, build the harness with
``MGO_VERILATOR_ARGS="-f dv/top/ft_trace.f"``, which binds ``tb_ft_probe`` into every ``mgo_finetime_corr`` and
``tb_ft_event_probe`` into every ``mgo_finetime``, and start the run with ``+ft_trace=<prefix>``. Each probe writes
the samples, tables, results and search events of its instance to a file named after the prefix and the instance,
with the raw sample strobes and the detector's period flags as the unit receives them. The probes run on the
unit's clock, so nothing is written while the receiver listens. ``dv/top/ft_corr_check.py <prefix>`` then
recomputes every LTS and short-preamble result from the samples that entered the correlator, with the scale,
reduction, correlation, window energy, threshold, span sum, level and tests of the Fine timing document, and fails
on any result that differs from the block's.

``dv/top/ft_search_check.py <prefix>`` replays the search of every detection from the same samples and the
detector flags, by the rules of the Fine timing document for TRACK with spans: confirmation, later peaks, the
chain's close, the largest eligible span, its replacement, the leading edge and the window. You give it the
registers of the run (for example ``--lag 32 --n 512 --det-window 64 --search-timeout 1024 --confirm-periods 4
--edge-fraction 128 --depth 32 --advance 4`` for ``span_rms16_512``). It fails on a detection whose peaks or window
differ from the block's, and on one that it cannot replay: a result that a gain step keeps from its test, a
detection that is not confirmed, or one without a window. With ``--verbose`` it prints every kept and replaced
span. It does not apply the refusal of a later peak without a periodic detector result near it, so where that rule
acts it reports other peaks than the block's, as in 4 of the 64 detections of ``span_rms16_512``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Run
     - Target
     - Measured with the runs of ``make test-top`` (runner seed 20261220)
   * - ``e2e_quad``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (11 packets)
   * - ``multipath_quad``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (9 packets)
   * - ``drift_slip``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (2 packets)
   * - ``agc_levels``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (8 packets)
   * - ``detect_3db``
     - At least 99 % detected with a correctly placed window
     - Pass, 200 of 200 (100 %)
   * - ``mode_change``
     - Loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB (9 packets)
   * - ``noise_only``
     - At most one false alarm in 10^6 samples
     - Pass, no false alarm in 10^6 samples
   * - ``latency_1024``
     - At most 8,000 cycles
     - Pass, 6,542 cycles
   * - ``reset_first_cycle``
     - Checks as listed
     - Pass, largest loss 0.00 dB (4 packets)
   * - ``soft_reset_traffic``
     - Checks as listed
     - Pass, SOFT_RESET last read as set 26 cycles after the write, largest loss 0.00 dB (7 packets)
   * - ``host_abort_and_header``
     - Causes as listed, loss within 0.5 dB of the model
     - Pass, largest loss 0.00 dB
   * - ``false_alarm_then_packet``
     - One NOT_CONFIRMED, NO_LTS or PREEMPTED record, both packets received within 0.5 dB of the model
     - Pass. NOT_CONFIRMED at N = 128, 512 and 1,024 and NO_LTS at N = 256, largest loss 0.02 dB (8 packets)
   * - ``weak_after_strong``
     - Weak packet received, gain restored
     - Pass, both weak packets at the model's SNR (4.48 and 4.41 dB)
   * - ``abort_while_older_finishes``
     - Older packet first, then one NOT_CONFIRMED record
     - Pass, the detection closed 280 samples after the trigger estimate (16 scale samples and four periods
       make 272), 3,643 cycles before the older packet's last tone
   * - ``coarse_edge``, ``drift_slip_1024``, ``mode_change_isolation``, ``saturation``, ``soft_reset_isolation``,
       ``rst_n_mid_packet``
     - Checks as listed, loss within 0.5 dB of the model
     - Pass, largest loss 0.01 dB
   * - ``scan_reset``
     - No receiver reset asserted by a soft reset in scan mode, every receiver reset following ``rst_n`` at once
     - Pass. The functional soft reset asserted the core reset of receiver 0 once, and the four soft resets in
       scan mode asserted none of the eight receiver resets
   * - ``output_rate``, ``output_stall``
     - Every packet ends normally at the sink of the interface specification
     - Pass
   * - ``abort_records``, ``abort_records_stalled``
     - Causes and records as listed
     - Pass, largest loss 0.05 dB
   * - ``late_header_lost``
     - HEADER_TIMEOUT after B's LTS2 window, B and C received
     - Pass, A's record 34 cycles after the last sample of B's LTS2 window was accepted
   * - ``late_header_end``, ``late_header_preempted``
     - END or PREEMPTED with 2 symbols, B received
     - Pass, B taken during the capture of A's window 3 in both
   * - ``late_header_overrun``
     - HEADER_TIMEOUT at window 4, B received
     - Pass, A's record 34 cycles after the first sample of its window 4 was accepted
   * - ``header_race_end_4`` to ``header_race_preempted_16_after_48``
     - A ends with END or PREEMPTED, B received
     - Pass on all eight. The sequencer took B at its trigger (STATUS.STATE ACQUIRE), and A's result reached it
       3 or 4 cycles later, or 383 cycles later in the two ``_after_48`` runs
   * - ``false_alarm_128`` to ``false_alarm_1024``, ``window_position``, ``leading_edge_128``,
       ``leading_edge_1024``, ``lag_32_128``
     - Loss within 0.5 dB, frequency within 0.02·fs/N, window in the ISI-free part of the CP
     - Pass, every window start equal to the model's, largest loss 0.00 dB
   * - ``fine_freq_128`` to ``fine_freq_1024``
     - Mean square error at most twice the lower bound, every packet received
     - Pass, 200 of 200 packets per run, 1.08, 1.19, 0.93 and 1.11 times the bound at N = 128, 256, 512 and
       1,024
   * - ``multipath_cp4_0db``, ``multipath_cp4_20db``
     - Every packet the model receives received within 0.5 dB
     - Pass, largest loss 0.01 dB. At 0 dB the model misses 2 of the 12 planned packets (both at N = 1,024),
       and the block receives every packet the model receives

Performance sweep
-----------------

The performance targets are measured by three parametrized runs of the top-level harness. One simulation is one
point of the sweep, with all four receivers at once. ``make test`` runs the nine points of ``runs.txt`` whose
names begin with ``perf_``. ``make perf`` runs the full sweep outside CI, one simulation per point and
``MGO_TEST_JOBS`` points at a time (every core by default), and prints one table: the worst point per FFT size and
channel, the detection rate per size with its one-sided 95 % lower confidence bound (Clopper-Pearson), and the
false alarms. It exits non-zero when any point fails. The full sweep takes about an hour with three points at a
time.

The registers are those of Register settings, with three differences. AGC_CFG keeps its reset value in the fields
that Register settings does not name (DC_GAIN set), and every sweep run reads it back after reset and compares it
with the register map. FT_TIMING follows the window-placement rule of the interface specification for each CP:
TIMING_ADVANCE is 4 and HISTORY_DEPTH is CP − 5 up to 16, so that D + TIMING_ADVANCE is 7 at CP = 8, 15 at CP = 16
and 20 from CP = 32 on (``+depth`` and ``+advance`` override them). The rule counts whole samples from the sample
that holds the first path, which lies up to one sample before the path itself, so the sum is kept one sample inside
the CP. With a sum of 16 at CP = 16, 10 of 1,024 windows started 16.1 to 16.6 samples before the first path. The
loop gains are 64, and receivers 0 to 3 use no smoothing, three taps, five taps and no smoothing. The output is
stalled at random (ready with probability 0.8, stalls of up to 6 cycles).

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
       least 20 packets scored and a loss of at most 0.5 dB. A point with a DC offset must also be within 0.5 dB
       of the model with an ideal DC removal
   * - ``perf_detect``
     - One-symbol packets with H = 1 at 3 dB in AWGN, each at its own carrier offset drawn from a stratified
       spread over ±36.6 kHz with the matching sampling offset. A packet counts when an end record is matched to
       it and its first data window (closing-record beat 5) starts in the ISI-free part of the cyclic prefix, from
       CP samples before to exactly at the first sample of data symbol 0 after the channel's timing. At least
       99 % must count. The run prints the rate with its one-sided 95 % lower bound. ``+lag`` sets the
       short-preamble period L (64 by default) and ``+det_window`` sets DET_CFG.WINDOW (64 by default)
   * - ``perf_false_alarm``
     - Noise only, with QUANT_SHIFT set to ``+qs`` on every receiver and levels of 2^qs·{1, 2^(1/3), 2^(2/3), 2}
       LSB rms per part on receivers 0 to 3, which spans the input range that the register map gives for that
       setting. A false alarm is a trigger (the larger of COUNT_TRIGGER and the closing records). At most one
       per 10^6 samples is allowed

Each stream starts with 1,500 samples of noise, so that the first packet finds a trusted block of the packet DC
estimate. With a DC offset above 8·2^QUANT_SHIFT the first block after enable holds loud samples while the
detector's blocker settles from zero, and the first trusted block ends 1,024 + L + W + K + 1 samples after enable.
Each stream ends with the gap after its last packet and two more symbols of noise, so that a window placed late on
the last packet (up to 650 samples at 0 dB on profile 2 at N = 1,024, where the model places it alike) is still
captured while the input runs. With 600 samples after the last packet that window closed with INPUT_STALL.

The multipath profiles of the sweep have an RMS delay spread of exactly CP/8 (profile 1) and CP/4 (profile 2).
Their taps reach CP samples, and the decay constant is chosen so that the profile cut at CP has the stated spread.
The other runs cut the taps 8 samples short of the CP, which lowers the spread.

Every point also prints its loss against the same model with an ideal DC removal (the known DC subtracted and no
packet DC estimate), which shows what the DC handling itself costs.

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
     - Every N, each with CP = N/8 and N/4, four runs of 256 packets per size and CP. ``make perf`` prints the
       rate per size and CP and per size, each with its one-sided 95 % lower bound, and fails a size below 99 %
       or with fewer than 1,000 packets
   * - False alarms
     - QUANT_SHIFT of 0 to 13, 256,000 samples per receiver and setting, 14,336,000 samples in all, with the
       detector registers of the detection runs. Settings of 14 and 15 are left out, because their input levels of
       16,384 LSB rms and more clip the 16-bit input. ``make perf`` prints the rate with its one-sided 95 % upper
       bound and fails with fewer than 10^7 samples

Sweep results
~~~~~~~~~~~~~

The table below is the output of one ``make perf`` run on the committed RTL, every point scored against the model
with the block's own DC handling.

.. list-table:: Implementation loss, worst point per FFT size and channel (``make perf``)
   :header-rows: 1
   :widths: 8 10 8 8 8 12 8 8 12 10

   * - N
     - Channel
     - Points
     - Pass
     - Ended by a check
     - Worst loss (dB)
     - CP
     - SNR (dB)
     - Carrier (Hz)
     - Packets scored
   * - 128
     - AWGN
     - 63
     - 59
     - 0
     - 1.51
     - 8
     - 30
     - −36,600
     - 24
   * - 128
     - CP/8
     - 63
     - 52
     - 7
     - 2.48
     - 8
     - 15
     - −36,600
     - 24
   * - 128
     - CP/4
     - 63
     - 30
     - 19
     - 4.84
     - 16
     - 30
     - 0
     - 24
   * - 256
     - AWGN
     - 84
     - 77
     - 0
     - 4.12
     - 32
     - 30
     - +36,600
     - 24
   * - 256
     - CP/8
     - 84
     - 74
     - 0
     - 1.35
     - 64
     - 15
     - +36,600
     - 24
   * - 256
     - CP/4
     - 84
     - 49
     - 3
     - 14.30
     - 16
     - 25
     - −36,600
     - 24
   * - 512
     - AWGN
     - 105
     - 97
     - 0
     - 2.15
     - 64
     - 30
     - −36,600
     - 24
   * - 512
     - CP/8
     - 105
     - 79
     - 0
     - 2.65
     - 8
     - 25
     - −36,600
     - 24
   * - 512
     - CP/4
     - 105
     - 52
     - 3
     - 15.77
     - 128
     - 25
     - +36,600
     - 1
   * - 1,024
     - AWGN
     - 126
     - 126
     - 0
     - 0.47
     - 32
     - 30
     - −36,600
     - 24
   * - 1,024
     - CP/8
     - 126
     - 86
     - 2
     - 2.08
     - 256
     - 20
     - 0
     - 10
   * - 1,024
     - CP/4
     - 126
     - 58
     - 7
     - 5.63
     - 32
     - 30
     - 0
     - 22
   * - 128 to 1,024
     - DC
     - 132
     - 125
     - 0
     - 2.42 (N = 512)
     - 64
     - 30
     - −36,600
     - 24

Of the 310 points that fail, 202 score fewer than 20 packets because the block, and in most of them the model as
well, misses packets in multipath. 40 multipath points end with a closing record of cause OVERRUN in acquisition
and one with INPUT_STALL. 63 loss and DC points exceed 0.5 dB, and the four detection points at N = 128, CP = 16
miss 99 %. In the one AWGN
point examined tone by tone (N = 256, CP = 32, 30 dB, +36.6 kHz), 96 % of the block's error sits on tone −1, the
data tone nearest to minus the carrier offset, where the ingress filter leaves its residual DC.

.. list-table:: Detection and false alarms (``make perf``)
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Measured (one-sided 95 % lower bound)
     - Target
   * - Detection, N = 128, CP = 16
     - 995 of 1,024 (97.17 %), 96.16 %
     - At least 99 %
   * - Detection, N = 128, CP = 32
     - 1,023 of 1,024 (99.90 %), 99.54 %
     - At least 99 %
   * - Detection, N = 1,024, CP = 128
     - 1,022 of 1,024 (99.80 %), 99.39 %
     - At least 99 %
   * - Detection, N = 1,024, CP = 256
     - 1,023 of 1,024 (99.90 %), 99.54 %
     - At least 99 %
   * - False alarms, QUANT_SHIFT 0 to 13
     - 0 in 14,336,000 samples
     - At most 1 per 10^6 samples

Coverage
--------

``make coverage`` rebuilds every test of ``make test`` with Verilator coverage and runs each of its runs with the
same seeds: the unit tests with line, branch and toggle coverage, and the top-level tests (``dv/top``,
``dv/top_macros`` and the listen-power test, which holds the whole quad) with line and branch coverage.
``dv/coverage.py`` merges the data files of all runs with ``verilator_coverage``, adds each point up over its
instances and builds, and prints the figures per unit of ``rtl/`` and per file. The checkers of ``rtl/chk`` and the
testbench files are left out, and nothing else is excluded. A source line counts as reached when a line or branch
point of Verilator that spans it was hit. A branch is one arm of an ``if``, ``case`` or ``?:``, including the
implicit ``else`` of an ``if`` without one. The target is 90 % of the lines and 90 % of the branches of every unit.
The points that no run reached are written to ``build/coverage/merged/uncovered.txt``, and the functional bins of
the top-level runs (below) are printed after the figures, each with the runs that hit it. ``make coverage`` is not
part of ``make test`` and runs outside CI. It fails when a run fails, a run writes no coverage data or a unit misses
the target.

You can narrow a measurement on the command line. ``COVERAGE_TESTS`` names the test directories that are built and
run, ``COVERAGE_RUNS`` the runs whose data is merged, and ``COVERAGE_UNITS`` the units that are printed and held to
the target. Left empty, each takes everything. A narrowed report also fails when a named run was not run or a named
unit has no points. For example, the detector with its unit runs and every top-level run is measured with:

.. code-block:: sh

   make coverage COVERAGE_TESTS="detect top" COVERAGE_UNITS=detect COVERAGE_BUILD=build/coverage_detect

You run it with ``make coverage``. The measurement below was taken on the RTL of ``9e7c20e`` with
MGO_BUILD_JOBS=8 and MGO_TEST_JOBS=8 on 8 otherwise idle cores and took 576 s. Runs built with coverage take about
twice as long as in ``make test``, so the target raises the runner's wall-clock limit to 2,400 s unless
MGO_TEST_TIMEOUT is set. Every run passed except those listed in ``dv/known_fail.txt``, which failed as they do in
``make test``. Verilator gives a package function points only in a build that never calls it, so packages are
printed apart and not held to the target.

.. list-table:: Line and branch coverage per unit (``make coverage``)
   :header-rows: 1
   :widths: 16 20 20 24 20

   * - Unit
     - Lines
     - Branches
     - Toggles (unit runs)
     - Target
   * - Configuration
     - 98.3 % (235/239)
     - 100.0 % (76/76)
     - 81.8 % of 2,002
     - Met
   * - Sequencer
     - 98.9 % (347/351)
     - 100.0 % (128/128)
     - 73.4 % of 2,952
     - Met
   * - Ingress
     - 97.5 % (199/204)
     - 98.6 % (71/72)
     - 84.7 % of 1,880
     - Met
   * - Detector
     - 98.0 % (483/493)
     - 97.6 % (203/208)
     - 95.8 % of 8,702
     - Met
   * - Derotator
     - 96.8 % (183/189)
     - 98.7 % (75/76)
     - 89.0 % of 2,394
     - Met
   * - Fine timing
     - 98.2 % (2,219/2,259)
     - 97.7 % (797/816)
     - 92.7 % of 24,956
     - Met
   * - FFT
     - 98.2 % (765/779)
     - 96.2 % (202/210)
     - 95.5 % of 9,120
     - Met
   * - Channel estimator
     - 99.1 % (535/540)
     - 99.4 % (157/158)
     - 93.9 % of 4,310
     - Met
   * - Pilot tracking
     - 99.1 % (421/425)
     - 96.6 % (143/148)
     - 96.4 % of 8,112
     - Met
   * - Equalizer
     - 98.8 % (579/586)
     - 98.2 % (112/114)
     - 86.1 % of 13,330
     - Met
   * - Egress
     - 100.0 % (133/133)
     - 100.0 % (34/34)
     - 86.7 % of 2,420
     - Met
   * - FIFO, SRAM wrapper, clock gate, reset synchronizer
     - 100.0 % (50/50)
     - 100.0 % (30/30)
     - 100.0 % of 1,358
     - Met
   * - Top level (``mgo_ofdmrx``)
     - 100.0 % (9/9)
     - 100.0 % (2/2)
     - None
     - Met

Every unit meets the target. Toggle coverage has no target and is printed for the unit runs only. The detector
was measured on its own before, when it missed the branch target by one branch, as the next section describes.

Detector with the packet DC estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector gained the packet DC estimate (``mgo_detect_dc.sv``) after an earlier full measurement, in which it
missed the branch target by one branch. It was then measured first with the runs of ``dv/unit/detect`` alone and then together with every run of
``dv/top``, each with MGO_BUILD_JOBS=2 and MGO_TEST_JOBS=2. Before the three unit runs of the next section were
added, the unit runs reached 133 of 156 branches (85.3 %).

.. list-table:: Detector coverage with the packet DC estimate
   :header-rows: 1
   :widths: 22 17 17 17 27

   * - Runs
     - Lines
     - Branches
     - Toggles
     - Measured with
   * - ``dv/unit/detect``
     - 98.5 % (389/395)
     - 98.1 % (153/156)
     - 96.8 % of 7,802
     - ``make coverage COVERAGE_TESTS=detect COVERAGE_UNITS=detect``
   * - ``dv/unit/detect`` and ``dv/top``
     - 98.5 % (389/395)
     - 98.1 % (153/156)
     - 96.8 % of 7,802 (unit runs)
     - ``make coverage COVERAGE_TESTS="detect top" COVERAGE_UNITS=detect``

Both meet the target. Per file, the unit runs reach every line and branch of ``mgo_detect_dc.sv``,
``mgo_detect_delay.sv`` and ``mgo_detect_metric.sv``, 184 of 190 lines and 72 of 74 branches of ``mgo_detect.sv``,
and 25 of 26 branches of ``mgo_detect_coarse.sv``. The top-level runs reach no point of the detector that the unit
runs miss. The unit measurement took 236 s and the one with ``dv/top`` 1,640 s. In the latter, 61 top-level runs
passed and the 8 runs listed in ``dv/known_fail.txt`` failed with the reasons given there. The points left are
listed in the next section.

Points not reached
~~~~~~~~~~~~~~~~~~

The list below was made from the earlier full measurement, and its line numbers are of that RTL. In the
measurement above 99 lines and 42 branches were not reached; ``make coverage`` writes them to
``build/coverage/merged/uncovered.txt``, and they were not sorted into this list again. Verilator 5.052 does not
count an ``if`` arm whose body is a
``return`` inside a function: ``magnitude()`` of ``mgo_fft_capture.sv`` ran 7.0 million times, its ``else`` arm
3.5 million times and its ``if`` arm, which must have taken the rest, zero times. Arms of that form are therefore
listed as not measured, and whether a run reaches them is not known from these figures. The detector's entries
are from its own measurement (above).

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Lines and branches
     - Reason
   * - Arms that end in ``return`` inside a function: ``mgo_chanest_smooth.sv`` 289–292, ``mgo_derot_cordic.sv``
       156–159, ``mgo_eq_cmul.sv`` 119–122, ``mgo_eq_scale.sv`` 239–242,
       ``mgo_fft_bfly.sv`` 110–113, ``mgo_fft_capture.sv`` 96–97, ``mgo_fft_engine.sv`` 136–139 and 364–365,
       ``mgo_finetime.sv`` 160–163, ``mgo_finetime_corr.sv`` 125–128 and 141–144, ``mgo_finetime_taprot.sv``
       50–53, ``mgo_ingress.sv`` 134–137
     - Not measured (see above). Most are the saturation arms of rounding functions and the clamps of a tap
       count outside 8 to 64
   * - ``mgo_detect.sv`` 162–163 and 237–240
     - Not measured (see above), and they cannot be reached. Lines 162–163 limit the DC estimate of the
       detector's filter to 32,767. Every filter step moves the estimate towards the sample by a fraction rounded
       towards minus infinity, so the estimate never passes the largest input. Lines 237–240 limit a quantized
       part to ±7, which the shift rule prevents, because the shift is at least the smallest at which both parts
       fit
   * - Constant functions: ``mgo_derot_cordic.sv`` 41–42, ``mgo_pilot_cordic.sv`` 26–27, ``mgo_finetime_freq.sv``
       100–106, ``mgo_detect_coarse.sv`` 53
     - Evaluated at elaboration for constant tables, never at run time
   * - ``default`` arms: ``mgo_cfg.sv`` 283 and 505, ``mgo_eq_phasor.sv`` 267–269, ``mgo_fft_bufmgr.sv`` 181,
       ``mgo_fft_engine.sv`` 208, ``mgo_finetime_angle.sv`` 105, ``mgo_ingress_agc.sv`` 196, ``mgo_pilot.sv``
       377, ``mgo_pilot_loop.sv`` 158, ``mgo_recip_seed.sv`` 74, ``mgo_seq.sv`` 447 and 466
     - Cannot be reached. Each case lists every value its selector takes: the constant tables have an entry for
       every index, and the state registers are reset and only loaded with listed states
   * - Clamps of values outside the configuration rules: ``mgo_finetime.sv`` 195–196 (L outside 16 to 128)
     - Reached only by settings outside the configuration rules of the interface specification, which no run
       programs
   * - Saturating counter: ``mgo_finetime.sv`` 246
     - Reached only after 2\ :sup:`n` − 1 counts without a reset of the counter (a search longer than any
       packet), which no run holds
   * - Wait arms: ``mgo_pilot.sv`` 368 and ``mgo_pilot_loop.sv`` 125, 132, 137 and 148
     - A state that waits for the shared CORDIC or multiplier. In every run the resource was free when the state
       was entered. Whether it can be busy there was not analysed
   * - ``mgo_fft_bufmgr.sv`` 146
     - A capture signal that names the other buffer while this one captures. Only one buffer captures at a
       time, and no run reached it
   * - ``mgo_eq_cmul.sv`` 115
     - Cannot be reached. The ``else`` of ``if (Shift > 0)`` in the rounding function, which only the instance
       with a positive Shift uses
   * - ``mgo_fft_bufmgr.sv`` 90, 91 and 224
     - Both buffers waiting, or both queued, in the same cycle, and a capture that ends while the other buffer
       is in flight. Reachable with a short CP and a slow sink; no run reaches them
   * - ``mgo_finetime_freq.sv`` 742–743
     - Noise above 2\ :sup:`32` − 1 LSB², which needs an input near full scale with a very low SNR; no run
       reaches it
   * - ``mgo_seq.sv`` 414–415 and 440–441
     - A soft reset requested in LISTEN and in ABORT. ``abort_places`` requests one in LISTEN since after
       this measurement; no run requests one in ABORT, which lasts only until the closing records are queued

Functional coverage
~~~~~~~~~~~~~~~~~~~

The top-level harness counts the modes and corner cases below in every run of ``dv/top`` and ``dv/top_macros``.
Two probes that only observe, ``tb_cov_seq_probe`` bound into every sequencer and ``tb_cov_core_probe`` bound into
every receiver core, report events through DPI to the counters of ``dv/top/coverage.h``. The harness itself
counts output stalls, gain steps and ``rst_n``. Events before the first reset are ignored, as the harness does for
assertions. Each run writes its counts to ``functional_coverage.txt`` in its run folder, and ``make coverage``
adds them up and prints every bin with its count.

.. list-table:: Bins
   :header-rows: 1
   :widths: 30 70

   * - Bin
     - Counted when
   * - End record, N × CP class
     - An end record is requested, by the FFT size and the CP class (8, between 8 and N/4, N/4)
   * - Abort cause × place
     - An abort record is requested, by its cause and where the packet was: the front in ACQUIRE, TRAIN or
       TRACK, waiting behind the front for its header result, or in the back end after the front. Only the
       22 pairs that the interface specification allows are bins, and any other pair is counted apart
   * - Slip and insert
     - Pilot tracking moves a window later (slip) or earlier (insert)
   * - Output stall
     - ``m_axis_tvalid`` high and ``m_axis_tready`` low, during a tone or during a closing record
   * - Gain step up, down
     - A gain step is accepted, by its sign
   * - Saturated input
     - The ingress counts a saturated sample
   * - Header result
     - A result is accepted before the last header symbol was equalized (early) or after it (late, the
       equalizer waits), a result is accepted for a packet waiting behind a newer one, a result finds no packet
       that waits for it (discarded), or a packet closes with HEADER_TIMEOUT (lost)
   * - Preemption
     - A preemption candidate confirms or fails
   * - Mode change
     - A commit is applied on one receiver while another has a packet at the front, and such a commit changes
       N or CP
   * - Resets in mid-packet
     - A soft reset is requested with a packet open, or ``rst_n`` is asserted while a receiver has a packet at
       the front

Every run of ``make test-top`` and ``make test-top_macros`` counts these bins. The counts of the measurement above
are in the table below, with the runs that fill each bin: 53 of the 55 bins are hit, and the two empty ones are
the one that cannot be reached and the one that must stay empty.

.. list-table:: Functional bins (``make coverage``)
   :header-rows: 1
   :widths: 46 12 42

   * - Bin
     - Count
     - Runs or reason
   * - End record, N = 128, CP = 8
     - 34
     - ``cp_minimum``, ``output_rate``, ``output_stall``, ``perf_loss_128_cp8_0db`` and 1 more
   * - End record, N = 128, 8 < CP < N/4
     - 561
     - ``abort_places``, ``abort_sweep_last_symbol_128``, ``acq_false_crossing_128``, ``agc_dc_step_track`` and 13 more
   * - End record, N = 128, CP = N/4
     - 2650
     - ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes``, ``acq_overrun_128_0db`` and 47 more
   * - End record, N = 256, CP = 8
     - 4
     - ``cp_minimum``, ``output_rate``, ``output_stall``
   * - End record, N = 256, 8 < CP < N/4
     - 291
     - ``abort_places``, ``agc_levels``, ``coarse_guard_segments_16``, ``coarse_sp_taps_above_lag`` and 15 more
   * - End record, N = 256, CP = N/4
     - 208
     - ``abort_places``, ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes`` and 25 more
   * - End record, N = 512, CP = 8
     - 4
     - ``cp_minimum``, ``output_rate``, ``output_stall``
   * - End record, N = 512, 8 < CP < N/4
     - 377
     - ``abort_places``, ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes`` and 30 more
   * - End record, N = 512, CP = N/4
     - 14
     - ``false_alarm_512``, ``false_alarm_then_packet``, ``mode_change_isolation``, ``span_no_lts_bound``
   * - End record, N = 1024, CP = 8
     - 4
     - ``cp_minimum``, ``output_rate``, ``output_stall``
   * - End record, N = 1024, 8 < CP < N/4
     - 464
     - ``abort_records``, ``abort_records_stalled``, ``agc_levels``, ``coarse_edge`` and 31 more
   * - End record, N = 1024, CP = N/4
     - 55
     - ``abort_while_older_finishes``, ``acq_cp4_1024_0db``, ``acq_cp4_1024_20db``, ``coarse_edge`` and 7 more
   * - Abort NOT_CONFIRMED in ACQUIRE
     - 63
     - ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes``, ``acq_cp4_1024_0db`` and 13 more
   * - Abort NO_LTS in ACQUIRE
     - 33
     - ``abort_records``, ``abort_records_stalled``, ``acq_cp4_1024_0db``, ``false_alarm_then_packet`` and 4 more
   * - Abort PREEMPTED in ACQUIRE
     - 1
     - ``preempted_acquire``
   * - Abort PREEMPTED in TRAIN
     - 2
     - ``abort_records``, ``abort_records_stalled``
   * - Abort PREEMPTED in TRACK
     - 4
     - ``header_race_preempted_16``, ``header_race_preempted_16_after_48``, ``header_race_preempted_4``, ``header_race_preempted_5``
   * - Abort PREEMPTED in waiting behind the front
     - 3
     - ``abort_records``, ``abort_records_stalled``, ``late_header_preempted``
   * - Abort HEADER_ERROR in TRACK
     - 3
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``
   * - Abort HEADER_ERROR in waiting behind the front
     - 1
     - ``waiting_header_error``
   * - Abort HEADER_TIMEOUT in TRACK
     - 6
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``, ``late_header_overrun``
   * - Abort HEADER_TIMEOUT in waiting behind the front
     - 1
     - ``late_header_lost``
   * - Abort BAD_LENGTH in TRACK
     - 8
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``
   * - Abort BAD_LENGTH in waiting behind the front
     - 1
     - ``waiting_bad_length``
   * - Abort OVERRUN in ACQUIRE
     - 0
     - Cannot be reached (see below)
   * - Abort OVERRUN in TRAIN
     - 2
     - ``overrun_train``
   * - Abort OVERRUN in TRACK
     - 2
     - ``abort_records``, ``abort_records_stalled``
   * - Abort INPUT_STALL in ACQUIRE
     - 2
     - ``abort_records``, ``abort_records_stalled``
   * - Abort INPUT_STALL in TRAIN
     - 1
     - ``abort_places``
   * - Abort INPUT_STALL in TRACK
     - 2
     - ``abort_records``, ``abort_records_stalled``
   * - Abort HOST_ABORT in ACQUIRE
     - 3
     - ``abort_records``, ``abort_records_stalled``, ``waiting_host_abort``
   * - Abort HOST_ABORT in TRAIN
     - 1
     - ``abort_places``
   * - Abort HOST_ABORT in TRACK
     - 7
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``, ``soft_reset_isolation`` and 1 more
   * - Abort HOST_ABORT in waiting behind the front
     - 1
     - ``waiting_host_abort``
   * - Abort HOST_ABORT in back end after the front
     - 53
     - ``abort_places``, ``abort_sweep_last_symbol_128``
   * - Abort outside the specified causes and places
     - 0
     - Must stay empty: a pair that the interface specification does not allow
   * - Window adjust late (slip)
     - 12
     - ``acq_cp4_1024_0db``, ``drift_slip``, ``drift_slip_1024``, ``perf_loss_256_cp64_cp4_30db``
   * - Window adjust early (insert)
     - 14
     - ``acq_cp4_1024_0db``, ``drift_slip``, ``drift_slip_1024``, ``perf_loss_128_cp8_0db`` and 1 more
   * - Output stall during a tone
     - 2711929
     - ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes``, ``acq_cp4_1024_0db`` and 93 more
   * - Output stall during a closing record
     - 186868
     - ``abort_places``, ``abort_records``, ``abort_records_stalled``, ``abort_while_older_finishes`` and 93 more
   * - Gain step up
     - 90
     - ``agc_dc_step_track``, ``agc_held_wait``, ``agc_levels``, ``agc_step_in_preamble`` and 5 more
   * - Gain step down
     - 93
     - ``agc_dc_step_track``, ``agc_held_wait``, ``agc_levels``, ``agc_step_in_preamble`` and 5 more
   * - Saturated input sample
     - 12801
     - ``coarse_clipped``, ``coarse_overflow``, ``full_scale_input``, ``saturation`` and 1 more
   * - Header result early (before the last header symbol)
     - 2
     - ``abort_places``
   * - Header result late (equalizer waiting)
     - 4416
     - ``abort_places``, ``abort_records``, ``abort_records_stalled``, ``abort_sweep_last_symbol_128`` and 102 more
   * - Header result of a packet waiting behind a newer one
     - 335
     - ``abort_records``, ``abort_records_stalled``, ``agc_held_wait``, ``fine_freq_1024`` and 7 more
   * - Header result lost (HEADER_TIMEOUT)
     - 7
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``, ``late_header_lost`` and 1 more
   * - Header result discarded (no packet waits for it)
     - 6
     - ``abort_records``, ``abort_records_stalled``, ``host_abort_and_header``, ``late_header_lost`` and 1 more
   * - Preemption confirmed
     - 356
     - ``abort_records``, ``abort_records_stalled``, ``agc_held_wait``, ``fine_freq_1024`` and 18 more
   * - Preemption failed
     - 22
     - ``false_alarm_1024``, ``false_alarm_128``, ``false_alarm_256``, ``false_alarm_512`` and 7 more
   * - Commit on one receiver while another has a packet at the front
     - 11
     - ``abort_records``, ``abort_records_stalled``, ``late_header_end``, ``late_header_lost`` and 5 more
   * - Commit changing N or CP while another receiver has a packet at the front
     - 3
     - ``mode_change``, ``mode_change_isolation``, ``mode_change_macros``
   * - Soft reset with a packet open
     - 2
     - ``soft_reset_isolation``, ``soft_reset_traffic``
   * - Soft reset with no packet open
     - 6
     - ``abort_places``, ``scan_reset``
   * - Rst_n with a packet at the front of a receiver
     - 2
     - ``reset_first_cycle``, ``rst_n_mid_packet``

OVERRUN cannot close a packet in ACQUIRE. The FFT reports an overrun of the packet's own capture at the earliest
in the cycle after the LTS1 decision (no buffer free for the circular capture, or a capture that started after
the LTS1 window), and the same decision moves the sequencer from ACQUIRE to TRAIN, so the packet closes in TRAIN.
Overruns of an older packet's capture are not counted before the new packet's circular capture starts, and by
then that capture has stopped at its window limit or its abort. This was read from the RTL of the sequencer and
the FFT capture and is not proven.

OVERRUN in TRAIN needs a packet whose LTS1 or LTS2 window finds no free FFT buffer, or whose LTS1 window starts
before its circular capture. Both buffers are free while a receiver listens, so in a legal configuration the
first needs an older packet whose symbols still hold the buffers, for example behind a sink that is stopped for
longer than the output rate allows (interface specification, section Output rate). ``overrun_train`` builds it
that way. Its count in parentheses comes from a coverage build of ``dv/top`` with that run alone, the steps of
``make coverage COVERAGE_TESTS=top COVERAGE_RUNS=overrun_train`` without the other runs of ``dv/top``.

Runs for points that no other run reaches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs are part of ``make test-top`` (``dv/top/tests_cov.h``). Their expected values come from the model, and
each also makes the numeric checks of the other top-level runs (loss within 0.5 dB of the model, frequency within
0.02·fs/N of the true offset, noise, reliability, power) and the counter check.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Content
   * - ``coarse_overflow``
     - One packet at N = 256 with a short preamble of 1,400 periods whose period is the constant-envelope chirp
       exp(jπn²/L) at 32,000 LSB, below clipping. The lag-L products between the model's first and last
       short-preamble point must sum to more than 1.2·2\ :sup:`46` in one part, so that the coarse sum passes its
       overflow point, and the record's coarse word must lie within 2\ :sup:`14`/L + 1,100 words of the model's
       estimate over the same products
   * - ``coarse_single_peak``
     - Two packets at N = 256 and +3.1 kHz whose short preamble is shortened 8 samples at a time until the model
       finds every packet with a single short-preamble point. Fine timing must make no coarse refresh, and every
       record's coarse word must equal the detector's estimate at its trigger (read from the detector's output
       by the core probe)
   * - ``guard_minimum``
     - Two packets per receiver at N = 128 to 1,024 with CP = N/8 and the smallest guard that the fine-timing
       guard and refresh rules of the interface specification allow with the run's settings. The last coarse
       refresh of every packet must come before the first sample of its LTS1 window is accepted
   * - ``cp_minimum``
     - CP = 8 at every FFT size, two packets per receiver with output stalls. With a symbol of N + 8 samples the
       sink must take most tones: at N = 512 a sink that was ready in about a third of the cycles (probability
       0.7, stalls up to 16 cycles) let the next window find no free FFT buffer, and the packet closed with
       OVERRUN, so the run uses a sink that is ready with probability 0.9 and stalls up to 4 cycles
   * - ``coarse_clipped``
     - ``coarse_overflow`` with the air interface's own period at 100 times the level, so that nearly every
       preamble sample is clipped in both parts, and 100 periods, which keeps the sum below its overflow point.
       The coarse word must lie within the same bound of the model's estimate. It does not: the word is 1,516
       words from the model's (bound 1,356), so the run is a known failure. The difference is the same with 800
       periods, past the overflow point (1,772 words), and with the rebuilt fine timing and its model (1,803
       words), and its cause has not been found
   * - ``abort_places``
     - Two packets per receiver. Receiver 0 is aborted by the host in TRAIN, receiver 1 loses its input in TRAIN
       until INPUT_STALL, and receiver 2 is aborted by the host once its first packet has left TRACK while the
       sink is stopped. Receiver 3 is soft reset in LISTEN before its first packet, and its decoder answers
       each packet 5 cycles after the packet's first tone, before the last header symbol. Each first packet must
       close with its cause (END for receiver 3) and each second packet must end within 0.5 dB of the model
   * - ``waiting_header_error``
     - Receiver 0 alone at N = 128, CP = 32 with H = 2. Packet A carries its header symbols only, and packet B
       is placed so that it triggers in the capture of A's window 3, after A's header windows. Once STATUS reads
       ACQUIRE after A's header (B taken), A's result is given with ``hdr_ok`` low. A must close with HEADER_ERROR
       while it waits behind the front, as the sequencer probe reports, with its header symbols and record
       within the bounds of the model. B must end within 0.5 dB of the model, and the counters and IRQ_STATUS
       must follow the records
   * - ``waiting_bad_length``
     - ``waiting_header_error`` with A's result a length of MAX_LENGTH + 1 and ``hdr_ok`` high. A must close
       with BAD_LENGTH while it waits
   * - ``waiting_host_abort``
     - ``waiting_header_error`` without a result for A. CTRL.ABORT is written 100 samples before the end of B's
       short preamble. A must close with HOST_ABORT while it waits and B with HOST_ABORT in ACQUIRE, and a third
       packet must end within 0.5 dB of the model
   * - ``preempted_acquire``
     - Receiver 0 alone at N = 1,024, CP = 128. Packet A is cut after its short preamble, so its search for the
       long training runs on for up to SEARCH_TIMEOUT samples, and packet B follows 350 samples later, which lets
       the detector re-arm. B's trigger is taken as a candidate and confirmed by two of its own short-preamble
       peaks one period apart, and A's record follows 547 samples after the end of A's short preamble. A must
       close with PREEMPTED in ACQUIRE with its coarse frequency within fs/(2N), and B must end within 0.5 dB of
       the model

   * - ``overrun_train``
     - Receivers 0 and 1 at N = 128, CP = 32, each with packet A (6 symbols), packet B 200 samples after it and
       packet C 600 samples after B. The sink is stopped once A has delivered 4 of its symbols (receiver 0) or 5
       (receiver 1), so the equalizer holds A's next symbol in readout. On receiver 0 A's last symbol holds the
       other buffer and B's circular capture finds none at its LTS1 decision, and on receiver 1 B's LTS2 window
       finds none. B must close with OVERRUN in TRAIN between the result of sample s + N − 6, at which the
       LTS1 window is released, and 8 samples after s + N, s being the model's LTS1 start with one sample of
       tolerance. STATUS must read LISTEN within the abort bound of 64 cycles (plus 2 for the read) while the
       sink is still stopped, and MEAS_CLOSE and IRQ_STATUS must show no record 1,000 cycles later, because B's
       record cannot be queued before A's. The sink runs again 2,000 cycles after the close. A's end record must
       then leave first with all its symbols, B's abort record must follow with no tone, zero fine frequency,
       noise and window start and its coarse word within fs/(2N), and the measurement registers must hold B's
       record. C must end within 0.5 dB of the model

The five runs above are selected by plusargs of ``abort_places`` (``+waiting=error``, ``length`` or ``host``,
``+preempt_acquire`` and ``+overrun_train``). Each fails when the probes do not report the close at its place.

The detector's unit runs below reach the points of ``dv/unit/detect`` that its other runs miss. ``check.py``
checks them against its model as it does the other runs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Content
   * - ``detect_test_en``
     - ``detect_preamble`` with ``test_en`` high, which holds every clock gate open, so that only the enable of
       each register holds it. It reaches the hold arm of every gated register of the detector. Its dump of
       inputs, triggers, DC estimates and coarse words was compared once with that of ``detect_preamble`` and was
       identical, which the run itself does not check
   * - ``detect_clamp_high``
     - A preamble with L = 128 while DET_CFG programs L = 200 and W = 200, and a commit to W = 255. The detector
       must take both as 128. All 8 packets are detected
   * - ``detect_clamp_low``
     - A preamble with L = 16 while DET_CFG programs L = 8, W = 0 and K = 0, and a commit to W = 0, so the
       detector must take L = 16, W = 1 and K = 1. Noise of 20 LSB rms with QUANT_SHIFT = 9, no DC offset and no
       carrier offset leave silence at zero after the quantizer, so that no trigger comes between packets. All
       6 packets are detected

Mutants
-------

The mutants measure whether the unit tests notice a wrong line of RTL. Each row of ``dv/mutants/table.tsv`` is a
deliberate one-line bug, given as the file, the line, its old text and its new text, and the unit test that must
catch it. ``make mutants`` copies the repository (without ``build/`` and ``.git``) once per row into
``build/mutants/<row>/repo``, applies the row to the copy's ``rtl/``, and runs the named test with the copy's own
``dv/run_tests.sh``. No switch or define in the design selects a mutant. A row is found by its old text, with the
line number as a hint, so that the table survives edits elsewhere in the file. Where the old text stands on more
than one line of the file, the line number must name the row's line exactly, and ``make mutants`` fails the row
otherwise, because a drifted hint would move the fault to another occurrence. Rows M01, M03, M05, M07, M35 and
M90 had drifted that way (M05 and M07 onto the same line) and now name their lines of the draw again.

A run kills its mutant when a run log holds a ``FAIL`` line (a failed check, the NumPy check or the testbench's
cycle watchdog) or a failed assertion. A build error, a wall-clock time-out (300 s per run) or a crash is not a
kill, and a run listed in ``dv/known_fail.txt`` is left out, because it fails without the fault as well.
``make mutants`` runs the rows of the longest tests first, in ``MGO_MUTANT_JOBS`` jobs (every core by default) or
in the jobs of ``make -j``, prints one line per row and a summary, and fails when a row survives without a
waiver, when more than two rows are waived, or when a row does not build or its old text is gone. Such a row
leaves the table, and any other row stays.

A survivor that is proved equivalent is not counted as waived. Its waiver begins with ``proved by`` and the
command of its proof, ``dv/mutants/equiv.sh`` (eqy) or ``dv/mutants/miter.sh`` (a SymbiYosys miter), with the
row's own number among the arguments, followed by a colon and the reason. ``make mutants`` reruns every such
proof of the table in the same pool of jobs as the tests, and the row counts as proved only when its proof
passes in that call. A proof that fails, times out or cannot run fails the target, and its row then counts as a
survivor and as a waiver. The reruns add about two minutes of job time (the two eqy runs, about 70 s each, and
the two miters, about 4 s each), run at the start of the pool.

``dv/mutants/miter.sh`` applies the row to a copy of its file, renames the copy's module with the suffix
``_gate`` and proves a miter file of ``dv/mutants/miter/`` in prove mode. The miter drives the original and the
mutated unit from the same inputs, leaves reset after the first cycle, states the interface's rules as
assumptions on the inputs, and asserts that every output is equal. The invariants that the induction needs are
asserted as well, never assumed. A submodule that the row leaves alone and whose inputs are the unit's own can be
shared (``--share``), so that the mutated side reads the original side's instance and the solver does not have to
prove two copies of its arithmetic equal. The miter asserts that the inputs of both instances are equal.

The lines are drawn by ``dv/mutants/draw.sh`` from the committed RTL, with ``shuf`` fed by a fixed random source,
and every seed is drawn once. The script lists every line that one of the operators below changes, outside
comments, declarations, the reset condition itself, generated constant tables and vendor macro code, and sorts it
as control (state, handshakes, counters, enables, by the names it uses) or data. Note that a reset value inside a
reset branch is a candidate (M33 is one). The script draws the requested number of lines of each class, picks
each line's operator in a fixed random order, and keeps the first fault that passes a Verilator lint of the unit
test. A draw takes its lines either from one pool of all its units, or from each named unit or file with a quota
of its own, shuffled by the seed and that name. New rows are numbered on from the highest row number drawn
before, so a number is never reused, and a later draw only adds rows.

.. list-table:: Mutant draws
   :header-rows: 1
   :widths: 18 52 30

   * - Seed
     - Units
     - Rows
   * - 20261220
     - Configuration unit, sequencer, ingress, detector, derotator, FFT, egress, the shared CORDIC, complex
       multiplier and reciprocal, FIFO and wrappers
     - M01 to M30, 15 control and 15 data lines
   * - 20261221
     - Fine timing, its correlator, pilot tracking, the equalizer, the channel estimator and the derotator CORDIC
     - M31 to M42, 6 control and 6 data lines
   * - 20261222
     - A quota per unit or file: pilot tracking, the derotator and its CORDIC, egress, FIFO, ingress, the channel
       estimator, fine timing and its correlator, and every RTL file changed since the second draw
     - M43 to M70, 16 control and 12 data lines
   * - 20261223
     - The FIFO and its two-port RAM wrapper
     - M71 to M75, 3 control and 2 data lines
   * - 20261224
     - The fine-timing queue, candidate control, span bases and gain-step chain, and the detector's DC estimate
     - M76 to M95, 10 control and 10 data lines

The class comes from a word match, so a few rows are misnamed. By function M04 and M26 of the first draw are data
lines, and M35 and M36 of the second draw are data lines too, which gives 4 control and 8 data lines. Fine
timing, pilot tracking, the equalizer and the channel estimator were being rebuilt at the first draw and joined in
the second. That draw fell on no line of pilot tracking or the derotator CORDIC. M24, M27 and M28 left the table
when the shared CORDIC, complex multiplier and reciprocal were removed from the design, because their lines are
gone. A comment in the table takes the place of each.

The third draw gives every unit at least four rows. It takes its own quota from pilot tracking (2 control and 2
data lines), the derotator and its CORDIC (1 and 1 each), egress (1 and 3, because only 6 of its lines are data),
the FIFO (4 control lines, since it has no data line), the channel estimator (1 and 1), fine timing and its
correlator (1 control line each), and from each RTL file changed since the second draw: the configuration unit,
the derotator, the detector with its DC estimate, the equalizer with its scaler, and the ingress with its AGC.
``rtl/mgo_rx_core.sv`` changed as well, but it has no unit test, so its lines are left to the top-level tests, and
``rtl/mgo_pkg.sv`` holds no candidate line. The clock gate, reset synchronizer and RAM wrappers have three, three
and eight candidate lines and no rows. By function about 17 of the 28 lines are control.

The fifth draw takes 2 control and 2 data lines from each file that fine timing has gained since the earlier
draws and that is no longer being rebuilt (``mgo_finetime_queue.sv``, ``mgo_finetime_cand.sv``,
``mgo_finetime_span.sv`` and ``mgo_finetime_chain.sv``, which the finetime unit test builds), and from
``mgo_detect_dc.sv``, whose gain-step hold is new. The coarse refresh (``mgo_finetime_coarse.sv``) and
``mgo_finetime_freq.sv`` were being rebuilt and are left to a later draw. By function M82, M83, M90 and M95 are
control lines, so the draw holds 14 control and 6 data lines.

.. list-table:: Rows per unit after the third draw
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Rows
     - Control
     - Data
   * - Configuration unit
     - 4
     - 2
     - 2
   * - Sequencer
     - 5
     - 5
     - 0
   * - Ingress
     - 4
     - 2
     - 2
   * - Detector
     - 14
     - 7
     - 7
   * - Derotator and its CORDIC
     - 4
     - 2
     - 2
   * - Fine timing
     - 4
     - 3
     - 1
   * - Fine-timing correlator
     - 4
     - 3
     - 1
   * - FFT
     - 6
     - 2
     - 4
   * - Channel estimator
     - 4
     - 2
     - 2
   * - Pilot tracking
     - 4
     - 2
     - 2
   * - Equalizer
     - 6
     - 2
     - 4
   * - Egress
     - 4
     - 1
     - 3
   * - FIFO
     - 4
     - 4
     - 0

The control and data columns give the class of the table, which comes from the word match.

.. list-table:: Operators
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Fault
   * - ``invert``
     - The condition of an ``if`` is inverted
   * - ``drop_enable``
     - The condition of an ``if`` is replaced by ``1'b1``
   * - ``eq_swap``
     - The first ``==`` becomes ``!=``, or the reverse
   * - ``compare_off``
     - The first ``<``, ``<=``, ``>`` or ``>=`` moves by one (``<`` to ``<=`` and so on)
   * - ``const_off``
     - The first decimal constant outside a bit select grows by one
   * - ``and_or``
     - The first ``&&`` and ``||``, or else ``&`` and ``|``, are swapped
   * - ``plus_minus``
     - The first binary ``+`` and ``-`` are swapped
   * - ``stuck``
     - The right-hand side of an assignment becomes ``'0`` (``1'b1`` for a ``1'b0``)

.. list-table:: Mutant results, ``make mutants``
   :header-rows: 1
   :widths: 30 70

   * - Draw
     - Result
   * - Seed 20261220, 27 rows (30 drawn, 3 left)
     - 27 killed
   * - Seed 20261221, 12 rows
     - 11 killed, M33 waived
   * - Seed 20261222, 28 rows
     - 27 killed, M48 survived (``dv/mutants/run.sh`` on M43 to M70, 8 at a time, 16 minutes)
   * - Whole table before the third draw, 39 rows
     - 38 killed, 1 waived, none survived, 2.5 to 4 minutes on 8 cores
   * - Seed 20261224, 20 rows
     - 16 killed (M93 by ``detect_reload_window``), M76, M80, M83 and M91 survived and proved equivalent
       (``dv/mutants/run.sh`` on M76 to M95, 2 at a time, 5.6 minutes, 11 minutes of row time of which 7.6 in
       the four detector rows, before the proofs were rerun by the runner)
   * - Whole table after the fifth draw, 90 rows
     - 85 killed, M76, M80, M83 and M91 proved equivalent in the same call, M33 waived, 1 waiver in the table.
       ``make mutants`` with 2 jobs ran 66 rows and the four proofs in 39 minutes, until the disk was full.
       ``dv/mutants/run.sh`` then ran the other 24 rows (3 minutes) and again the 10 fft and egress rows that had
       finished last before the disk was full (1.5 minutes), each call with the four proofs, and every call
       gave the same verdicts

In the first run of the first draw two rows survived. M09 widened the enable of the configuration register gate to every APB
write and every access to a configuration register. Because each flop behind the gate has its own enable, this
only costs power, so the configuration test now counts the gate's edges and requires that reads of every
register leave it closed. M20 subtracted the low part of the re-arm product instead of adding it, which moves the
re-arm boundary by less than one part in 2\ :sup:`16`. The detector test now drives 2,000 vectors through a
second metric instance, with \|P\|² at and next to the trigger and re-arm boundaries and at exact equality, and
checks each against the comparisons of the detector specification. Both rows are killed by these tests.

M48 of the third draw survives the detector test and has no waiver. It ties the loudness flag of the real part
of a DC-free sample to zero, so a sample is counted as loud only through its imaginary part. The detector test
does not tell the two apart, most likely because none of its samples is loud in the real part alone, which has
not been checked. A detector case with such samples, checked against the model, is still to be written.

The first run of the fifth draw counted every finetime row as killed, because the runner still read the run
``finetime_coarse_second_two_path``, which was then a known failure. With that run left out, M93 survived the detector
test. It marks the fresh mean as stored at every reload, so a take in an open reload window before a fresh mean
is latched, or after the halves check has rejected it, reloads a stale mean. No detector run had a take in an open
window without a stored fresh mean, so ``detect_reload_window`` was added, whose packets follow each other closely
enough for 24 of its 26 takes to fall into the window of the packet before. It kills M93. M69 left the table,
because its line moved with the candidate control from ``mgo_finetime.sv`` into ``mgo_finetime_cand.sv``.

Four rows of the fifth draw are equivalent, and each is proved so on every ``make mutants``. M76 widens the
enable of the fine-timing queue's entries to every cycle, but without a push or a pop the loop assigns no entry.
M91 clamps a lag of 16 to 16 in the gain-step chain, which the design does as well. ``dv/mutants/equiv.sh``
proves both equivalent with eqy on the chain and its two queues. M80 loads the candidate's partner bit in every
cycle, but the bit is read only by a pair in the search state, and results are at least 8 cycles apart, so the
cycle before every such result loads the same bit in both designs. M83 starts the candidate's count of tested
results at zero instead of at its limit, which would delay the fail only if CONFIRM_PERIODS × L − 1 were below
2L. Their registers differ from the design's, so eqy, which matches registers by name, cannot prove them.
``dv/mutants/miter.sh`` proves both with the miter ``mgo_finetime_cand_miter`` at the outputs of
``mgo_finetime_cand``, by k-induction (smtbmc with yices, depth 8), which closes at length 1 in about 4 s. The
miter assumes the following on the inputs.

* Reset in the first cycle only.
* Results at least 8 cycles apart. The interface gives this spacing to the samples (``a_input_rate`` of
  ``mgo_finetime_chk``), and the same checker asserts it for the results in every simulation
  (``a_result_rate``). No proof covers it.
* A period L from 16 to 128 and a confirmation count of CONFIRM_PERIODS × L with CONFIRM_PERIODS ≥ 3, in every
  cycle, as the configuration rules require. In the design the count register holds zero from reset until the
  cycle after the first start, and the sequencer takes a candidate only while it acquires or trains a packet, so
  no candidate runs with that zero. This was read in the RTL, not proved.

The invariants assert that the state, slot and hit registers of both sides are equal. For M80 the settled counts
are equal too, and the partner bits are equal in the search state unless a result came in the cycle before. For
M83 the partner bits are equal, and the mutated settled count either equals the original one or, while the
original one is at its limit, is at its limit or at least the candidate count. The tap rotation is shared. As
checks of the miter, the base case fails on M81 and the induction on M82 (both killed by the finetime test), and
the induction does not close for M80 with results allowed in every cycle or for M83 with CONFIRM_PERIODS ≥ 2.
abc pdr also proves M80 (11 s), but left M83 undecided after 240 s.

M33 survives the correlator test, and it is waived. It resets the product flag of a fine-timing correlator array
to 1 instead of 0, so the reset value of the product stage enters the accumulator in the second cycle after
reset. Every correlation clears the accumulator at its first slot, and the correlator captures the accumulator 11
cycles after each sample but uses the capture only when that sample started a correlation, so no output of the
correlator can show the fault. This
equivalence rests on reading the RTL. An eqy run on the correlator reports the two designs equivalent, but it
also passes the partition of the flag itself, whose value differs while the reset is asserted, so that run is
not counted as a proof.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of the formal proofs document outside CI: FFT buffer ownership, the
sequencer's abort bound and close rules, and the egress order and count properties, each for every depth at the
sizes that document states. Every assertion of those proofs is also a concurrent assertion in a checker that
``rtl/mgo_chk.f`` binds into the design, so each one runs in every top-level test and in the listen-power test.
The assumptions of the egress proof, which model the sequencer and the equalizer, are concurrent assertions
there as well, so the real neighbours are checked against them.

Gate-level check
----------------

``make gls`` runs outside CI. It synthesizes one receiver (``mgo_rx_core``) with the synthesis step of the
layout flow, plays one recorded packet into the netlist in Icarus Verilog and compares every output with the
RTL's on the same stimulus.

The stimulus comes from the top-level harness. ``make gls`` builds it with a recorder bound to receiver 0
(``dv/gls``) and runs ``gls_packet``: one packet at N = 128 and CP = 32 with a two-symbol header and two data
symbols, a 21 kHz carrier offset with the matching sampling offset, 20 dB SNR, frequency smoothing, the pilot
loops on, random output and gain-step stalls, the header result, and the counter and interrupt accesses at the
end. The run passes its own checks against the reference model, and it is also a line of ``runs.txt``. The
recorder writes what receiver 0 sees and drives at every rising edge, one line per cycle, so the stimulus
includes the configuration and table accesses over APB.

The synthesis reads the layout flow's configuration and adds three settings in ``dv/gls/config.mk``: the
64 × 64 macro of the fine-timing raw line in the macro list, the clock period for abc (the flow cannot read it
from an SDC that sets it through a variable), and a memory limit of 8,192 bits, so that the two 512 × 16 twiddle
tables of the FFT, which are constant and become logic, pass the flow's memory check.

The netlist is simulated with the SG13G2 cell models and ``-gno-specify``, and with the SRAM macro models of
``dv/sram``, which return X for bits never written and report every access with an unknown enable, address or
mask. Icarus cannot parse the ``ifnone`` paths of the cell models even when it ignores specify blocks, so a copy
without them is made in the build folder. Every flop, latch and SRAM bit starts unknown. The testbench applies
each recorded cycle half a period before the rising edge and samples the outputs just before it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Fails when
   * - Start
     - A flop or latch of the netlist is known before the first stimulus
   * - Reset
     - A flop with an asynchronous reset is unknown in the first cycle after the release of reset, or turns
       unknown in any later cycle (the first such cycle and flops are printed)
   * - Outputs
     - An output bit is unknown, or differs from the RTL's, in any cycle from the release of reset to the end
   * - Transfers
     - The output beats, gain steps or APB transfers differ in number or content from the RTL's
   * - SRAM access
     - An SRAM model reports an access rule violation
   * - Progress
     - The netlist run ends before the last recorded cycle, or takes longer than ``MGO_GLS_TIMEOUT`` seconds

Flops without a reset hold data and are unknown after reset by design. They are counted after reset and at the
end, and the output and reset checks show whether an unknown value reaches the control state or a port in this
packet. ``dv/gls/xtrace.py`` traces an unknown net back through the netlist to the flops it comes from, over a
number of clock edges, from a dump of the top-level nets (``+dump_from=<cycle>``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variable
     - Effect
   * - ``MGO_GLS_NETLIST``
     - Netlist to check instead of synthesizing one
   * - ``MGO_GLS_RECORD``
     - Record to play instead of running the harness
   * - ``MGO_GLS_START=zero``
     - Diagnostic run in which every flop, latch and SRAM bit starts at 0 (behavioural flop and latch models in
       a copy of the cell models). It tells a functional difference from an unknown value and always ends with
       FAIL, because it is not the gate-level check
   * - ``MGO_GLS_SEED``
     - Seed of ``gls_packet`` (71)
   * - ``MGO_GLS_BUILD``
     - Build folder (``build/gls``)
   * - ``MGO_BUILD_JOBS``
     - Cores for Verilator and the flow (2)

Gate-level results
~~~~~~~~~~~~~~~~~~

Measured with ``make gls`` on the RTL of ``2a58467`` (seed 71), after the reset reached every register whose
start value can reach control. The check passes.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Item
     - Measured
     - Result
   * - Netlist
     - 462,355 cells, of them about 244,000 buffers, 24,647 flops (22,508 with a reset), 59 clock gates and 7
       SRAM macros
     -
   * - Stimulus
     - 19,269 cycles with 186 output beats, 559 APB transfers and no gain step
     -
   * - Start
     - No flop or latch known
     - Pass
   * - Reset
     - Every flop with a reset known after reset and to the end; of the 2,139 flops without a reset 2,080 unknown
       after reset and none at the end
     - Pass
   * - SRAM access
     - No access rule violation after the release of reset
     - Pass
   * - Outputs
     - Every output known and equal to the RTL's on the 19,254 cycles after reset
     - Pass
   * - Transfers
     - 186 output beats and 559 APB transfers equal, no gain step
     - Pass
   * - Run time
     - 73 minutes (flow synthesis at two cores and the Icarus compile about 28 minutes, the netlist run 44)
     -

``make gls`` also passes on the RTL of ``73c2f3a``, with the egress tone FIFO in two-port macros and the
detector's new DC blocker: every output known and equal on the 19,254 cycles after reset, the same beats and
transfers, no access rule violation of the one-port or two-port macro models, in 97 minutes on a loaded machine.
Fine timing has changed since (spans); ``make gls`` on that RTL is reported in the README's known issues.

The earlier result below, on the RTL of ``8bd7680`` before the reset additions, shows what the check finds.

Measured with ``make gls`` on the RTL of ``8bd7680`` (seed 71). The check fails.

.. list-table::
   :header-rows: 1
   :widths: 25 60 15

   * - Item
     - Measured
     - Result
   * - Netlist
     - 450,630 cells, of them 238,192 buffers (``sg13g2_buf_1`` and ``sg13g2_buf_2``), 24,579 flops (8,157 with a
       reset), 57 clock gates and 7 SRAM macros
     -
   * - Stimulus
     - 19,269 cycles with 186 output beats, 559 APB transfers and no gain step
     -
   * - Start
     - No flop or latch known
     - Pass
   * - Reset
     - Every flop with a reset known after reset, the 16,422 flops without a reset unknown
     - Pass
   * - Reset flops later
     - ``u_detect.u_coarse.coarse_freq[24]`` unknown from cycle 4,658
     - Fail
   * - SRAM access
     - The enable of every macro unknown from cycle 5,324
     - Fail
   * - Outputs
     - Known and equal to the RTL's up to cycle 5,325. ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tuser``
       unknown from cycle 5,326, ``s_axis_tready`` from cycle 5,330
     - Fail
   * - Transfers
     - 555 of 559 APB transfers equal (the last four unknown), none of the 186 output beats seen
     - Fail
   * - Run time
     - Flow synthesis 28 minutes at two cores on a loaded machine, the rest 17 minutes
     -

The unknown values come from flops without a reset. The first flop with a reset to turn unknown takes the
detector's coarse frequency at the first trigger. Its source is the angle register of the detector's coarse
CORDIC (``z_q``), which has no reset and is loaded at the trigger. The synthesized next-state logic of that load
still reads the register's old value, and the old value cancels out in the logic, so in silicon the loaded bit is
a defined 0. In simulation the old X survives the load. The unknown outputs come through a second path. The
fine-timing correlator's short-preamble decision (``sp_above``) takes an unknown power from its unreset datapath,
and the X reaches the sequencer's capture, the FFT, equalizer and egress clock gates and, at cycle 5,326,
``m_axis_tvalid``. A copy of the netlist in which the 70 CORDIC registers have a reset moves the first unknown
flop with a reset to the correlator's accumulators (cycle 4,801), and the outputs are still unknown from cycle
5,326. Whether every such path cancels in silicon has not been shown for the correlator. Either the registers
on these paths get a reset, or each path is shown to be independent of their initial value.

Since that run, every register whose start value can reach a control decision or an output has a reset, about
22,500 flops per receiver. The egress tone FIFO, the flop RAMs behind the RAM wrapper and the fine-frequency
unit's old raw sample stay without a reset, because each is written before it is read. Three runs of
``gls_packet`` on the RTL from random start values (``+verilator+seed+`` 1, 2 and 3) gave identical port records
from the first cycle after reset. ``make gls`` has not yet been rerun on this RTL, so the table above is the last
netlist result.

In a diagnostic run in which every flop, latch and SRAM bit starts at 0 (the Icarus stage of
``MGO_GLS_START=zero``, with the same cell and SRAM model copies), every output is known and equal to the RTL's
on all 19,254 cycles after reset, with 186 of 186 output beats and 559 of 559 APB transfers equal, no flop
unknown and no SRAM access violation. The netlist therefore does what the RTL does on this packet, and the
failure of the check comes from unknown initial state alone.

Two deliberate test faults, each in a copy of the netlist, show that the comparison sees a wrong netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Deliberate test fault
     - Reported
   * - The gate driving ``prdata[2]`` changed from NOR to OR
     - ``make gls``: ``prdata`` different from cycle 15, 285 of 559 APB transfers equal
   * - An inverter in place of the buffer before the data input of the ``m_axis_tdata[5]`` flop
     - Diagnostic run, stopped after 5,910 cycles: ``m_axis_tdata`` different from cycle 4,638
