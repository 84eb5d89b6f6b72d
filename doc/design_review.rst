Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and worked only from the requirements
and the plan. They worked concrete cases through it and reported faults they could show. A second review of the
plan added findings 15 to 20. Later changes of a unit's structure were reviewed the same way before their RTL was
written: the rebuilt fine timing added findings 21 to 31, pilot tracking 32 and 33, the equalizer and channel
estimator 34 to 38, and the smaller detector and derotator 39 to 45. The take of a trigger while a packet waits
for its header result was reviewed after its RTL and added findings 46 to 49, and the packet DC estimate taken
before the trigger added findings 50 to 54, the egress tone FIFO on two-port SRAM macros 55 to 62, the detector's
DC blocker settle and loud step 63 to 68, and the fine-timing spans and preamble tracking 69 to 76. A report
against the reset structure, after its RTL, added findings 77 and 78, the mend of a DC step in listen and of a
gain held through a header wait, before its RTL, findings 79 and 80, the headroom of the datapath for packets near
the input's full scale, reviewed before its RTL, findings 81 to 84, and the coarse sum's waiting segments and
restart test, before their RTL, findings 85 and 86. The end of the fine-timing preamble chain and the gain-step
masks were reviewed in three rounds before their RTL and added findings 87 to 98, and the top-level runs of that
RTL added finding 99. The hold of the detector's DC blocker through a gain step was reviewed before its RTL and
added findings 100 to 102. The confirmation of a preemption candidate on two hits one period apart was reviewed
before its RTL and added findings 103 to 109, the candidate of a header wait, before its RTL, findings 110 to 115,
and the coarse restart test on the coherence of the segment and of the sum, before its RTL, findings 116 to 122.
The refusal of later short-preamble peaks without a periodic detector result near them was reviewed before its
RTL and added findings 123 to 128, a restart of the coarse sum past the five-sigma set-aside, which was then
not built, finding 129, the hold of the detector's DC blocker only after a take of a block mean, before its
RTL, findings 130 to 136, and the keeping of a departing coarse segment on clipped input, before its RTL, findings
137 to 139. A report of a kept LTS span replaced by a span of LTS1 sidelobes added finding 140, and the review of
its mend before the RTL findings 141 to 144. A report of an LTS1 head refused on periodic flags after the chain had
closed added finding 145, and the reviews of its two mends before the RTL findings 146 to 153. Each row gives the failing case, its severity, the fix and the test or
run that covers
it. A row whose test does not exist yet says so. Unit runs are started with ``make test-<unit>``, top-level runs with ``make
test-top``, and proofs with ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The exponent counts halvings, yet the plan scaled the output by 2^(e_LTS − e_data). With e_LTS = 8 and
       e_data = 9 the output is 12 dB low, which tests with equal exponents never notice.
     - high
     - The output is scaled by 2^(e_data − e_LTS), and the sign of e is defined once in the interface
       specification.
     - ``eq_n128``, ``eq_n1024`` (unequal exponents both ways)
   * - 2
     - After the last window the FFT and equalizer need about 6,700 more cycles, but listen closed their gates,
       and a new acquire could write a buffer still in readout.
     - high
     - Back-end units are gated by the work they own. The sequencer returns to listen once the last window is
       captured, and a new packet captures only into a free buffer.
     - ``fft_n128`` to ``fft_n1024`` (ownership assertions), ``make formal``, ``e2e_quad``
   * - 3
     - With the output held not ready, an overrun abort on a half-sent symbol either hangs or leaves buffers,
       the store and the tables in use while a new packet, a table write or a commit meets them.
     - high
     - An abort stops the issue of tones at once. Issued tones drain, the record carries the counts, and the
       sequencer is back in listen within 64 cycles.
     - ``seq`` (64-cycle assertion), ``make formal`` (9 cycles worst), ``egress``
   * - 4
     - Symbol m's pilot pass ends inside window m+1, so a loop update of 0.16 rad would cut that symbol.
     - high
     - Every update from symbol m takes effect at the first sample of window m+2.
     - ``derot``, ``fft_n128`` to ``fft_n1024`` (adjust at the next window start), ``drift_slip``
   * - 5
     - A decoder that answers 1.5 symbols after the header turns a length-3 packet into a bad length, and a
       header-only packet cannot mark its last tone. With the output stalled, symbol L+1 could be issued early.
     - high
     - The data pass of symbol H+1 waits for the header result. Every detection ends in one closing record,
       and lengths are judged against symbols issued.
     - ``seq`` (header-only packet, late result), ``host_abort_and_header`` (fails, see the README)
   * - 6
     - Three AGC steps after the detection latency put a 2 dB gain step inside LTS1, and the noise estimate
       comes out 12.5 dB high at 30 dB SNR.
     - medium
     - Gain steps are allowed only within a programmed span after the trigger, which must end before the long
       training field.
     - ``ingress`` (span)
   * - 7
     - Frozen after one period, the coarse error at L = 16 and 3 dB exceeds the fine range at N = 1,024, so many
       packets end one bin off.
     - high
     - The coarse frequency is refreshed at every short-preamble peak from the correlation accumulated since the
       trigger. The number of products and the coarse range are configuration rules.
     - ``detect_preamble`` (coarse error)
   * - 8
     - With the output stalled on a tone, a soft reset dropped ``tvalid`` without a handshake.
     - high
     - A soft reset first performs a host abort. The egress FIFO and output register are outside the soft-reset
       domain.
     - ``cfg`` (soft reset), ``egress``, ``soft_reset_traffic`` (fails, see the README)
   * - 9
     - A commit in listen that changes W subtracts terms that were never added, so R keeps a deficit and false
       alarms exceed the target.
     - medium
     - The detector clears its sums, fill count and K counter on enable, soft reset and commit, and cannot fire
       until L + W samples have entered.
     - ``detect_preamble`` (commit that changes W)
   * - 10
     - A false alarm enabled SRAM during the listen measurement.
     - medium
     - Capture, and with it every SRAM, starts only after the first short-preamble peak confirms the trigger.
     - ``finetime_not_confirmed``, ``listen_power`` (no SRAM enabled)
   * - 11
     - With N = L = 128 the guard and both LTS copies form one periodic run, and every packet would be
       preempted by its own training field.
     - medium
     - In acquire and train a trigger preempts only once its own short-preamble correlation confirms it.
     - ``seq`` (preemption confirm and fail), ``finetime_candidate``
   * - 12
     - A trigger ignored in track disarmed the detector, so a preamble that starts just before the last window
       is lost.
     - medium
     - A trigger that is not taken leaves the detector armed.
     - ``detect_preamble`` (the first trigger of a run is left waiting and stays armed)
   * - 13
     - About 1,200 configuration bits on the free-running clock would alone be about 6% of the flop bits.
     - medium
     - The configuration registers sit behind a gate opened by APB writes and commits.
     - ``listen_power`` (0.92% of flop bits enabled)
   * - 14
     - The pilot pass was counted once, but estimating θ0 after θ1 can need a second pass.
     - low
     - Budget updated to two passes. The 8,000-cycle latency limit still holds.
     - ``latency_1024``
   * - 15
     - N = 1,024. Noise triggers the detector 800 cycles after packet 1's last window and aborts as not
       confirmed 2,050 cycles later, while packet 1's last symbol is still in the FFT. The abort stopped the FFT
       and freed every buffer, losing that symbol, and its record overtook packet 1's end record.
     - high
     - Buffers, descriptors, tones, tracking updates and records carry a packet number. An abort cancels only its
       own packet's work, and records leave in packet order.
     - ``egress`` (abort record waits, newer tones wait), ``fft_overrun_n128`` (abort frees only its packet's buffers), ``abort_while_older_finishes`` (does not reach the case yet), ``overrun_train`` (a new detection closed with OVERRUN while the older packet's last symbols hold the FFT buffers, which are delivered with the older end record first)
   * - 16
     - Packet 1 ends with a header timeout, packet 2 reaches track, and the decoder then returns packet 1's
       result (ok, 20 symbols). Packet 2 had 50 symbols and ends after 20 with a normal end record.
     - high
     - ``tuser`` carries a packet number that the decoder returns with its result. A result for any packet other
       than the one waiting is discarded.
     - ``seq`` (late result with a stale number)
   * - 17
     - After a strong packet the AGC has stepped the gain down by 40 dB, nothing restores it, and a weak packet at
       3 dB SNR then arrives at about 1 LSB and is never detected.
     - high
     - When a packet's last window is captured, or on an abort, the ingress requests the inverse of the packet's
       accepted steps. Triggers are ignored until it settles, then the detector sums are cleared.
     - ``ingress`` (gain restore), ``weak_after_strong``
   * - 18
     - N = 1,024, 128 pilots 8 tones apart, 10 dB. The slope from summed neighbour phase advances has an edge
       error of 0.43 rad, and post-equalization SNR falls from 10 to about 7.9 dB. The model shares the estimator,
       so the implementation-loss test passes anyway.
     - high
     - The predicted slope is removed from the pilots, and the residual slope comes from the angle between the
       sums of the lower and upper halves of the pilots.
     - ``pilot_accuracy`` (edge error at 10 dB)
   * - 19
     - ``tlast`` was placed both on the closing record and on a packet's last tone, and a header-only packet
       cannot flag a last tone that left before its length was known.
     - medium
     - ``tlast`` is asserted only on the last beat of a closing record. ``tuser`` has an end-record flag and no
       last-symbol flag.
     - ``egress``, ``e2e_quad`` (framing)
   * - 20
     - A false alarm reaches train with a coarse frequency of −70 kHz. A real packet at +36.6 kHz then sees a
       residual of 106.6 kHz in the short-preamble correlator, its peak drops by about 8 dB, and it is lost.
     - high
     - While a new trigger awaits confirmation, the short-preamble taps are rotated by the difference between
       its coarse frequency and the derotator's.
     - ``finetime_candidate`` (unit level), ``false_alarm_then_packet``, ``false_alarm_128`` to
       ``false_alarm_1024``
   * - 21
     - Fine timing as first planned keeps a 20-stage fine CORDIC, a 12-stage rotation CORDIC, four
       multipliers and a 128 × 32 raw line in flops, 70,909 cells before its correlators, against a budget of
       40,000.
     - high
     - One iterative vectoring CORDIC serves the coarse refresh and the fine angle, a quarter-wave table
       rotates the candidate taps, one 18 × 18 multiplier forms the coarse products and the fine sums, and
       the raw line is a 64 × 64 SRAM macro. The candidate shares the two correlator arrays. The budget is
       still not met, see the README
     - Unit synthesis of ``mgo_finetime`` (cell count in the README)
   * - 22
     - L = 16, SP_TAPS = 16, N = 1,024. The coarse segment is cut either 48 samples after the period or
       48 samples in the past, so 30% of the sum is guard and LTS1 products, and LTS positions inside the last
       period are eligible.
     - high
     - Taps are right-aligned, so a result forms with the last sample of its window. Raw samples wait in a
       queue for the result of the same sample, so the cut falls on the peak's sample. LTS eligibility counts
       from the start of the last peak's period plus L.
     - ``finetime_timing128``, ``finetime_timing1024``, ``finetime_lag128`` (every refresh against a
       double-precision sum between the peaks)
   * - 23
     - The fixed scale was one bit off and taken before every AGC step, and after a false alarm a packet
       20 dB stronger saturated the scaled power, so thresholds were 8 times too low and guard content
       crossed them.
     - high
     - Samples keep 12 bits with the scale of the 16 samples after the trigger, and every threshold is
       normalized by the energy of the samples actually correlated, so ρ² is exact after clipping, gain steps
       or a stronger packet.
     - ``finetime_scale`` (levels 60 and 9,000, steps of −20 and +12 dB), ``finetime_candidate`` (new
       packet on a noise scale)
   * - 24
     - With AGC_CFG.WINDOW_LOG2 = 10 the scale point falls after the short preamble, and every packet ends in
       NOT_CONFIRMED.
     - medium
     - The scale point is the sixteenth sample after the start, independent of the AGC window.
     - ``finetime_scale``
   * - 25
     - The candidate correlator at four times the tap scale was compared with T\ :sub:`sp` and confirmed on
       noise with a probability of 0.61 per result.
     - medium
     - Candidate taps are rotated at the table scale and its threshold uses their own energy.
     - ``finetime_candidate`` (candidate on noise fails)
   * - 26
     - Counted from the pipeline as built, the coarse refresh reaches the derotator about 10 samples after its
       peak, not 6, so the guard rule undercounts by 4 samples, and with G = 26 at the default settings the
       refresh lands 4 samples into the LTS1 window.
     - medium
     - R = 11 is counted from the pipeline as built, and the guard rule
       G ≥ R + D + TIMING_ADVANCE + M\ :sub:`sp` − L − 1 is a configuration rule of the interface.
     - ``finetime_guard`` (minimum guard)
   * - 27
     - L = 16, SP_TAPS = 16. A false short-preamble peak on guard or LTS content moves e\ :sub:`last`, so LTS1
       becomes ineligible, LTS2 eligible, and the window lands one symbol late.
     - medium
     - A later peak must lie on the period and reach half the level of the previous one, and eligibility counts
       from the start of the last accepted period, so the LTS2 head is never eligible and a missed LTS1 peak
       ends in NO_LTS. The interface states when a packet stays receivable after one missed last peak.
     - ``finetime_guard`` (late false crossing), ``finetime_no_lts`` (missed LTS1). ``perf_detect_128`` still
       shows one window one symbol late in 200 packets at 3 dB, in the model as in the RTL (see the README)
   * - 28
     - L = 64 and a trigger 192 samples before the end of the short preamble. Only the products between the
       packet's own peaks are kept, 64 against the 115 that the interface rule asks for.
     - medium
     - The interface rule counts the products from the first peak after the trigger on. With fewer than two
       peaks no refresh is made and the detector's estimate at the trigger stays in use.
     - Refresh count checked in every ``finetime`` timing run. A packet with a single peak is not run
   * - 29
     - The 48-bit coarse sum overflows after 65,536 saturated products.
     - low
     - When a part of either sum reaches 2\ :sup:`46`, both sums and every later product are shifted right by
       one bit.
     - Not exercised by any run
   * - 30
     - One line-shift enable per eight positions drives 160 flops, above the plan's own limit of about 64.
     - low
     - Enables and selects are copied per two line positions, per lane and per four history entries, each
       copy counting from its own state so that synthesis keeps it, and the netlist is searched for nets of
       more than 64 loads.
     - Unit synthesis of ``mgo_finetime`` (fanout report)
   * - 31
     - The headroom figures were wrong, and a −27 dB step left an RMS of 5.5.
     - low
     - A shift gives a factor of two, so the reduced RMS lies between 90.5 and 181, 21 to 27 dB of headroom
       and an RMS of 4 to 8 after a −27 dB step, as the unit document states.
     - ``finetime_scale``
   * - 32
     - Pilot tracking as rebuilt, any second pass at N = 1,024: the loop steps add a rounded and shifted
       product to the rate and the frequency in the cycle of the round-shift. The 41-bit rounding add, the
       variable shifter and the 32-bit loop adder in one cycle take about 10.5 ns against 10.6 ns, and the
       obvious extra register would push the loop outputs past the cycle the unit test waits for.
     - medium
     - The round-shift output is registered. The timing products and the new timing state are formed in idle
       multiplier cycles after the last pilot of the second pass and held until the pass completes, and the
       carrier products follow the final result. The loop outputs come 3 cycles after the final result.
     - ``pilot_estimator`` to ``pilot_long`` (loop outputs within 9 cycles of the final result), unit
       synthesis of ``mgo_pilot`` (setup slack)
   * - 33
     - A pilot clipped to (−32768, −32768) entered at four times its value overflows a 19-bit CORDIC word in
       the first micro-rotation, so the smaller option of 14 micro-rotations on 19-bit words is not valid as
       planned.
     - low
     - The CORDIC keeps 16 micro-rotations on 20-bit words, in which no word overflows.
     - ``pilot_estimator`` (pilots at full scale in all four corners)
   * - 34
     - θ0 = 2\ :sup:`30` (a quarter turn), θ1 = 0, T = 1.0. The planned phasor turned by +φ instead of −φ and
       gave (0, +4096) instead of (0, −4096), so nearly every tone with a nonzero phase came out wrong.
     - high
     - The accumulated angle is −(θ0 + θ1·k), so the phasor is e^(+j·angle):
       W = (c − r(d·s')) + j(s + r(d·c')) with the quadrant turned counter-clockwise. The equalizer document
       writes the sign out.
     - ``eq_n128``, ``eq_n1024`` (random phases, and one angle code per tone across every quadrant edge)
   * - 35
     - The planned stage E7 held two 14 × 12 products, two carry chains, the quadrant negation and a 4:1
       multiplexer, against the plan's own rule of one multiplier or one adder per stage.
     - low
     - The phasor starts four stages ahead of the rotation: table index and slope, table and quadrant, the two
       slope products, the corrections. Each stage holds one multiplier or one carry chain.
     - Unit synthesis and timing of ``mgo_eq``
   * - 36
     - σ² = 0 (noise word 0) and a training tone with \|H\|² = 1. The planned reliability formula gave
       2·1·2047 = 4,094 instead of 0xFFFF, so every tone with 0 < \|H\|² ≤ 15 was wrong.
     - low
     - The zero flag of the reciprocal is kept, and the reliability is 0xFFFF, or 0 when \|H\|² is also 0.
     - ``chanest`` (zero noise and a noise rounded to zero, each on a channel of a few LSB)
   * - 37
     - N = 128, e_LTS = 8, noise = 3. The shift is −3, and rounding at every one-bit step gives 3, 2, 1, 1, so
       σ² = 1/64 instead of 0, which changes every gain and reliability word.
     - low
     - The bits are shifted out without rounding, and the last bit shifted out is added once at the end.
     - ``chanest`` (noise 3 shifted by −3, and shifts of −17 and +16)
   * - 38
     - The reciprocal with an 11-bit output is off by 5.13·10\ :sup:`−4` for the input 1,094,729,806,405, above
       the 2\ :sup:`−11` the plan gave for the reliability.
     - low
     - The estimator document states 2\ :sup:`−11` + 2\ :sup:`−14`. The test bound, 0.5 % or 2 LSB, is
       unchanged.
     - ``chanest`` (0.33 of the reliability bound)
   * - 39
     - The planned detector finds the coarse angle with one micro-rotation per cycle in one register set, while
       the requirements ask for multiplies and CORDIC stages pipelined to fit the process. Read as one register
       stage per micro-rotation, the detector would stay near 33,000 cells.
     - high
     - The requirement is read as every stage registered and fitting the clock. The detector, which computes
       one angle per take, shares one registered micro-rotation over 16 cycles. The derotator, which rotates
       every sample, keeps an unrolled CORDIC with two micro-rotations per register stage.
     - Unit synthesis and timing of ``mgo_detect`` and ``mgo_derot`` (setup slack), ``detect_preamble``,
       ``derot``
   * - 40
     - The size estimates came from synthesis that kept the CORDIC as its own module, so pruning after
       flattening was missed. Flattened as ``make synth`` builds the units, the detector after the plan is
       about 20,000 cells and 2,736 flops, not 12,000 and 2,550, and the derotator about 15,000 cells.
     - high
     - The figures are taken from synthesis of each unit flattened with the flow of ``make synth`` and are
       stated with the unit.
     - Unit synthesis of ``mgo_detect`` and ``mgo_derot``
   * - 41
     - W = 16, QUANT_SHIFT = 10 and a noise floor of 1 LSB at 3 dB SNR give \|P\| ≈ 64 at the take. Fed to the
       CORDIC without normalization, the angle is off by up to 8 angle LSB, against a tolerance of 4.
     - medium
     - The 16-bit window sum is shifted left by its smaller leading-sign count before the CORDIC, which keeps
       the coarse word within 0.8 angle LSB.
     - ``detect_short_window`` (\|P\| of 62 to 118 at the takes, within 0.33 angle LSB)
   * - 42
     - Strobes at cycles 0, 8, 16 and 24 put four samples in the derotator in cycle 24, so a sample index held
       once is overwritten at cycle 8 while sample 0 is still in the CORDIC.
     - medium
     - The index is not carried. It is counted at the output from 0 after every start, because samples leave
       in order and only samples from before a start are dropped. The CORDIC result is held in its output
       register until the sample leaves, and the checker asserts that no newer result arrives first.
     - ``derot`` (index of every output against the model, restarts in and next to a strobe),
       ``mgo_derot_chk``
   * - 43
     - The best 6-digit form of 1/K is 159,184 instead of 159,188, a relative error of 2.3·10\ :sup:`−5` or
       0.76 LSB at full scale, on top of a largest derotator error that already equals the 3 LSB tolerance.
     - medium
     - The gain is removed with the 7-digit form 2\ :sup:`17` + 2\ :sup:`15` − 2\ :sup:`12` − 2\ :sup:`9` −
       2\ :sup:`6` + 2\ :sup:`4` + 2\ :sup:`2` = 159,188 at full width with one rounding, which is the exact
       product of the former multiplier.
     - ``derot`` (full-scale inputs, largest error 3 LSB, tolerance 3 LSB unchanged)
   * - 44
     - QUANT_SHIFT = 0 and y = (−8, 3). The planned closed form took the one's complement 7 of −8 as fitting at
       shift 0 and clipped to (−7, 3) instead of shifting to (−4, 2).
     - low
     - Shift 0 is tested on the parts themselves (−7 ≤ y ≤ 7). The closed form is used for shifts of 1 and
       more, where it is exact.
     - ``detect_quant0`` (noise of 4 LSB rms at QUANT_SHIFT = 0, triggers exact against the model)
   * - 45
     - The optional reduced-precision metric needs 11 products in the 8-cycle slot against 7, and its error
       reaches 2\ :sup:`−5.5` of \|P\|² at T = 0.01 instead of the stated 2\ :sup:`−10`.
     - low
     - Not taken. The metric keeps its exact comparison with one 17 × 17 multiplier.
     - ``detect_preamble`` (2,000 metric boundary vectors)
   * - 46
     - HDR_TIMEOUT = 0 and a trigger taken in TRACK while packet k waits for its header result. The result is
       lost or carries another packet number, so nothing closes packet k. Packet k + 1's tones wait behind
       packet k's record in the egress, its buffers fill and it overruns, and after three more detections the
       next id is k, whose slot never frees. No record leaves the output again and COMMIT_PENDING never clears.
     - critical
     - The waiting packet has its own buffer rule. It is closed with HEADER_TIMEOUT when a newer packet's LTS2
       window has been captured without its result, and with HDR_TIMEOUT = 0 also when the newer packet is
       aborted in ACQUIRE or TRAIN without a candidate to promote. The rule is stated in Header result and in
       the cause table of the interface specification.
     - ``seq`` (lost and foreign result with HDR_TIMEOUT = 0 and a trigger in TRACK, closed at the newer
       packet's LTS2 and when the newer packet is not confirmed, random takes closed at the newer LTS2),
       ``late_header_lost``
   * - 47
     - A decoder slower than the next preamble, with windows H and H + 1 of packet k captured before a take in
       TRACK. The equalizer holds symbol H in readout because packet k's limit is not final, and window H + 1
       holds the other buffer, so packet k + 1 overruns at its LTS1 or LTS2 and is lost.
     - high
     - At the take the waiting packet's equalizer limit becomes final at H, so the equalizer drops symbol H and
       later ones and frees their buffers, each after its transform (at most 5,201 cycles, less than N
       samples). END is decided from a separate result-accepted flag. The FFT cannot free only the windows at or
       beyond a limit (``seq_fft_abort`` drops the whole packet and is tied to its record), so that would need a
       change of the FFT and was not made.
     - ``seq`` (slow decoder after windows H and H + 1, limit final from the take, no END at symbol H − 1),
       ``mgo_seq_chk``, ``late_header_end``, ``late_header_preempted``, ``late_header_overrun``
   * - 48
     - A result with L = H accepted for the waiting packet before its symbol H − 1 is equalized. The packet stays
       open, but the next take in TRACK is allowed in the following cycle, while the interface specification
       said that triggers are ignored until the waiting packet is closed. A model built from it counts
       detections differently from the RTL.
     - medium
     - The interface specification now states that a take in TRACK is allowed from the cycle after the waiting
       packet's result is accepted or its close is decided, and that such a packet finishes like any older
       packet in the back end. The RTL is unchanged.
     - ``seq`` (take allowed while an accepted packet finishes its header symbols)
   * - 49
     - The interface specification called the first symbol after the header symbol H+1 while numbering the
       header from 0 to H − 1, so a verifier would accept tones of symbol H before the result. The sequencer
       document said that a result is accepted only for the front packet, against its own waiting-packet rule.
     - low
     - Symbol H is used throughout, symbol numbering from 0 is stated, and the acceptance rule names both the
       front packet and the waiting packet.
     - Document change only
   * - 50
     - A packet closed or refused while it is still on the air. Its data blocks are quiet for the DC estimator,
       become trusted, and the next packet removes the mean of another packet's data (6.4 dB median loss at
       30 dB).
     - high
     - Every block counts its loud samples (either part at 8·2\ :sup:`QUANT_SHIFT` or more after the detector's
       blocker), and a block with 8 or more is stored as loud and never used.
     - ``detect_dc_refused``
   * - 51
     - One rejected block moved to the older slot took its trust away, so the next packet, and the first packet
       after enable, fell back to the blocker's estimate, which holds the preamble (5.9 dB at 30 dB).
     - medium
     - Only a trusted block moves to the older slot. At a take the order is the newest block if trusted, the
       older block, a young or rejected newest block, then the blocker's estimate.
     - ``detect_dc_step``, ``detect_dc_quiet``, ``detect_reset_cfg``, ``dc_tone_256``, ``dc_tone_1024``
   * - 52
     - The held DC follows the requested gain step, so a front end whose real step differs by 0.5 dB leaves
       about 1.0 dB of loss at a DC of 466 LSB and 30 dB, and a DC that enters partly before and partly after the
       gain stage cannot be followed by either AGC_CFG.DC_GAIN setting.
     - medium
     - Stated as a limit of the ingress. Re-estimating from whole preamble periods after the AGC span needs a
       window inside the short preamble after the last settle, which the sequencer does not provide.
     - None, listed as a known issue
   * - 53
     - With the settle delay at 511 or 512 samples (L = W = 128 and HOLD_COUNT 254 or 255) a block might never
       be trusted.
     - low
     - Not a fault: the age reaches 512 on the sample that completes the next block, and promotion comes before
       the store. The order is stated in the detector document.
     - ``detect_dc_long``
   * - 54
     - The plan did not say whether a clear keeps the guard flag. If it did not, the clear at the end of a gain
       restore would drop the guard after every packet with AGC steps.
     - low
     - A clear leaves the guard flag as it is, and the detector document says so.
     - Every detector unit run, whose model follows the clears exactly
   * - 55
     - The receiver is back in LISTEN while the egress still drains the last packet's tones under backpressure, so
       the tone FIFO's macros are enabled in listen and the macro listen check fails (``e2e_quad_macros``, ready
       probability 0.7).
     - high
     - The listen rule for the egress macros applies while the egress is idle and no tone arrives. Draining a
       packet's tones is that packet's output, not listening, and the egress, power and synthesis documents say so.
     - ``make test-top_macros``, ``make test-listen_power``
   * - 56
     - The egress proof's environment bind named the behavioural array, which does not exist in a build with the
       SG13G2 macros, so the macro builds would not elaborate.
     - high
     - In a macro build the bind takes the FIFO checker's copy of the queue.
     - ``make test-top_macros``
   * - 57
     - The plan kept the flop FIFO beside the RAM FIFO with no user and compared the new FIFO against it, a second
       version of the design as the expected value.
     - high
     - The RAM FIFO is the only ``mgo_fifo``, its test compares against a reference queue, mutant row M65 left the
       table with its line, and rows M71 to M75 were drawn on the new lines.
     - ``make test-fifo``, ``make mutants``
   * - 58
     - Synthesis, timing, the flop-domain table and the listen-power test accepted only single-port macros, so
       ``make synth`` would not find the two-port Liberty view.
     - medium
     - Their globs, patterns and probes take both kinds.
     - ``make synth``, ``make listen-domains``, ``make test-listen_power``
   * - 59
     - A cycle comparison of the FIFO's head while it is empty fails on correct logic.
     - low
     - The head is compared only while ``pop_valid`` is high.
     - ``make test-fifo``
   * - 60
     - The third deliberate fault of ``make formal-faults`` still applied to the retired flop FIFO, so it no longer
       reached the proof.
     - low
     - The fault is aimed at the RAM FIFO's read address.
     - ``make formal-faults``
   * - 61
     - The checker rule that the pointer difference equals the count fails at depth 3 and when full.
     - low
     - The difference is taken modulo the depth, one bit wider.
     - ``make test-fifo`` (3-entry lane)
   * - 62
     - The macro's address and data pins need 0.28 to 0.38 ns of hold at the fast corner, more than a flop's clock-
       to-output, which the plan's cell count left out.
     - low
     - Left to the layout flow's hold repair (−0.14 ns on the write address before repair in OpenSTA).
     - None yet, no egress layout has run
   * - 63
     - A DC offset that moves by 500 to 4,000 LSB while the receiver is disabled still gives a false take after the
       enable, because only a reset restarts the settle count.
     - medium
     - Stated as a limit. Setting CTRL.SOFT_RESET after a retune restarts the settle. A restart at enable needs a
       qualifier from the sequencer.
     - None, listed as a known issue
   * - 64
     - A loud-part step limit in listen made a DC step of 4,000 LSB settle linearly (1,852 samples of loud blocks
       against 1,054), so packets got the old estimate for longer.
     - medium
     - The step limit applies only while the receiver is busy and during the guard after a packet.
     - ``detect_dc_step``, ``detect_tail``
   * - 65
     - With the DC ahead of a stepped gain (+10 dB, DC 1,600 − 960j), the gain restore after every packet gives a
       false take in 20 of 20 runs.
     - medium
     - At the first quiet sample after a take, the blocker is loaded with the block estimate that the take handed
       to the ingress, which was measured at listen gain.
     - ``detect_tail`` (the reload, without a gain step)
   * - 66
     - A packet within 2^DC_SHIFT samples of reset that falls back on the blocker's estimate carries 111 to 159 LSB
       rms of its preamble, against 77 to 101 before.
     - low
     - Stated as a limit.
     - None, listed as a known issue
   * - 67
     - A DC_SHIFT commit from 10 to 6 in listen leaves the settle count above the new end, so the loud step stays
       off until the next reset.
     - medium
     - A sticky settled flag ends the settle.
     - ``detect_dc_shift_commit``
   * - 68
     - A new clock gate for the settle count would be missing from the listen-power flop table.
     - low
     - No new gate. The table is regenerated from the netlist with ``make listen-domains``.
     - ``make test-listen_power``
   * - 69
     - The plan's configuration asked for TIMING_ADVANCE 64 at N = 512 and 1,024 with CP = 128 and 128 at CP = 256,
       which the 6-bit field writes as 0, so its figures did not describe the block.
     - high
     - The configuration caps TIMING_ADVANCE at 63 and its figures were measured again with the cap.
     - ``finetime_span1024``, ``acq_cp4_1024_0db``, ``acq_cp4_1024_20db``
   * - 70
     - Without a leading-edge search for spans, a first path of 0.3 at delay 0 before a path of 1.0 at delay 16 (N
       = 128, CP = 32, W = 8) gets windows up to 4 samples after the first path in 4 of 8 positions.
     - high
     - The edge is searched back from the kept span's newest position over W − 1 + HISTORY_DEPTH positions, with
       the limit from the span's largest single result. A first path more than D' − W + 1 samples before a stronger
       one can still be missed, which is listed.
     - ``finetime_span128``, ``finetime_span1024``, ``leading_edge_span_128`` (failing, listed) and
       ``leading_edge_span_1024``
   * - 71
     - With TRACK, a −20 dB gain step 2 to 23 samples into a peak's window drops that peak by more than an octave,
       TRACK refuses it, quiet passes 5L/4 and a span inside the short preamble is kept.
     - high
     - Any crossing near the period resets quiet whatever its level, a burst of crossings cannot keep quiet open by
       itself, and the later-peak level rule is 1.5 octaves below the largest accepted level.
     - None with a gain step; ``perf_dc_1024_30db``, ``perf_loss_128_cp8_0db``
   * - 72
     - SP_THRESHOLD 0x0C00 of the dispersive configuration also set the per-result candidate test, so a candidate
       on noise confirmed almost surely within 256 results and preempted the packet in flight.
     - medium
     - The candidate threshold and the exception for the packet's own preamble are scaled by the short-preamble
       span.
     - ``finetime_candidate`` (reset settings only)
   * - 73
     - The running sums added the candidate's magnitude while the history recorded 0 for candidate results, so the
       short-preamble sum grew without bound and every period became a peak.
     - high
     - Each sum adds exactly the gated value that enters its history, and a checker asserts that each sum equals
       the sum of its history.
     - ``finetime_metric`` and the checker in every simulation
   * - 74
     - A start during the update that forms a sum minus its leaving value could leave a stale or wrapped sum.
     - medium
     - Start has priority over the update and clears the stage flags, sums and bases.
     - The span-sum checker in every simulation; no directed run
   * - 75
     - The register text left FT_SPAN out of the shadow range and 0x04C in the register-map test's unmapped list,
       and the ID was not raised for a new register.
     - low
     - Text and test fixed. The ID stays at 1.0, because no release has been named yet and the first release holds
       FT_SPAN.
     - ``cfg``
   * - 76
     - The plan dropped the issue's size and slack figures.
     - medium
     - Measured and listed: fine timing is 158,499 cells in ``make synth`` with 0.23 ns of setup slack, against
       40,000 cells and the 1.9 ns unit margin.
     - ``make synth``
   * - 77
     - The soft-reset request was the decode ``soft_q == SoftHold`` of a two-bit state. The move from SoftSync
       (11) to SoftIdle (00) passes through 10 when bit 0 falls first, and that pulse on the core synchronizer's
       asynchronous input can reset the receiver again after its input has reopened.
     - high
     - The request is its own flop in ``mgo_cfg``, set and cleared with the moves into and out of SoftHold, and it
       enters ``mgo_reset_sync``, which alone combines reset sources. No other reset or clock-gate enable hazard
       was found: every gate is the latch-based ``mgo_clock_gate``, whose output is held low while its latch is
       open.
     - ``make elab`` (reset sources), ``cfg``, ``soft_reset_traffic``
   * - 78
     - In scan mode every asynchronous reset came from a synchronizer flop or the soft-reset decode, so a scan
       shift could reset thousands of flops and no reset pin was controlled from ``rst_n``.
     - high
     - ``mgo_reset_sync`` takes ``test_en``. It then drives its output from ``rst_n`` and masks the soft-reset
       request.
     - ``reset_sync``, ``scan_reset``
   * - 79
     - A trigger on noise in a header wait after an attenuating step (packet A 10 dB above the AGC target,
       −10 dB held, QUANT_SHIFT 5, DC_SHIFT 6) was blamed on the quantizer shift alone. The loud steps of A's
       data leave the DC filter 0.2 to 3.7·2\ :sup:`QUANT_SHIFT` per part away from the DC at A's end, and
       a take in TRACK keeps the front end open, so no reload follows. The plain filter decays that offset and
       the metric triggers on it 62 to 78 samples after A in 9 of 16 seeds of a blocker and metric model, and
       in 11 of 16 with the planned shift, which cannot remove an offset because the metric does not depend
       on scale.
     - high
     - The DC filter holds the DC that the ingress removes for as long as the packet waits for its header
       result. In the same model no wait triggers (0 of 16), and a packet B 4 to 188 samples after A triggers
       56 to 68 samples after its own start. The quantizer shift that follows the held gain stays for its own
       reason: quantized white noise of 0.35, 0.3 and 0.25 LSB after the shift triggers 3, 32 and 528 times per
       10\ :sup:`6` samples against 0 from 0.44 LSB up, and with the blocker held but the shift left at
       QUANT_SHIFT a held step of −12 dB on a noise floor of 1 LSB gives 14 trigger events in 39,600 wait
       samples of the detector testbench.
     - ``agc_held_wait``, ``detect_hdr_wait``, ``detect_hdr_wait_12db``
   * - 80
     - The halves check stores a fresh mean that is off by up to 1·2\ :sup:`QUANT_SHIFT` per part, when the
       contamination falls into one half. With that error on both parts and listen noise of 1 LSB after the
       shift the plateau metric is 0.25, at the reset threshold, which can cost one more false detection after a
       close pair of packets.
     - low
     - None. Halving the limit would reject a clean fresh mean in about 29 % of windows at a listen noise of
       2 LSB after the shift (the half means then differ by 0.71 LSB rms per part), and each rejection costs a
       false detection after a DC change.
     - Accepted, no test
   * - 81
     - A derotator output fixed at half the input scale doubles the rounding step of the derotator and the FFT
       and quarters the pilot values while the FFT exponent is zero. By a model of those steps, N = 1,024 at
       0 dB with 2 LSB rms of noise per part would lose about 3.2 dB against the model (about 0.17 dB at the
       input scale), N = 128 at 0 dB with 8 LSB 1.96 dB (0.06 dB), and 2 LSB at 30 dB 0.48 to 0.51 dB (0.13 dB).
     - high
     - Fine timing chooses the scale per packet from its 16 scale samples: the input scale below E\ :sub:`16` =
       2\ :sup:`22` (362 LSB rms per part), half scale above. A quiet packet keeps the arithmetic it had before
       the 17-bit DC removal. The line shift, the noise division and the estimator's noise shift follow the flag.
     - ``derot`` (both scales, a change between two strobes), ``finetime_scale`` (60 and 9,000 LSB),
       ``chanest`` (both scales); the loss at 2 to 8 LSB of noise has no run yet
   * - 82
     - A configuration rule asked for at least 16 LSB rms of input noise per part to meet the loss target, which
       rewrote the customer's target from the results of a model.
     - medium
     - The rule is not in the interface specification. The loss that the pilot values' rounding causes at low
       levels today is listed in the README's known issues.
     - No run; the figures come from a model of the pilot values
   * - 83
     - With a fixed half scale, a packet below 362 LSB rms per part would have reached the correlator line at
       half its size, which halves the reduced samples where the shift was zero.
     - low
     - Fixed by finding 81: such a packet stays at the input scale, and a loud one uses the line shift
       s\ :sub:`0` − 1, so the reduced samples are the input over 2\ :sup:`s_0` at either scale.
     - ``finetime_scale``, ``finetime_corr``
   * - 84
     - The design notes counted FFT stage-0 halvings of a full-scale rotated window at half scale as two, where
       at most one occurs with no DC, and overstated the capture's largest magnitude estimate.
     - low
     - Neither figure entered the documents. The FFT document's halving table bounds every stage.
     - ``fft`` (full-scale windows)
   * - 85
     - With M\ :sub:`sp` = L = 16 no segment waited, yet a crossing on the guard one period after the last full
       peak is still taken now and then, and its segment holds guard products. The restart test rejects such a
       segment only 30 to 46% of the time, because κ from a crossing near the threshold gives 7σ of 1.7 to
       2.2 rad, against the 97% the plan claimed. In 40,000 packets at 26 dB, 3 guard crossings were added,
       none restarted, and the coarse error was 1.8·10\ :sup:`−4` to 3.4·10\ :sup:`−4` turns per sample.
     - medium
     - One more segment waits than the window geometry needs, Q = ⌊(M\ :sub:`sp` + W\ :sub:`sp` − 2)/L⌋ + 1,
       and the coarse-products rule of the interface counts the preamble less Q + 1 periods. Guard crossings
       no longer rely on the restart test.
     - ``finetime_coarse_taps``, ``finetime_taps`` and every other fine-timing run through the model of the
       line. No run provokes a guard crossing at M\ :sub:`sp` = L.
   * - 86
     - The plan formed the log of κ as code(SP_THRESHOLD) + v − 16·1024, which is 9 octaves off with
       ``mgo_finetime_code`` (code = 1024 (e + m) − 9·1024). It also gave the precision of the bound as 6% of
       σ, but κ from the level is 0.3% to 11% low at 0.996, so σ can be up to 5.8 times larger, and the
       blend bound at L = 32 and 24 dB is up to about 2.4·10\ :sup:`−3` turns per sample, not 4·10\ :sup:`−4`.
     - low
     - The unit forms −1024 log\ :sub:`2` κ as 13,312 − code(2\ :sup:`6`·SP_THRESHOLD) − v with the
       mantissa part that code() leaves out added to the threshold's code, never overestimating κ. The
       Fine timing document states both errors, and its Limitations give the corrected blend bound.
     - ``finetime_coarse_second``, ``finetime_coarse_taps`` (every restart decision against the rule in double
       precision)
   * - 87
     - A level floor for later short-preamble peaks (the span noise floor F\ :sub:`n`) cuts the preamble's own
       peaks on dispersive channels at L = M\ :sub:`sp` = 32, because the preamble and a span mean of noise are
       only about 2 standard deviations apart. With RMS spread 16 at N = 512 only 70 of 100 windows were in the
       CP, and at N = 256 53 of 100 packets ended in NO_LTS.
     - high
     - No level floor. The chain of peaks ends when the detector's lag-L metric finds the input aperiodic, and
       a later peak is refused where the detector flags it aperiodic (finding 99).
     - ``finetime_chain_end``, ``span_noise_tail_512`` and ``span_bpsk_period_256``
   * - 88
     - Replacing a kept span only by a later single result 2.25 times its strongest keeps wrong spans on CP/4
       channels: at N = 512 and RMS spread 16, 26 of 100 windows were early, 12 of them inside the short
       preamble.
     - high
     - Withdrawn. Any larger eligible span replaces a kept one until the window is released. A span of LTS1
       content that beats the first paths' span on a CP/4 channel is listed.
     - ``finetime_span_replace``, ``lts_span_kept_peak_512``
   * - 89
     - A limit of ⌊9L/4⌋ results on the gap between peaks breaks the chain at every gain step after the
       confirmation, because a step hides at least SETTLE + K\ :sub:`sp` results. At N = 128, L = 32 and a step
       at packet sample 200, the next tested peak was refused and the search ended in NO_LTS.
     - high
     - No gap limit. Any number of peaks may be missed while the chain is open, and untested results with
       unknown flags neither close nor extend it.
     - ``finetime_gain_step``, ``agc_step_in_preamble``
   * - 90
     - At 3 dB on AWGN with L = 16 and the dispersive settings, a level floor after one missed peak ended the
       chain early, so 4.3% of packets ended in NO_LTS.
     - high
     - As finding 87. The detector's metric stays periodic through the preamble at 3 dB.
     - ``perf_detect_128``, ``perf_detect_1024``
   * - 91
     - With the chain rule reusing the confirmation count and the gain-step mask gating it, the NO_LTS bound
       stretched by every untested result, and a mask lasted until the front end accepted the step, which has
       no stated limit.
     - medium
     - The chain counts every result since the confirmation. A result is hidden only while its step has been
       busy for fewer than SETTLE + K\ :sub:`sp` samples, and the interface states both bounds with that term.
     - The fine-timing checker in every simulation, ``finetime_track_no_lts``
   * - 92
     - A gain-step mask after the confirmation with a later-peak limit of ⌊9L/4⌋ ended the chain at the step
       (NO_LTS, or PREEMPTED by the packet's own preamble).
     - high
     - As finding 89.
     - ``finetime_gain_step``, ``agc_step_in_preamble``
   * - 93
     - During a gain-step mask the LTS test became eligible inside the short preamble, a crossing there was kept
       and the window was placed inside the preamble.
     - medium
     - LTS results are eligible only 2L + 2 results after the last hidden result, and with TRACK not where the
       detector's flags are known and periodic.
     - ``finetime_gain_step``, ``agc_step_in_preamble``
   * - 94
     - A gain step whose ``gain_ready`` is withheld stalled the confirmation count and NO_LTS without limit.
     - medium
     - Results count again once the step has been busy for SETTLE + K\ :sub:`sp` samples, so NOT_CONFIRMED comes
       at most STEP_LIMIT × (SETTLE + 2K\ :sub:`sp` − 1) samples late.
     - The fine-timing checker (hidden results per busy stretch); no directed run with ``gain_ready`` withheld
   * - 95
     - Holding NO_LTS for only L results after the last hidden result left the chain one grid point, so a missed
       peak there ended the search.
     - low
     - The hold is 2L + 2 results.
     - ``finetime_gain_step``
   * - 96
     - The count of settled samples had no start value.
     - low
     - It is loaded saturated at reset and at ``seq_ft_start``, so samples before the start count as settled.
     - ``finetime_gain_step``
   * - 97
     - With TRACK, LTS results flagged periodic are refused, but the detector's flag at the LTS1 head still holds
       W\ :sub:`det` − G − M\ :sub:`lts` preamble products. At N = L = 128, G = 32, M\ :sub:`lts` = 32 and
       W\ :sub:`det` = 128, only 120 of 200 packets at 30 dB were received (47 late windows, 33 NO_LTS).
     - high
     - The interface requires DET_CFG.WINDOW ≤ G + M\ :sub:`lts` with TRACK, and the Limitations of the fine
       timing document were corrected.
     - None yet. A top-level run at N = L = 128 with the largest allowed window at 30 dB has to be added
   * - 98
     - With DC_GAIN, a DC offset ahead of the gain and a −16 dB step in the preamble, the detector's blocker keeps
       the pre-step DC, which is periodic at lag L. The chain closed 364 to 525 samples after the preamble
       instead of about 40, and the LTS1 head was refused in 2 of 3 packets.
     - medium
     - The blocker holds the DC that the ingress removes on every sample strobed while a step or restore is busy
       and on the first busy sample strobed after it (Detector document, section Algorithm). Scaling the
       blocker by the step did as well in the model but needs a multiplier, and flags held unknown after a step
       left the chain open for up to SEARCH_TIMEOUT.
     - ``agc_dc_step_track`` (16 of 16 packets placed, every RTL window equal to the model's) and
       ``detect_gain_step_dc``
   * - 99
     - With TRACK at 0 dB the preamble's detector metric lies at THRESHOLD, so later peaks whose flags were known
       and not periodic were refused. In ``perf_loss_128_cp8_0db`` (N = 128, CP 8, L = 64) the chain of one
       receiver stopped after two peaks, an LTS crossing on preamble content was kept and the packet ended in
       OVERRUN. ``acq_overrun_128_0db`` placed a window 347 samples early the same way.
     - high
     - A later peak is refused only where its flags are known and aperiodic (below REARM_THRESHOLD). The LTS
       test still refuses results flagged periodic, because refusing every result that is not aperiodic also
       refuses the LTS1 head while the detector window holds preamble products. The cost is on long channels,
       where crossings on the channel's tail can extend the chain (see the Limitations of the Fine timing
       document).
     - ``perf_loss_128_cp8_0db`` and ``acq_overrun_128_0db``
   * - 100
     - The hold was first planned with a flag set by a strobe that finds the step busy. At AGC_TIME.SETTLE = 0
       the step is busy for two cycles and ends when the removed DC changes. At 8 MS/s or less with a front end
       that is ready at once, no strobe falls in that time, so no sample loaded the new DC and the blocker kept
       the DC from before the step.
     - medium
     - The flag is set in every cycle in which the step is busy and cleared by a strobe while it is not, so the
       first busy sample after the busy time is held whether or not a strobe fell inside it. The checker keeps
       its own flag by the same rule and asserts the design's against it.
     - ``detect_gain_step_slow`` (one sample every 16 cycles, handshake 6 cycles after a strobe, fails with the
       first flag) and ``detect_gain_step_settle0``
   * - 101
     - The hold was specified from the request to the first sample after the settle time. That left open
       whether the sample strobed in the request cycle is held, which sample ends the hold at
       AGC_TIME.SETTLE = 0, and from which sample the quantizer shift of a step applies. The reference model and
       the planned RTL differed at both ends of the hold and at the shift.
     - low
     - The Detector document (section Algorithm) now states per strobe which samples are held and which of them
       load the DC from before the step, and that the shift applies from the sample strobed in the cycle after
       the handshake. The Interface specification (Gain steps) states the same in accepted samples.
     - ``detect_gain_step_dc``, ``detect_gain_step_settle0`` and ``detect_gain_step_slow`` compare d after every
       sample and the flags of every sample with a model that takes both boundaries from the Detector document,
       and the top-level reference model follows them too
   * - 102
     - The planned unit testbench stepped the input from the handshake, before the removed DC changes, which no
       front end within the interface does. It also dropped ``seq_x_front_en`` in the cycle of the restore, so
       the restore samples would have been quiet instead of held.
     - low
     - The testbench acts as the ingress. The input steps from a sample strobed two or more cycles after the
       handshake, with a set delay in samples, and ``seq_x_front_en`` stays high until the cycle after the
       restore has settled.
     - ``detect_gain_step_dc`` (input stepped four samples after the removed DC, restore samples held while
       busy), ``detect_hdr_wait`` and ``detect_hdr_wait_12db``
   * - 103
     - A candidate still pending when the front packet enters TRACK is dropped, and the second hit comes one
       period later. For a real packet whose trigger falls uniformly over the front packet's TRAIN with a hit in
       every period, the share confirmed in time falls from about 66% to 18% at N = 128, L = 64 and from 94.5%
       to 88% at N = 512, L = 32. The front packet then continues, as with a collision.
     - medium
     - Not fixed. Keeping the candidate alive into TRACK needs new sequencer, equalizer and egress rules for a
       front packet closed in TRACK, so the cost is stated in the fine timing document's Limitations and as a
       known issue.
     - None, listed as a known issue
   * - 104
     - A gain step inside the candidate's window cuts it into parts that cannot pair across the untested
       stretch. At CONFIRM_PERIODS 3 with L = M\ :sub:`sp` = 32 and a step 33 to 73 counted results after the
       pulse, some phases of the period had no pair before the fail.
     - low
     - ``ft_seq_candidate_fail`` also waits until 2L + 1 results have passed since the last result whose
       candidate test was not made.
     - ``finetime_candidate_step``, checker property ``a_candidate_fail``
   * - 105
     - The Preemption candidate section said that untested results do not count towards CONFIRM_PERIODS × L,
       while the Gain steps rules and the RTL leave out only hidden results, so a checker written from it
       expects the fail later.
     - low
     - The section says that hidden results do not count, that every result moves the hit bits on by one, and
       that an untested result enters them as no hit.
     - Checker property ``a_candidate_fail`` in every unit and top-level run, ``finetime_candidate_step``
   * - 106
     - The Limitations figures for the candidate did not say that they were taken with a window of 4L results,
       and left out the worst cases measured: 199, 160 and 102 of 200 real candidates at CONFIRM_PERIODS 3
       (RMS spreads 4, 8 and 16), and 54.6% and 74.7% of candidates on noise and on training content confirmed
       at L = M\ :sub:`sp` = 16 with SP_THRESHOLD 0x2000.
     - low
     - The figures give their window, the values at CONFIRM_PERIODS 3, the L = 16 figures at 0x2000, and those
       with SP_TAPS kept at 64.
     - None, side calculation (not a ``make`` target)
   * - 107
     - The interface's rule on coarse products counted from the trigger. A packet started by a preemption
       starts at the candidate's confirmation, up to 2L + 10 samples after its estimate, so at L = 128 and
       N = 1,024 it can get no coarse refresh.
     - low
     - The Coarse products rule counts such a packet from the confirmation.
     - ``preempted_acquire`` (B, started by a preemption, ends within 0.5 dB of the model)
   * - 108
     - At N = L the LTS and the cyclic prefixes of the data repeat at lag L, so a candidate hit on that content
       has a partner, while the text said that such crossings have none except by chance.
     - low
     - Not fixed. The Preemption candidate section, the Limitations and the known issues state it.
     - None, listed as a known issue
   * - 109
     - The Limitations said that no EDGE_FRACTION separates the first path from the results before it in
       ``span_noise_tail_512``, where 74 or 75 would.
     - low
     - The text says that no single EDGE_FRACTION does so across channels and cites the side calculation's
       figures.
     - ``span_noise_tail_512`` (known failure, receiver 0 packet 2)
   * - 110
     - The header-wait candidate was first planned to be dropped when its packet ended with a result of length
       H or its last window. A real packet whose result came between its trigger and its confirmation was then
       started only after the detector clear, or lost at a short preamble. In ``late_header_end`` (seed 56)
       with the newer preamble cut to 4 or 5 periods it ended NOT_CONFIRMED, where a take at the trigger
       received it.
     - high
     - The candidate outlives its packet. The packet finishes in the back end, the receiver goes to LISTEN with
       the front end running, and the candidate's confirmation starts it, or its failure ends the front end
       with the restore and the clear. A confirmation in the cycle of the packet's end starts it as well. The
       interface states the start delay of such a packet.
     - ``make test-seq`` (result L = H while the candidate searches, failure and host abort after the end,
       confirmation with the last window and with the result), checker properties ``a_cand_keep``,
       ``a_cand_linger`` and ``a_release_no_cand``, ``late_header_end`` and ``track_lag_128``. The review's
       stimulus, a variant of ``late_header_end`` that is not committed, receives both packets at 5 periods and
       loses the newer one at 4 periods, because two hits start it 97 samples after its trigger (listed as a
       known issue)
   * - 111
     - An overrun in the header wait while the candidate waited for its estimate, or in its
       ``seq_ft_candidate`` cycle, closed the packet with HEADER_TIMEOUT or OVERRUN, where the specification
       takes the newer packet for any pending candidate.
     - low
     - Any pending candidate that does not fail in that cycle turns the overrun into the take. The estimate of
       a candidate taken before it arrives is loaded when it comes.
     - ``make test-seq`` (overrun before the estimate and while searching), formal property ``f_overrun_take``
   * - 112
     - A candidate failure in the cycle of a front abort cause started the failed candidate as a new packet.
     - low
     - The failure is applied first in every state, and the interface has a row for it.
     - ``make test-seq`` (failure with an overrun and with a header error), formal property ``f_fail_first``
   * - 113
     - A take in TRACK on an overrun started a window drain, which no window end would finish, so the front
       gate could stay open in LISTEN for up to 1,282 samples.
     - low
     - The take on an overrun starts no drain.
     - ``make test-seq`` (front gate closed after the packet taken at an overrun ends), formal property
       ``f_overrun_no_drain``
   * - 114
     - The Sequencer document said that ``seq_det_hdr_wait`` stays high while the wait's candidate searches, and
       that the overrun in the header wait means that symbols H and later hold both buffers. The first is false
       after an accepted result above H, and the second with the output stalled, where symbol H − 1 still holds
       one.
     - low
     - The texts say that the wait ends with the accepted result, that any overrun in the wait takes the newer
       packet for both reasons, and that the 5,201-cycle bound holds with the output ready.
     - None, text only
   * - 115
     - The texts of the header-wait candidate assumed a confirmation on one hit, up to one period after the
       trigger. With the confirmation on two hits one period apart it comes up to 2L + 10 samples after the
       trigger's estimate.
     - low
     - The interface and the Fine timing document give the two-hit figures. No checker property ties a
       candidate in TRACK to the header wait, so the drop of a candidate at the entry to TRACK (finding 103)
       can still be changed.
     - ``late_header_end``, ``late_header_preempted`` and ``agc_held_wait`` on the two-hit RTL
   * - 116
     - At L = M\ :sub:`sp` = 16 with the settings for dispersive channels the chain takes crossings on the guard
       14 samples apart, and Q = 2 holds back only two of them. At 20 and 30 dB a guard segment has κ\ :sub:`S`
       of 0.5 to 0.7, above half the sum's, and its own low κ widens its bound to about 2 rad, so it is added. In
       84 of about 1,985 packets at 30 dB a segment at least half guard was added, 14 of them with a refresh
       inside LTS1, and the model's SNR fell by up to 9.4 dB. The Limitations called the set-aside the usual case.
     - high
     - A segment is also set aside when κ\ :sub:`S` < 15κ\ :sub:`A`/16 and κ\ :sub:`S` < κ\ :sub:`A` − 5
       √((1 − κ\ :sub:`A`\ :sup:`2`)/(2n\ :sub:`S`)). The Limitations give the side calculation's figures,
       and that a new preamble 15 dB or more weaker than the sum is now set aside and lost.
     - ``coarse_guard_segments_16`` (L = M\ :sub:`sp` = 16, 30 dB, coarse words against the preamble's own
       products), ``finetime_coarse_taps`` and every fine-timing unit run (verdicts against the model)
   * - 117
     - With AGC_CFG.DC_GAIN clear the packet DC estimate is not scaled with a gain step, so a −27 dB step in
       mid-preamble leaves a DC error about as large as the signal in every later product. The post-step
       segments then restart the sum and refresh from it: 8 to 21 of 400 packets at L = 16, 20 and 30 dB,
       with coarse errors up to 2.6·10\ :sup:`−3` turns per sample, beyond 1/(2N) at N = 256.
     - high
     - Every segment carries a flag for products whose result a gain step keeps from the short-preamble test,
       and the sum the flags of the segments it took or set aside. A departing segment with either flag set is
       set aside instead of restarting the sum. A level gate was not used, because it loses a second preamble
       10 dB weaker than the first.
     - ``finetime_coarse_second_step`` (a departing second preamble after a step is set aside and the sum
       kept), ``finetime_scale`` and ``finetime_gain_step`` (verdicts against the model), checker
       ``a_restart_clears`` (the flag clears with the sum). No top-level run sets DC_GAIN clear with a step
       after the first refreshes
   * - 118
     - code() is linear below 1,024, so u = code′(F) − code′(m) is wrong once m is below 1,024 (\|S\| below
       about 622 in input units squared). At 4 LSB of noise per part a segment of κ 0.2 against a sum of 0.5
       gave u = 1,422 where 2,378 is exact, and was not set aside.
     - low
     - u = code′(2\ :sup:`10` F) − code′(2\ :sup:`10` m), which reuses the code of 2\ :sup:`10` F that Γ
       needs. The Fine timing document gives the range in which the stated precision holds.
     - ``finetime_scale`` (a level of 60 LSB, verdicts against the model). No run goes below m = 1,024
   * - 119
     - The CORDIC magnitude's truncation and the floor of E\ :sub:`b` move F − m by up to about 4 units
       where it is only 40 to 240, near κ = 1 where 7σ meets the floor, so the bound can be about 8% low. The
       document stated 3% and the plan a testbench band of 0.95 to 1.05.
     - low
     - The Fine timing document states about 8% from these terms, and the unit testbench accepts either
       outcome between 0.9 and 1.1 of the bound.
     - Every fine-timing unit run (verdicts against the model within that band)
   * - 120
     - The plan started the head's CORDIC at stage 11, while main's test started at stage 10 before the line had
       shifted, and did not say when a registered restart acts or that a set-aside still moves the line. Acting
       on the restart at decision time would drop S\ :sub:`j` and keep S\ :sub:`j+1`, one segment off the model.
     - low
     - The head is taken at stage 12, after the line has shifted. A restart acts at the move of e\ :sub:`j`,
       S\ :sub:`j` enters the line and is cleared with it, and S\ :sub:`j+1` is discarded. A set-aside moves the
       line. The Fine timing document and the checker state each.
     - Checker properties ``a_test_after_shift``, ``a_verdict_at_move``, ``a_aside_keeps`` and
       ``a_restart_clears``, ``finetime_coarse_second`` and ``finetime_coarse_second_two_path`` (refresh count
       per peak after the restart against the model), ``coarse_second_preamble``
   * - 121
     - The range-shift rule compared the energy of the open segment, which exists only at the move, so a 48-bit
       adder would have stood before the shift that enables every sum. F can reach 2\ :sup:`47` once E\
       :sub:`S` reaches 2\ :sup:`45` with the carrier near 1/(2L).
     - low
     - A range shift also comes when F or E\ :sub:`A` reaches 2\ :sup:`46`, from registered top-bit checks,
       which keep E\ :sub:`S` below 2\ :sup:`47`. The line entries need no check.
     - ``coarse_overflow`` and ``coarse_clipped`` (sums through range shifts), ``finetime_scale`` (raw input
       beyond 16 bits), checker ``a_energy_bounds_line``
   * - 122
     - The plan counted about +4,300 generic cells and +8,500 after buffering for the energies and the test, where
       the squarer, the two constant multiplies and six code instances alone come to about 7,000 generic gates.
       The 240 new line flops would also have shared the strobes and select of the line's closest path.
     - low
     - The line energies have their own shift and halve strobes, the tail place of the line is decoded into one
       registered copy per part of each entry, and one coherence pipeline serves the head and the sum. The
       synthesis figures are quoted from ``make synth SYNTH_TOP=mgo_rx_core``.
     - ``make synth SYNTH_TOP=mgo_rx_core`` (fine-timing cells and slack, see the README)
   * - 123
     - With TRACK, a later peak passes when none of its last 2L results is aperiodic. After the preamble the
       detector's first aperiodic result comes about 3W\ :sub:`det`/4 results plus the channel's memory later,
       so with DET_CFG.WINDOW above 2L (allowed up to G + M\ :sub:`lts`) crossings on guard and LTS1 content
       still pass. At N = 512, L = 32, RMS spread 4 and W\ :sub:`det` 128, 92 of 300 windows landed in LTS2 with
       the rule as without it.
     - high
     - With TRACK the interface specification requires DET_CFG.WINDOW ≤ min(2L, G + M\ :sub:`lts`), and the
       Fine timing document gives the reach of later peaks as about max(L + W\ :sub:`det`/2,
       3W\ :sub:`det`/4) plus the channel's memory.
     - A configuration rule. No run uses a window above 2L with the rule in force, and the top-level runs that
       still set TRACK with L = 16 and the reset window of 64 are listed in the README
   * - 124
     - At N = 128 with CP = G = 32 and W = 8, a crossing one period after the preamble is admitted with L = 32,
       and it moves the LTS range past the LTS1 head: 493 and 475 of 500 packets at 3 dB with W\ :sub:`det` 32
       and 64. The known issues named only L = 16.
     - medium
     - The dispersive-settings row of the interface specification says that only L = 64 meets the detection
       target at N = 128, CP = G = 32, with the figures for L = 16, 32 and 64, and the Fine timing document's
       Limitations list them. A rule of the form L ≤ G − W + 1 is not stated, because L = 16 meets it and
       misses the target.
     - No run (reference-model side calculation, not a ``make`` target)
   * - 125
     - The counters of results since the newest periodic and aperiodic flags were to load at the start from
       lengths latched one cycle later, so the first detection after reset saw both flags at the start, and a
       change from L = 128 to 16 let an equality saturation count on and wrap.
     - medium
     - Both counters load saturated from the clamped L in the cycle that latches it, and saturate with ≥.
     - Checker ``a_chain_near_fresh`` (both counts full at the first result after every start; it fails in
       ``finetime_chain_near`` when the counts load at the start from the latched lengths),
       ``a_chain_near_limit`` and ``a_chain_near_gate`` in every fine-timing unit and top-level run
   * - 126
     - The Fine timing document counts detector flags from ``seq_ft_start``, while the model skipped the 16
       scale-sample results, so block and model could disagree on a peak within 2L of the start.
     - low
     - The model counts every result from the start, scale samples included.
     - ``span_rms8_256``, ``span_rms16_512`` and ``span_bpsk_period_256`` (block against model)
   * - 127
     - A DC residue at the detector's input of a third or more of the content's power keeps the lag-L metric
       above REARM_THRESHOLD after the preamble, so the refusal never acts and crossings pass until
       SEARCH_TIMEOUT.
     - low
     - Listed in the Fine timing document's Limitations.
     - No run (by reasoning). ``agc_dc_step_track`` holds such a residue for other reasons
   * - 128
     - The plan was written against an older base, and its documents no longer merged with the current fine
       timing (candidate module, header-wait candidate, coarse restart test).
     - low
     - The branch was merged with those changes before the RTL was written, keeping both sides' text.
     - ``make test-finetime`` and the top-level runs of the fine-timing chain
   * - 129
     - A departing segment that only the five-sigma rule sets aside was planned to restart the coarse sum, so
       that a new preamble 15 dB or more weaker than the current one is caught. At L = M\ :sub:`sp` = 16 with the
       settings for dispersive channels a guard segment then restarts the sum, later guard segments enter the
       empty sum untested and refresh the coarse word before the window is decided: N = 1,024, CP 128, guard
       256, RMS spread 8, 22 dB, the word ended 1.94·10\ :sup:`−2` turns per sample off and the window moved
       from +196 to +628 samples (1 to 4 of 1,000 packets per row in a side calculation with the reference model).
     - high
     - The change was not adopted. The five-sigma set-aside stays, and the loss of a much weaker new preamble is
       listed as a known issue.
     - None, the rule was not built
   * - 130
     - The unit run planned for packets taken with the blocker's estimate added bursts of 6,000 LSB outside the
       packets so that every block is loud. At DC_SHIFT 6 a 12-sample burst outside a guard moves d by about
       0.17 of its size and leaves an offset that triggers by itself, and the 1,024 quiet samples that a stored
       block needs after a busy span never occurred, so none of the probe's 20 takes was a packet.
     - high
     - The run has no bursts and its first packet 400 samples after reset, before the first block. The busy and
       gap settings keep every later take on the blocker's estimate, which ``check.py`` reports.
     - ``detect_hold_own`` (19 of 19 takes from the blocker's estimate, every packet detected, no other take)
   * - 131
     - The same run with a DC of (310, −170) ahead of its −10 dB step: with the hold gated, the restore returns
       the DC by about 242 LSB with neither a hold nor a reload after it, and the plain filter decays that step
       in view of the metric, so the run would fail its own rule of no take outside a packet.
     - high
     - ``detect_hold_own`` runs without a DC offset, and its rules on takes outside packets stay as they are. The
       weakness is measured in a probe with the DC and listed as a known issue.
     - ``detect_hold_own``. The probe is not a ``make`` target (README, Known issues)
   * - 132
     - The planned top-level test allowed one detection without a packet per receiver, summed over its rounds,
       after a probe seed had failed with one. That rule passes up to 4 of 12 packets each followed by a false
       detection, and its written reason covers random false alarms, not detections caused by the packet.
     - medium
     - The top-level test of the same input keeps the rule of no record other than each packet's end record. A
       failure on a packet where the model, run without the hold, also detects is listed in
       ``dv/known_fail.txt`` with its reason instead of being allowed.
     - ``dc_first_packet_soft_reset`` (passes on its committed seed)
   * - 133
     - The runs to be repeated after the change were assumed to take block means only. ``gls_packet`` (packet at
       sample 300.6) takes the blocker's estimate, and so do ``reset_first_cycle`` and ``rst_n_mid_packet``
       (2 takes each on rx0).
     - medium
     - The takes of every repeated top-level run were counted by source on the design before the change (a
       temporary print, not committed), and ``gls_packet`` joined the list. The runs with blocker takes were
       checked for a changed result like the others.
     - ``gls_packet``, ``reset_first_cycle``, ``rst_n_mid_packet`` and the other repeated runs (results and logs
       unchanged)
   * - 134
     - Packets taken with the blocker's estimate fell 0.51 to 1.67 dB below the model in 11 of 48 probe packets,
       and the plan listed this only if the committed seed showed it.
     - medium
     - Listed as a known issue with the probe's figures, not traced. The verification plan says that the
       top-level test of this input does not check the SNR.
     - None (README, Known issues)
   * - 135
     - The plan chose the take's block flag over the reload's test (block flag or stored fresh mean) for a case
       with a fresh mean stored and no valid block. No store falls inside an open reload window, so that case
       cannot occur and the two tests are equal at every take.
     - low
     - The checker asserts that a take with a fresh mean stored finds a valid block estimate, and that a reload
       comes only after a take of a block mean.
     - ``a_fresh_take_valid`` and ``a_reload_taken_block`` in every detector and top-level run
   * - 136
     - A candidate of a header wait taken with the blocker's estimate, while the front packet, itself taken with
       the blocker's estimate, waits with a held step and AGC_CFG.DC_GAIN set, is handed the blocker's value at
       the held gain, and the ingress scales it by the step once more. The plan reported this without listing it.
     - low
     - Not changed here. Listed as a known issue, found by reasoning.
     - None (README, Known issues)
   * - 137
     - The coarse checker kept its own copy of the line entry, 3·SumWidth + 13 bits without the new clip bit. With
       the bit every entry is read one bit off (step from clip, count from step and count), so the energy bounds
       are checked on shifted fields and can fire on a correct line or pass a wrong one.
     - medium
     - The checker's entry carries the clip bit, its width is checked against the port at elaboration, and a
       width mismatch with the line fails ``make lint``.
     - ``make lint``, ``make test-finetime`` (the energy bounds on every run)
   * - 138
     - Properties on the test's held ``restart`` and ``kept`` outputs fire after every clipped restart. The
       restart stays high until the next decision, Q + 2 periods later, while the line already holds the next
       clipped head and the memory of the kept head has been cleared.
     - medium
     - The verdict properties are sampled at the move that uses the verdict, on the head's and the sum's flags as
       the test read them, and the test registers the head's clip flag with its angle.
     - ``finetime_coarse_clipped`` (kept heads and restarts right after them), the top-level coarse runs
   * - 139
     - A kept junction segment can delay a true restart by a second period: when the new preamble starts near a
       segment boundary, the junction segment is coherent, departs and is kept, and the first whole segment of
       the new preamble need not agree with it, so both are kept and the words in between blend the two carriers.
     - low
     - Measured over every junction phase with the reference model (two periods late in 63 and 75 of 5,724
       cases at 10 and 24 times the level, final words within 1.8·10\ :sup:`−4` turns per sample) and stated
       as one or two periods in the Fine timing document and the known issues. The rule is unchanged.
     - Side calculation with the reference model, no ``make`` target. ``finetime_coarse_clipped`` covers the
       one-period case only
   * - 140
     - With FT_SPAN 0x104 (W = 16, TRACK) and M\ :sub:`lts` = 64 at N = 512, 22 dB and taps 0 to 6, a kept span
       over the first paths of LTS1 was replaced 234 positions later by a span of LTS1 sidelobes with 1.02 times
       its sum. The packet ended with END on a first data window 198.8 samples after the first path.
     - high
     - A kept span is replaced only by a larger span that also holds a larger single result, the two largest
       results compared as codes. A span that is not yet kept and a single result keep their rules.
     - ``lts_span_late_replace_512`` (seed 17960) and ``lts_span_late_replace_512_s1983``,
       ``finetime_span_replace``, ``a_span_replace_stronger`` in every fine-timing and top-level run
   * - 141
     - On a channel without a dominant path, a span kept on LTS sidelobes in the guard is no longer corrected
       by the LTS1 span. At N = 1,024, CP = 256 on the CP/4 profile at 10 dB (seed 7003), the reference model
       placed 7 of 24 packets against 11 with the former rule, with first data windows down to −312.8 samples
       where the taps allow −256.
     - high
     - Not changed here. No rule that keeps this correction without the late replacement was measured. Listed in
       the Fine timing document's limitations, the interface's dispersive-configuration row and the README.
     - None (model-only side calculation, README, Known issues)
   * - 142
     - On the same input as finding 140 at seeds 1308 and 3015, the LTS1 head is refused on periodic detector
       flags, and a span kept after it is replaced by spans of LTS1 sidelobes with a larger single result. The
       first data windows start 262.5 and 351.8 samples after the first path.
     - high
     - Fixed by finding 145.
     - See finding 145
   * - 143
     - The floor that the replacement compares with, the value of the kept span's largest code plus one, is 2^43
       at the top code 34,815 and wraps to 0 in 43 bits, which would let any larger sum replace the span again.
     - low
     - The floor is formed in 44 bits, so that no 43-bit \|c\|\ :sup:`2` reaches it above the top code.
     - Found by reasoning. Not reached in any run
   * - 144
     - The planned max tree stepped at every result of a packet, the candidate's after the window included, and
       the flag that compares the earlier results was loaded every cycle without an enable.
     - low
     - The tree steps only on results of a span search, and the flag loads on the fourth bit of the push delay,
       three cycles before the next result at the earliest.
     - ``finetime_span_replace``, ``finetime_span128``, ``finetime_span1024`` and the top-level span runs
   * - 145
     - The LTS1 head through the channel and the detector's 4-bit quantizer is itself lag-L coherent over
       W\ :sub:`det` products. With FT_SPAN 0x104 and DET_CFG.WINDOW 32 at N = 512, L = 32 and 22 dB it was
       refused on periodic detector flags, and a span kept after it was replaced by a span of LTS1 sidelobes. The
       first data windows started 351.76 and 262.52 samples after the first path.
     - high
     - Known periodic flags refuse an LTS result only until a result with known aperiodic flags has followed the
       last accepted peak (``aperiodic_seen_q``, cleared at the start, the confirmation and every later peak).
     - ``finetime_chain_head``, ``finetime_chain_seen``, ``lts_span_late_replace_512_s3015``,
       ``lts_span_late_replace_512_s1308`` (its receiver 2 packet), ``a_seen_lts_periodic`` and ``a_seen_copy`` in
       every fine-timing and top-level run
   * - 146
     - The same periodic flags keep the chain open over LTS1, and a later peak on LTS1 content moves the LTS range
       into LTS2. Seed 1322 of the same input ended receiver 3's first packet with END on a window +507.89 samples
       after the first path.
     - high
     - A later peak is refused while aperiodic seen is set and an LTS result is held. A crossing at the head
       itself, before any LTS result is held, is still accepted (finding 152).
     - ``lts_span_late_replace_512_s1322``, ``finetime_chain_seen`` (a period on LTS1 with the head held),
       ``a_seen_peak_held`` in every fine-timing and top-level run
   * - 147
     - Where W\ :sub:`det` = G + M\ :sub:`lts`, the chain is still open at the LTS1 head in about a quarter of
       the packets (N = 128, CP = G = 32, L = 16, W\ :sub:`det` = 32), so a head refused until the chain closes
       can be refused there.
     - high
     - The refusal ends at the first known aperiodic result after the last peak, whether the chain is open or
       not. A head with no such result before it is still refused, as in ``lts_head_periodic_512`` receiver 1's
       second packet. Listed in the Fine timing document's limitations and the README.
     - ``finetime_chain_seen`` (the head with the chain open after one aperiodic result), ``finetime_chain_head``
       (no aperiodic result before the head, refused)
   * - 148
     - ``lts_span_late_replace_512_s1308`` still fails after the mend: receiver 1's first packet starts its
       first data window 0.33 samples after the first path, block and model alike, because the first path of its
       dense channel stays below EDGE_FRACTION.
     - medium
     - Kept in the run list and the known failures with that reason.
     - ``lts_span_late_replace_512_s1308`` (fails, listed in the known failures)
   * - 149
     - The aperiodic run that closes the chain counted from the first line sample in the search replay and the
       reference model, across the confirmation, while the RTL counts from the result after the confirming one.
     - low
     - The Fine timing document states the RTL's count, and the reference model and
       ``dv/top/ft_search_check.py`` clear the run at the confirmation. The checker asserts that the run is zero at
       the first result after the confirmation.
     - ``finetime_chain_seen`` (an aperiodic run across the confirmation), ``a_seen_run_start`` in every
       fine-timing and top-level run
   * - 150
     - Two planned sentences did not hold: that a detector window longer than G + M\ :sub:`lts` always makes the
       head refused, and that the dispersive setting gives W\ :sub:`det` = 64 at every L ≥ 32.
     - low
     - The interface row says the head is refused when the detector finds no aperiodic sample between the last
       short-preamble peak and the head.
     - Document only
   * - 151
     - Refusing a later peak behind any held LTS result once aperiodic seen is set loses true peaks at 0 dB where
       a single known aperiodic result falls inside the preamble. An LTS result on preamble content is then held,
       and the window is released on the preamble. At N = 128, CP = 32, L = 16, DET_CFG.WINDOW 16 and 0 dB
       (``perf_detect``, seeds 7, 8, 10, 11 and 12, 64 packets each) the reference model placed 291 of 320
       packets against 295 before.
     - high
     - Not changed. A refusal only behind a held result at twice its threshold placed 296 of 320 there, but the
       reference model then lost 8 of 24,000 packets of the N = 128 dispersive example at 22 dB, some to a kept
       span replaced by one after the first path, because a held LTS1 head on a dispersive channel lies close to
       its threshold (ρ² 0.07 to 0.22). The held span's ratio to the crossing's, a strong single result in the
       held span and two aperiodic results lost packets as well or won nothing back. Listed in the Fine timing
       document's limitations and the README, with 303 of 320 at DET_CFG.WINDOW 32.
     - None (model-only side calculation, Fine timing document, Limitations)
   * - 152
     - A short-preamble crossing on LTS1 content on the same result as the LTS1 head is taken as a later peak
       before any LTS result is held. With the interface's N = 128 dispersive settings (seed 1112) a kept span is
       then replaced by one after the first path, and the packet ends with END 124.48 samples after the first
       path, which the report of finding 145 rules out.
     - high
     - Not changed here. Letting the LTS decision of the same result win over the peak puts the LTS range compare
       into the peak decision and needs its own model scans and timing. The top-level run
       ``lts_span_row128_s1112`` is added and listed in the known failures, and the interface row, the Fine
       timing document and the README state the exposure.
     - ``lts_span_row128_s1112`` (fails, listed in the known failures)
   * - 153
     - The plan's statement that the 0 dB points place the same packets held only for the detector window those
       runs use, and its figures did not name DET_CFG.WINDOW.
     - low
     - The documents name DET_CFG.WINDOW with every figure of the rule and say which model rule the figures were
       measured with.
     - Document only
