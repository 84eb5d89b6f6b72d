Martingale-OFDMRX interface specification
==========================================

The block contains four identical OFDM inner receivers that share one clock, one reset and one APB4 slave
port. Each receiver takes complex baseband samples on its own AXI4-Stream input, detects and synchronizes
packets, estimates the channel, tracks carrier and sampling drift, and delivers equalized tones with a
reliability value on its own AXI4-Stream output. Every detection ends in exactly one closing record on that
output. This document specifies everything that can be seen at the ports and registers. The algorithms behind
the numbers are described in the architecture document.

Ports
-----

Per-receiver ports are packed arrays indexed by receiver number (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 80 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Release is synchronized inside the block (2 cycles)
   * - ``test_en``
     - in
     - 1
     - Scan mode. Forces every clock gate open and hands every internal reset to ``rst_n`` (see Reset). Tie low
       in normal operation
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 15
     - Byte address. Bits 14:13 select the receiver, bits 12:0 address its window
   * - ``pwdata``, ``prdata``
     - in/out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - Byte strobes for writes
   * - ``pprot``
     - in
     - 3
     - Accepted and ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``s_axis_tvalid[r]``, ``s_axis_tready[r]``
     - in/out
     - 1
     - Sample input handshake
   * - ``s_axis_tdata[r]``
     - in
     - 32
     - Bits 15:0 I, bits 31:16 Q, two's complement
   * - ``m_axis_tvalid[r]``, ``m_axis_tready[r]``
     - out/in
     - 1
     - Tone output handshake
   * - ``m_axis_tdata[r]``
     - out
     - 48
     - Tone: bits 15:0 I, 31:16 Q, 47:32 reliability. Record: see below
   * - ``m_axis_tuser[r]``
     - out
     - 18
     - Bin number and flags, see below
   * - ``m_axis_tlast[r]``
     - out
     - 1
     - Asserted on the last beat of every closing record, and only there
   * - ``gain_valid[r]``, ``gain_ready[r]``
     - out/in
     - 1
     - Gain-step request handshake
   * - ``gain_step[r]``
     - out
     - 6
     - Signed gain step in 1 dB units (positive raises the gain)
   * - ``hdr_valid[r]``
     - in
     - 1
     - One-cycle pulse with a header result
   * - ``hdr_ok[r]``
     - in
     - 1
     - Header decoded correctly
   * - ``hdr_length[r]``
     - in
     - 16
     - Packet length in data symbols, header symbols included
   * - ``hdr_packet[r]``
     - in
     - 2
     - Packet number of the header this result belongs to (``tuser`` packet field)
   * - ``irq[r]``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

Reset
-----

While ``rst_n`` is low, every ``s_axis_tready``, ``m_axis_tvalid`` and ``gain_valid`` of the block is low, and
every register, table, FIFO and state returns to its reset value (table contents are undefined after reset and
must be loaded). The release of ``rst_n`` passes a two-stage synchronizer. An APB access started in the first
cycle after ``rst_n`` rises is held with ``pready`` low until the synchronizer has released and then completes
normally, and input samples are accepted from the same point on.

The AGC cannot request a gain step while it is in reset. ``rst_n`` clears the sum of the steps accepted for the
packet in progress without a restore step, so after ``rst_n`` the receiver assumes that the RF gain is at its
reference value, the gain before the first accepted step. The front end must return to that gain whenever
``rst_n`` is low, for example by being reset together with the block.

A soft reset (CTRL.SOFT_RESET) affects one receiver only. If the receiver is busy it first performs a host abort,
so every open packet gets its abort record and the gain is restored as at the end of any packet (see Gain steps).
The reset waits until the front end has accepted that restore step. It then holds the receiver's sequencer and
datapath in reset for 16 cycles plus the 2-cycle synchronizer. Registers, tables, the output FIFO and the output
register keep their contents, so an output transfer in progress is completed normally. While the soft reset is
active, ``s_axis_tready`` of that receiver is low and STATUS.STATE reads SOFT_RESET. At its end the sequencer
enters LISTEN, and ``s_axis_tready`` can rise, one cycle before STATUS.STATE stops reading SOFT_RESET, so a
sample can be accepted in the last cycle in which STATE reads SOFT_RESET. The other receivers are not affected.

With ``test_en`` high, every asynchronous reset inside the block follows ``rst_n`` at once, without the
synchronizer, and a soft reset resets no flop. CTRL.SOFT_RESET still performs its host abort and its timed steps,
and STATUS.SOFT_RESET clears at their end, but the sequencer stays in SOFT_RESET (``s_axis_tready`` low) until
``rst_n`` is asserted. You must assert ``rst_n`` after scan and before normal operation, because the flops then
hold scan data.

Sample input
------------

A receiver accepts at most one sample in any 8 consecutive cycles: after a transfer, ``s_axis_tready`` stays low
for 7 cycles. ``s_axis_tready`` is also low while the receiver is disabled or in soft reset, so samples offered
then are held by the source. The source must deliver its samples at no more than 10 MS/s on average and needs only
a small FIFO. The receiver never applies backpressure for any other reason. A gap of more than
STALL_TIMEOUT cycles between samples inside a packet aborts it with cause INPUT_STALL.

Tone output
-----------

The output carries tones and closing records. Only tones whose tone-table type is DATA are output, once per data
symbol, in ascending frequency order (bins N/2 to N-1, then 0 to N/2-1). The output follows the AXI4-Stream rules:
``tdata``, ``tuser`` and ``tlast`` are stable while ``tvalid`` is high and ``tready`` low, and ``tvalid`` is never
withdrawn without a transfer.

.. list-table:: ``m_axis_tuser`` fields
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - BIN
     - Tone: FFT bin number 0 to N-1. Record beat: beat number 0 to 5
   * - 10
     - FIRST_TONE
     - First tone of a symbol
   * - 11
     - LAST_TONE
     - Last tone of a symbol
   * - 12
     - HEADER
     - The tone belongs to one of the first H data symbols
   * - 13
     - FIRST_SYMBOL
     - The tone belongs to data symbol 0 of the packet
   * - 14
     - END_RECORD
     - Beat of an end record
   * - 15
     - ABORT_RECORD
     - Beat of an abort record
   * - 17:16
     - PACKET
     - Packet number, incremented modulo 4 for every detection the receiver takes

A tone's ``tdata`` holds the equalized value as signed Q3.12 (1.0 is 4096) in bits 15:0 (I) and 31:16 (Q), and the
reliability :math:`|H|^2/\sigma^2` as unsigned UQ10.6 (1.0 is 64, saturated at 65535) in bits 47:32. A data symbol X of the test
air interface with unit magnitude therefore comes out near magnitude 4096. Each part of the value is rounded and
saturated after the phase correction, so a part within ±8 keeps its value when the other part saturates. This
holds for equalized magnitudes below 32 (see the Equalizer document, section Algorithm).

Output rate
~~~~~~~~~~~

The receiver never stalls its input for the output, so a sink that is too slow ends the packet with OVERRUN. The
FFT buffer of data symbol m is freed once its last data tone has entered the 32-tone output FIFO, and window m + 2
needs it (N + 2·CP)·8 cycles after window m ended, at 10 MS/s. In that time the window is transformed (505,
1,089, 2,377 and 5,201 cycles at N = 128 to 1,024), its pilots are read and its data tones are issued, at most
one per cycle. The data pass of symbol H also waits for the header result, which the decoder can give only after
the last header tone has left. The sink below never causes OVERRUN at any CP, because the shortest CP of 8 leaves
the least time. The figures hold for the test air interface (data tones on 70 % of the bins and a pilot on every
eighth), H = 2 and a decoder that answers 40 cycles after the last header tone. A tone table with more data tones
or pilots, a slower decoder or a faster input needs a faster sink.

.. list-table:: Sink that never causes OVERRUN (``make test-top``, runs ``output_rate`` and ``output_stall``)
   :header-rows: 1
   :widths: 20 40 40

   * - N
     - Lowest ready rate, evenly spread
     - Longest stall, sink otherwise always ready
   * - 128
     - 14 % of the cycles
     - 300 cycles
   * - 256
     - 19 %
     - 500 cycles
   * - 512
     - 24 %
     - 900 cycles
   * - 1,024
     - 29 %
     - 1,400 cycles

Closing records
~~~~~~~~~~~~~~~

Every detection the receiver takes ends in exactly one closing record of six beats, with END_RECORD or
ABORT_RECORD set on every beat and ``tlast`` on beat 5. An end record follows exactly L_pkt data symbols, each with
exactly the active number of data tones. An abort record ends every other detection and follows the tones of that
packet that were issued before the abort. A symbol whose last data tone was issued before the abort is complete,
so its last tone carries LAST_TONE and it counts in beat 0. Records leave in packet order.

.. list-table:: Record beats
   :header-rows: 1
   :widths: 10 30 60

   * - Beat
     - Bits
     - Content
   * - 0
     - 31:0, 47:32
     - Tones issued for the packet, data symbols issued (symbols with all their tones)
   * - 1
     - 31:0, 35:32
     - Coarse frequency word, cause. The coarse word is the last one loaded into the derotator: the detector's
       estimate at the trigger, replaced by every coarse refresh of fine timing in ACQUIRE
   * - 2
     - 31:0
     - Fine frequency word
   * - 3
     - 31:0
     - Power: mean :math:`|x|^2` of the DC-removed input in LSB², last window before the window decision,
       limited to 2^32 − 1
   * - 4
     - 31:0
     - Noise: time-domain noise variance of the derotated LTS pair in LSB² of the input,
       :math:`(P_1 + P_2 - 2|C|)/(2N)` with the sums taken in input units, limited to 2^32 − 1
   * - 5
     - 31:0
     - Window start: the input sample count of the first sample of data window 0, see below

Unused bits are zero. Frequency words are signed turns per sample times 2^32, so a word w is an offset of
w·fs/2^32 Hz. A field the packet did not reach (for example the fine frequency of a packet aborted in acquire) is
zero.

The window start counts the input samples the receiver has accepted on ``s_axis`` (transfers with ``tvalid`` and
``tready`` high). The first sample accepted after STATUS.STATE leaves DISABLED (CTRL.ENABLE set, or the end of a
soft reset with ENABLE set) has count 0, and the count wraps at 2^32. Beat 5 holds the count of the first of the N
samples that form data window 0, the FFT window of data symbol 0, which starts 2N + CP samples after the first
sample of the LTS1 window. It is zero for a packet that was closed before data window 0 had been captured.

.. list-table:: Causes
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Cause
     - Rule
   * - 0
     - END
     - L_pkt symbols delivered
   * - 1
     - NOT_CONFIRMED
     - No short-preamble correlation peak within FT_CFG.CONFIRM_PERIODS periods of L samples after the 16
       samples that follow the trigger. Samples whose correlation is hidden by a gain step (see Gain steps) are not
       counted
   * - 2
     - NO_LTS
     - No long-training peak within FT_TIMING.SEARCH_TIMEOUT samples after the last short-preamble peak, or
       before the long-training position reaches L + N − 8 samples after the start of that peak's period. Never
       within 2L + 2 samples after a correlation hidden by a gain step. With FT_SPAN.TRACK set, also never while
       the input is still periodic (the chain of short-preamble peaks is open), and never later than
       SEARCH_TIMEOUT − 1 + min(SEARCH_TIMEOUT, L + N − 8 + M\ :sub:`lts` − M\ :sub:`sp`) samples after the
       confirming peak, or 2L + 2 samples after the last hidden correlation if that is later
   * - 3
     - PREEMPTED
     - A new trigger in acquire or train, or during the packet's wait for its header result, was confirmed by two
       of its own short-preamble peaks one period apart, or a packet that had left the front to wait for its
       header result (see Header result) got a valid length above H
   * - 4
     - HEADER_ERROR
     - Header result for this packet with ``hdr_ok`` low
   * - 5
     - HEADER_TIMEOUT
     - No header result within HDR_TIMEOUT cycles after the last header symbol has been equalized, or
       before the FFT buffer holding symbol H was needed for capture. For a packet that waits behind the front,
       no result before a newer packet's LTS2 window was captured (see Header result)
   * - 6
     - BAD_LENGTH
     - Length below H or above HDR_CFG.MAX_LENGTH
   * - 7
     - OVERRUN
     - A window had to start and no FFT buffer was free, or the LTS1 window starts before the packet's
       circular capture began (the confirming short-preamble peak came after the window start)
   * - 8
     - INPUT_STALL
     - No input sample for STALL_TIMEOUT cycles inside a packet
   * - 9
     - HOST_ABORT
     - CTRL.ABORT, clearing CTRL.ENABLE, or a soft reset while the packet was open

Gain steps
----------

The receiver's AGC asks the RF front end to change its gain by ``gain_step`` dB with a valid/ready handshake. The
request stays valid with a stable step until ``gain_ready``. Steps are requested only between the trigger and
AGC_TIME.SPAN samples after it, at most AGC_CFG.STEP_LIMIT times per packet, with AGC_TIME.SETTLE samples between
a step's acceptance and the next power measurement. The front end must have applied a step, and settled, within
AGC_TIME.SETTLE samples of its acceptance. Detector triggers are not taken while a step settles. When a packet's
last window has been captured, or when a packet ends with an abort, the receiver requests one step equal to minus
the sum of the steps accepted for that packet, so every packet starts from the same gain. For a packet that ends
with a candidate of its header wait pending, the step is requested when that candidate fails (see Header result).
The detector sums are cleared and the detector is re-armed at every end of a packet's front end other than a
preemption or a packet taken in TRACK, once the restore step has settled, or at once when no restore step is
needed. The settle time counts accepted input samples, so it ends at once while the input is closed (receiver
disabled or in soft reset).

A packet that starts without the end of the previous one, a preemption or a packet taken while the previous packet
waits for its header result, starts without a restore. Its steps add to the sum, and the restore at the end of the
newer packet returns the gain of both. While the sum S is not zero, the detector shifts its input by QUANT_SHIFT +
⌊S/(20·log10 2)⌋ bits (limited to 0 to 15) instead of QUANT_SHIFT, so the noise under a held step, for example
during a header wait, stays in the range that DET_CFG.QUANT_SHIFT sets for listen. The shift of a step applies from
the sample accepted in its handshake cycle on. For a packet whose DC estimate is a block mean, the detector's DC
filter also holds the DC that the ingress removes during a header wait, scaled by the held steps when
AGC_CFG.DC_GAIN is set, because the front end stays open when a packet is taken in TRACK and the filter is not
reloaded after the waiting packet. The filter holds the same DC through every step of such a packet, so that a
DC offset ahead of the gain does not leave its value from before the step, which the detector would find
periodic. The first sample held is the one accepted in the cycle before ``gain_valid`` rises,
or the first accepted after it, and the last is the first sample accepted after the settle time: the (SETTLE +
1)-th sample accepted from the handshake cycle on, or with AGC_TIME.SETTLE = 0 the first accepted after the
handshake cycle. Samples accepted up to the handshake cycle are held at the DC that the ingress removed before the
step and later ones at the DC it removes after it. A restore starts one cycle earlier and, with SETTLE = 0, ends
one cycle later (see the Detector document, section Algorithm). A soft reset restores the gain before the datapath
enters reset, and ``rst_n`` does not (see Reset).

Fine timing does not test a correlation that holds a sample from a step's request to the end of its settle
time. Short-preamble results that end up to M\ :sub:`sp` + W\ :sub:`sp` − 2 samples after the settle time, and
LTS results up to M\ :sub:`lts` + W − 2, are therefore not tested. Such a correlation is dominated by the samples
on the louder side of the step and can cross its threshold off the period. The chain of short-preamble peaks
bridges the untested results, so a step neither confirms a detection nor moves its period. An untested
short-preamble correlation is *hidden*, and left out of the counts of NOT_CONFIRMED and of a preemption
candidate, only while the step has been busy for fewer than AGC_TIME.SETTLE + M\ :sub:`sp` + W\ :sub:`sp` − 1
samples. A front end that withholds ``gain_ready`` therefore delays an abort by at most AGC_CFG.STEP_LIMIT ×
(AGC_TIME.SETTLE + 2(M\ :sub:`sp` + W\ :sub:`sp` − 1) − 1) samples. A preemption candidate is not given up
before 2L + 1 correlations have passed after the last untested one, so that every phase of the period can still
give two tested peaks one period apart after a step.

DC offset
---------

Each packet has one DC estimate, removed from all of its samples. The detector takes it from the input while no
packet is received, as the mean of 512 samples that ended at least L + W + K + 1 samples before the trigger (see
the Detector document, section Packet DC estimate). Its error is the mean of that noise, σ²/512 for a complex
noise variance σ², and it is not moved by the packet's own signal. A DC residual e lands on the tone nearest to
minus the carrier offset. When that tone is a data tone, the mean error of the data tones grows by
N\|e\|²/(N\ :sub:`data`\ σ²), which for this estimate is 0.28 % (0.012 dB) on the test air interface, whose
data tones are 70 % of N. With AGC_CFG.DC_GAIN set, the estimate is scaled by
10\ :sup:`S/20` for the sum S of the packet's accepted gain steps, so a front end whose real step differs from the
requested one leaves a residual (see the Ingress document, section DC removal).

A new estimate needs 1,024 + L + W + K + 1 quiet input samples after a packet's front end closes, and
512 + L + W + K + 1 after reset or enable. A DC offset that changes while the receiver listens, or during a
packet, normally causes up to two false detections, one on the decaying offset and one after the detector's DC
filter is reloaded with the estimate from before the change (see the Detector document, section Algorithm).
After them the filter holds the new offset, and a new estimate follows after the same number of quiet samples.
Packets before it use the estimate from before the change. The detector's DC filter settles on the first sample
after reset and keeps its value while the receiver is disabled, so a DC offset that moves by 8·2^QUANT_SHIFT or more in a part
while the receiver is disabled keeps the first blocks after the enable loud until the filter has followed it. A packet that comes sooner after a
packet uses the last trusted estimate from before. A packet that triggers before the first estimate after reset
or enable uses a block that may hold a few of its preamble samples or, when no usable block exists, the
detector's DC filter, which holds part of the preamble. That estimate is never loaded back into the filter,
neither after the packet nor in its header wait or gain steps, so the filter follows a DC that enters ahead of
the gain across such a packet's steps only by its own loud and plain steps.

Header result
-------------

The first H = HDR_CFG.HEADER_SYMBOLS data symbols of a packet carry the HEADER flag. The downstream decoder answers
with a one-cycle ``hdr_valid`` pulse, ``hdr_ok``, ``hdr_length`` (L_pkt, header symbols included) and
``hdr_packet``, the PACKET value of the header's tones. The receiver accepts a result only while the packet with
that number is open and waiting for its header result. Any other result is discarded without effect. Symbols are
numbered from 0, so the header is symbols 0 to H − 1. The data pass of symbol H (the first symbol after the
header) does not start before the result is accepted, so no tone beyond the header is issued before the length
is known. An accepted result with ``hdr_ok`` low aborts the packet with
HEADER_ERROR, and a length below H or above MAX_LENGTH aborts it with BAD_LENGTH. With L_pkt = H, the end record
follows the header symbols directly.

The receiver captures a packet's windows in TRACK. Once the H header windows of the packet are captured and only
its header result is missing (the header wait), a trigger that meets the rules of LISTEN (a free record slot, no
gain step settling) is taken as a preemption candidate, as in acquire and train, and the packet's windows are
still captured. The newer packet is taken when, with the result still missing, the candidate is confirmed by two
of its own short-preamble peaks one period apart, or any window of the older packet finds no free FFT buffer while
the candidate is pending. The older packet cannot capture another window before its result then, because its
symbols H and later hold the buffers or, with the output stalled, its symbol H − 1 still holds one. The older
packet then leaves the front to wait for its result, the new packet starts in ACQUIRE, and no further window of
the older packet is captured. Windows of it from symbol H on that were captured before the take are dropped
without output, so that their FFT buffers are free for the newer packet. A candidate that fails is dropped, and
the packet goes on waiting.

If the result is accepted while the candidate still searches, the candidate goes on searching. While a packet with
L_pkt above H goes on, a confirmation ends it with PREEMPTED and starts the candidate as a new packet. When the
packet ends (L_pkt = H, or its last window captured), it finishes its symbols in the back end, and the receiver
keeps the candidate and its front end running until the candidate answers. STATUS.STATE reads LISTEN meanwhile, no
trigger is taken and a commit waits. A confirmation starts the candidate as a new packet, and a failure ends the
front end as at the end of any packet, with the gain restore and the detector clear. An error result or a header
timeout closes the packet with its cause and starts the candidate as a new packet.

A packet taken from a candidate of the header wait starts at the confirmation, whatever the older packet's result
does meanwhile. The confirmation needs two peaks one period apart and comes up to 2L + 10 samples after the
detector's coarse estimate of the trigger, which follows the take by 21 cycles (see Configuration rules, Coarse
products). Its preamble must therefore be that much longer than for a packet taken in LISTEN. A candidate that
fails holds the front end after the older packet's end until its failure, which comes CONFIRM_PERIODS × L
correlation results after the start of its search, plus hidden ones and, after a gain step, no earlier than 2L + 1
results after the last untested one.

A packet with L_pkt above H is therefore ended with PREEMPTED by a detector trigger during its header wait only
when the candidate of that trigger confirms, or is still pending when the packet needs a buffer without its
result, in which case the packet could not have gone on anyway. The wait lasts from the capture of window H − 1
to the result. A trigger on noise or on the packet's own data confirms as the Fine timing document
states (section Preemption candidate). With DET_CFG.LAG = N the cyclic prefix of every data symbol is periodic
at the detector's lag. Over a prefix the metric is about (CP/W)\ :sup:`2` plus the spread of a sum of W
products, so the detector triggers on a large share of the prefixes when W is 2·CP or less and THRESHOLD is
0x4000 (0.25), and on few of them from W = 4·CP on. At N = L use W ≥ 4·CP where the rule for the detector window
with preamble tracking allows it, and M\ :sub:`sp` = 64 with a candidate threshold of at least 0x3000.

A packet that waits behind the front is ended by its result as follows.

.. list-table:: Result of a packet that waits behind the front
   :header-rows: 1
   :widths: 40 60

   * - Result
     - Closing record
   * - ``hdr_ok`` high, L_pkt = H
     - END, once symbols 0 to H − 1 have been equalized
   * - ``hdr_ok`` high, H < L_pkt ≤ MAX_LENGTH
     - PREEMPTED, because its data windows went to the newer packet
   * - ``hdr_ok`` low
     - HEADER_ERROR
   * - L_pkt < H or L_pkt > MAX_LENGTH
     - BAD_LENGTH
   * - No result within HDR_TIMEOUT cycles after symbol H − 1 has been equalized
     - HEADER_TIMEOUT. The time the packet waited at the front counts
   * - No result when a newer packet's LTS2 window has been captured
     - HEADER_TIMEOUT, whatever HDR_TIMEOUT is (buffer rule)
   * - No result when the newer packet is aborted in ACQUIRE or TRAIN by a cause of its own, with HDR_TIMEOUT = 0
     - HEADER_TIMEOUT, in the same cycle as the newer packet's abort, and its record first

The LTS2 window of the newer packet is the N samples that end CP samples before its data window 0, so its last
sample has input count S − CP − 1, with S the window start in beat 5 of the newer packet's record. The close is
decided after that sample has passed the ingress, derotator and FFT capture pipelines, so a result that arrives
within a few samples of it may find either outcome. From the LTS2 window on, the newer packet needs the
FFT buffers and the output, which the waiting packet would otherwise block. With HDR_TIMEOUT = 0 and the newer
packet aborted first, no later packet would close the waiting one. A preemption of the newer packet does not
close the waiting packet, because the candidate that takes over reaches its own LTS2 or is aborted in turn. A
lost or foreign result therefore never leaves a packet open.

At most one packet waits behind the front. A candidate is taken in the header wait only while no packet waits,
and a packet stops waiting in the cycle after its result is accepted or its close is decided. The waiting packet
is closed at the latest when the newer packet's LTS2 window has been captured, so a newer packet that reaches its
own header wait always finds no packet waiting. A packet whose result with L_pkt = H has been accepted before
symbol H − 1 was equalized no longer waits. It finishes like any older packet in the back end, and a candidate
can be taken over the front packet in the meantime. A trigger in TRACK before the header windows are captured,
or after the front packet's result has been accepted, is ignored. Records leave in packet order whatever the
order of their causes, so the waiting packet's record always precedes the newer packet's.

When the result of a packet still at the front arrives after its L_pkt windows have been captured, the packet
leaves TRACK at once. A window of it that is still in capture is completed and discarded, or dropped when the
packet's closing record is sent, and nothing of it is output.

Interrupts
----------

``irq[r]`` is high while IRQ_STATUS & IRQ_MASK of receiver r is nonzero. IRQ_STATUS bits are set by events and
cleared by writing one. An event in the same cycle as the clearing write of its bit leaves the bit set.

Registers and tables
--------------------

.. include:: registers.rst

Configuration rules
-------------------

The active configuration of a receiver must satisfy these rules. The block does not check them, and behaviour
outside them is undefined, with one guarantee: every detection still ends in exactly one closing record.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - FFT size N
     - 128, 256, 512 or 1,024
   * - Cyclic prefix CP
     - 8 to N/4 samples
   * - Guard before the long training symbols
     - 8 to N/2 samples
   * - Short-preamble period L
     - 16 to 128 samples. The coarse range fs/(2L) must exceed 36.6 kHz with margin, so L = 128 is usable only
       near 10 MS/s
   * - Detector window W
     - 16 to 128 samples
   * - Coarse products
     - The coarse estimate sums the products of the short-preamble periods between the packet's own
       correlation peaks, from the first peak after the trigger on, and leaves out the segments of the last
       Q = ⌊(M\ :sub:`sp` + W\ :sub:`sp` − 2)/L⌋ + 1 peaks. There must be enough of them for its error to stay
       inside ±fs/(2N). At 3 dB SNR and N = 1,024 that is roughly 620, 220, 115 and 45 products at L = 16, 32,
       64 and 128. The first peak comes at least 16 + M\ :sub:`sp` − 1 samples after the trigger, so count the
       preamble from there, less Q + 1 periods (2 to 6). With fewer than Q + 2 peaks the detector's estimate at
       the trigger stays in use. A segment whose lag-L coherence lies well below the sum's (one that holds a
       gain step, the end of one preamble and the start of another, or guard samples) is left out, and so is a
       preamble much weaker than the one in the sum. When a segment's angle departs from the sum by more than
       the bound of the Fine timing document (section Coarse frequency), for example where a second preamble
       continues the chain of peaks, the sum restarts and the count starts again from the next peak, unless a
       gain step lies in that segment or in the sum, in which case the segment is left out. Where a sample of
       that segment or of the sum reached a rail of the input, the segment is kept in the sum instead, and the sum
       restarts only when the next segment departs as well and agrees with it, so a second preamble restarts
       one period later than on an input that is not clipped, and now and then two. A packet started from a preemption
       candidate, in acquire, train or the header wait, counts from the confirmation of its two peaks one period
       apart (see cause PREEMPTED) instead of from its trigger, and that confirmation comes up to 2L + 10 samples
       after the trigger's coarse estimate
   * - Fine-timing taps
     - FT_CFG.SP_TAPS and LTS_TAPS are whole groups of 8, M = 8 to 64
   * - Fine-timing thresholds
     - FT_THRESH fields are the squared normalized correlation ρ² in UQ0.16 of the M samples and taps that are
       correlated. Noise gives about 1/M on average, so the field must lie well above 65,536/M. With a span
       above one (FT_SPAN) the field is the mean ρ² over the span, whose noise spread is 1/√W of that of a
       single result, so it can lie closer to 65,536/M. With the single-result search (LTS_SPAN 0), LTS_THRESHOLD
       must exceed the largest ρ² of the LTS taps against the guard and LTS1 at every position other than the
       start of LTS1, because a larger sidelobe is taken as an earlier path. With the single-result search,
       SP_THRESHOLD must exceed the largest ρ² of the short-preamble taps against the short preamble at every
       position more than two samples off a multiple of L, and against the guard and the first L samples of LTS1
   * - Confirmation periods
     - CONFIRM_PERIODS · L ≥ M\ :sub:`sp` − 1 + L, so that a whole period of results with a full correlation
       window falls inside the confirmation window, and CONFIRM_PERIODS ≥ 3, so that a preemption candidate, which
       needs two peaks one period apart, has two whole periods after its taps have been rotated
   * - Fine-timing deadline
     - M\ :sub:`lts` + 16 + D' + TIMING_ADVANCE < N − 16, and with FT_SPAN.TRACK clear ⌊5L/4⌋ + D' +
       TIMING_ADVANCE + 5 ≤ N + G + L − M\ :sub:`sp`, at the configured N. D' is HISTORY_DEPTH when
       FT_SPAN.LTS_SPAN is 0 and min(63, W − 1 + HISTORY_DEPTH) otherwise, and G is the guard
   * - Fine-timing search timeout
     - With FT_SPAN.TRACK set, FT_TIMING.SEARCH_TIMEOUT must be at least the length of the short preamble, so
       that the chain of short-preamble peaks can last as long as the preamble. The reset value 1,024 covers 16
       periods of 64. The chain ends earlier, with the preamble, when the detector's lag-L metric stays below
       DET_THRESH.REARM_THRESHOLD for ⌈W/2⌉ samples, W being DET_CFG.WINDOW
   * - Detector window with preamble tracking
     - With FT_SPAN.TRACK set, DET_CFG.WINDOW ≤ min(2L, G + M\ :sub:`lts`). A window longer than G +
       M\ :sub:`lts` still holds preamble products at the LTS1 head, so the detector can find no aperiodic
       sample between the last short-preamble peak and the head, and fine timing then finds the head periodic
       and refuses it. A window longer than 2L keeps the detector's metric periodic for more than L samples after
       the preamble, and fine timing then takes crossings on guard and training content two periods after the
       preamble and later as short-preamble peaks (see the Fine timing document, section Spans and preamble tracking). The
       reset value 64 is therefore too long for L = 16. At N = L = 128 and G = 32 with M\ :sub:`lts` = 32 the
       largest window is 64
   * - Fine-timing guard
     - G ≥ 11 + D' + TIMING_ADVANCE + M\ :sub:`sp` + W\ :sub:`sp` − 1 − L − 1, so that the last coarse refresh
       is in place before the LTS1 window. W\ :sub:`sp` is 2\ :sup:`SP_SPAN`. A packet stays receivable after
       one missed last short-preamble peak only when G + L plus the delay spread is below N − 8. At N = 128 this excludes L = 128, and L = 64 with a guard plus spread
       of 56 or more
   * - Fine-timing window placement
     - The window can start up to D + TIMING_ADVANCE samples before the sample that holds the first path, and
       that sample can lie up to one sample before the path itself. D + TIMING_ADVANCE plus the channel's delay
       spread must therefore not exceed CP − 1 for the data windows to stay free of intersymbol interference. At
       the shortest CP of 8 a single-path channel allows D + TIMING_ADVANCE = 7, for example HISTORY_DEPTH 3 and
       TIMING_ADVANCE 4. The reset values (16 and 4) need a CP of at least 21 plus the spread. With an LTS
       span of W the search reaches D' = W − 1 + D positions, so D' + TIMING_ADVANCE must not exceed CP − 1.
       The first path is the earliest one whose LTS correlation magnitude reaches EDGE_FRACTION of the strongest
       single correlation result. A path that arrives between two samples gives results of about 0.64 of its
       magnitude, and two paths one sample apart can add in one result to about 1.27 times the larger one. On a
       dense channel a first path at half the magnitude of the largest path can therefore reach only about a
       quarter of the strongest result, stay below the limit, and the window then starts after it (see the Fine
       timing document, section Limitations). With an LTS span, a span kept on LTS sidelobes can also start the
       window earlier or later than this rule gives (see Fine-timing configuration for dispersive channels)
   * - Fine-timing configuration for dispersive channels
     - Program FT_SPAN and the fine-timing registers from the CP. Below a CP of 32 keep the fine-timing reset
       values with D and TIMING_ADVANCE as the window-placement rule gives (TIMING_ADVANCE = min(4, CP/2),
       HISTORY_DEPTH = min(16, CP − TIMING_ADVANCE − 1)) and set TRACK. From a CP of 32 on, W is the largest
       power of two up to CP/4 (at most 32), LTS_SPAN = log2 W, SP_SPAN 2, TRACK 1, SP_THRESHOLD 0x0C00
       (0x3000 at L = 16), DET_CFG.WINDOW = min(64, 2L, G + M\ :sub:`lts`) and LTS_THRESHOLD = round(65,536
       (1 + 3.5/√W)/M\ :sub:`lts`), which is 3.5 standard deviations of a W-result noise mean above the noise
       floor 1/M\ :sub:`lts`. HISTORY_DEPTH D = max(0, min(CP − W − 4, 64 − W, G − W − 16)) and
       TIMING_ADVANCE = max(4, min(63, CP − D' − 1, G − D' − 13)) with D' = W − 1 + D keep the deadline, guard and placement rules for M\ :sub:`sp` = L.
       For M\ :sub:`lts` = 32 and W = 8 the LTS threshold is 0x11E6, and for M\ :sub:`lts` = 64 it is 0x08F3,
       0x0780 and 0x067A at W = 8, 16 and 32. At N = 128, CP = 32 and G = 32 this gives W = 8, D = 8 and
       TIMING_ADVANCE 4, and at N = 1,024, CP = 256 and G = 256 it gives W = 32, D = 32 and TIMING_ADVANCE 63.
       A kept LTS span is replaced only by a later, larger span that also holds a larger single result (see the
       Fine timing document, section Spans and preamble tracking). On a channel without a dominant path a span
       kept on LTS sidelobes in the guard then stays, and the window can start before the range that the
       window-placement rule gives. At N = 1,024 and CP = 256 on the CP/4 loss profile at 10 dB the reference
       model started 4 of 7 windows of one receiver at −268.7 to −312.8 samples from the first path, where the
       taps allow −256 to 0, and placed 7 of 24 packets there. With TRACK, fine timing refuses an LTS1 head on
       periodic detector flags only until the detector has flagged an aperiodic sample after the last
       short-preamble peak, and from then on a held LTS result refuses later peaks. At N = 512, W = 16, DET_CFG.WINDOW 32 and 22 dB on taps 0 to 6 the reference model then replaced no kept span by a span after
       the first path in 19,200 packets and started no window more than 20 samples after it. At N = 128 with
       the settings above (W = 8, DET_CFG.WINDOW 32) and the same channel it started 87 of 24,000 windows more
       than 20 samples after the first path, 70 of them in LTS2, for example after a crossing on the LTS1 head that
       is taken as a later peak before any LTS result is held, and the top-level run ``lts_span_row128_s1112``
       fails this way. These figures are side calculations with the reference model alone, not ``make``
       targets, and the Fine timing document lists them under Limitations. At 3 dB on AWGN at N = 1,024 and CP = 256 the RTL placed 1,024 of 1,024 packets
       with the span of 32 and 512 of 512 with a span of 64 (``perf_detect`` at four and two seeds, not a
       ``make`` target). Do not use a span of 64, although the field allows it, because its loss over the channel
       profiles has not been measured with this rule. At L = M\ :sub:`sp` = 16 the noise mean of one short-preamble result, 1/16 or 0x1000, lies above 0x0C00, so spans
       of guard and LTS1 content on the period would be taken as later peaks and move the LTS search onto LTS2 or
       past its bound, which 0x3000 avoids. Use these settings with L = 16 and 64 on every channel, AWGN included.
       The chain of peaks then ends with the detector's periodicity, not with the level of the short-preamble span.
       With L = 32 they miss the detection target on AWGN at N = 128 (CP = G = 32) for the same reason at a lower
       rate. At 3 dB the RTL places 981 and 950 of 1,024 packets there with DET_CFG.WINDOW 32 and 64
       (``perf_detect`` with ``+lag`` and ``+det_window``, not a ``make`` target). On AWGN and on channels whose
       RMS delay spread stays within 4 samples (CP/8), use SP_THRESHOLD 0x1800 there, with which the RTL places
       1,022 of 1,024 with either window. Keep 0x0C00 at longer spreads, because 0x1800 confirms fewer packets
       there (at an RMS spread of 8 samples a side calculation with the reference model, not a ``make`` target,
       placed 20 to 90 fewer of 500 packets at 3, 10 and 22 dB). The detection target at 3 dB on AWGN is checked
       with these settings by the top-level runs ``perf_detect_128`` (N = 128, CP 16), ``perf_detect_1024``
       (N = 1,024, CP 128, W = 32), ``perf_detect_128_l16`` (N = 128, CP 32, L = 16, DET_CFG.WINDOW 32) and
       ``perf_detect_128_l32`` (N = 128, CP 32, L = 32, SP_THRESHOLD 0x1800, DET_CFG.WINDOW 32) of ``make
       test-top``, and at every N with CP = N/8 and N/4 with L = 64 by the detection points of ``make perf``.
       With L = 32 a false alarm of the detector is nearly always confirmed (see the Fine timing document,
       section Limitations)
   * - Level after the trigger
     - Fine timing fixes its scale and the packet's derotator scale from the 16 samples that follow the
       trigger. A later rise of the input level by more than about 21 dB clips the correlator input. A packet
       below 362 LSB rms per part at that point is derotated at the input scale, so a later rise by more than
       about 27 dB leaves less than 12 dB between its rms and the magnitude of 32,767 at which the derotator
       clips
   * - DC offset
     - A packet derotated at half scale reaches the FFT without clipping while the DC-free sample x − D stays
       within a magnitude of 65,532 LSB for every input x, which holds for a packet DC estimate D within
       ±13,570 LSB in both parts (±23,980 in one part with the other at zero). Beyond that, samples near the
       opposite rail saturate at the derotator, and the power and noise fields can reach their limit
   * - AGC span
     - Every gain step, from its request to the end of its settle time and M\ :sub:`sp` + W\ :sub:`sp` − 1
       samples more, must end before the last short-preamble period ends, so that the last short-preamble peak
       is tested. The span therefore also ends before the long training field
   * - Header symbols H
     - 1 to 15
   * - Pilots
     - 1 to 128, listed in ascending frequency order, each a PILOT tone in the tone table
   * - Input rate
     - At most 10 MS/s, one sample in any 8 cycles

Timing limits
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Limit
   * - Abort cause to STATUS.STATE back in LISTEN (or DISABLED)
     - 64 cycles
   * - Last input sample of a 1,024-point data symbol to its last output tone, output ready
     - 8,000 cycles
   * - Listen power: flop bits with their clock enabled, averaged over 10^6 noise samples
     - 5% of the receiver's flop bits, with no SRAM enabled

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB write to a shadow register in the cycle the commit copies the shadows
     - The write lands in the shadow. The active register takes the shadow value from before the write. Commit
       again to apply it
   * - Commit requested while a packet is open or the back end is busy
     - The commit waits (STATUS.COMMIT_PENDING) and is applied at the first cycle in which the receiver is in
       LISTEN or DISABLED with an idle back end. Active values never change while a packet is in flight
   * - Table access while the receiver is not DISABLED with an idle back end
     - The access completes with PSLVERR and has no effect (reads return zero)
   * - Header result in the same cycle as the equalizer wants to start symbol H
     - The symbol waits one cycle. The result is applied first
   * - Header result after the packet was aborted or ended, or with another packet number
     - Discarded
   * - Abort cause after the last data tone of the packet's last symbol was issued
     - The end record wins for every cause, also while tones of the packet are still on their way out. An abort
       cause before that tone was issued aborts the packet. The packet gets exactly one record either way
   * - Two abort causes in the same cycle
     - The lower cause code is reported
   * - Trigger while no closing-record slot is free, or while a gain step settles
     - The trigger is not taken and the detector stays armed
   * - Trigger in TRACK
     - Taken as a preemption candidate when the front packet only waits for its header result (see Header
       result), otherwise ignored with the detector armed
   * - Confirmation of a candidate of the header wait in the cycle of the front packet's header result, or of
       its last window
     - The result or the window is applied first. A packet that then has all its windows (L_pkt = H, or its
       last window captured) ends normally, one with a valid length above H and windows still to capture is
       closed with PREEMPTED, and with an error result the lower cause code, PREEMPTED, is reported. The
       candidate starts as a new packet in every case
   * - Confirmation of a candidate of the header wait in the cycle in which the front packet's next window finds
       no free buffer
     - A confirmation and the buffer both take the newer packet, once
   * - Failure of a pending candidate in the cycle of an abort cause of the front packet, also a window that
       finds no free buffer in the header wait
     - The failure is applied first. The packet closes with its cause (HEADER_TIMEOUT or OVERRUN for the
       buffer) as without a candidate, and the candidate is not started
   * - Trigger in the cycle of the front packet's header result
     - The result is applied first, and the trigger is handled in the state that follows
   * - Header result of the waiting packet in the cycle of its header timeout
     - The lower cause code is reported, and L_pkt = H gives the end record
   * - Header result of the waiting packet in the cycle the newer packet's LTS2 window completes
     - The result is applied, and the buffer rule does not close the packet
   * - Abort of a new detection while an older packet finishes in the back end
     - Only the new detection's work is cancelled. The older packet delivers its symbols and its end record,
       then the abort record follows
   * - Host abort or soft reset
     - Every open packet is aborted with HOST_ABORT, oldest first
   * - APB accesses to different receivers
     - Independent. An access's timing depends only on its address

Number formats
--------------

The FFT uses the negative exponent, X[k] = Σ x[n]·exp(−j2πnk/N). Its block-floating-point exponent e counts the
stages that halved their output, so the true transform of the derotated window is the stored one times 2^e.
The derotator delivers a packet at the input scale when its level over the 16 samples after the trigger is below
362 LSB rms per part, and at half the input scale otherwise (see the Fine timing document, section Correlator),
so the transform in LSB of the input is the stored one times 2^e or 2^(e+1). The equalizer output is
:math:`Z = Y H^* g\,e^{-j(\theta_0 + \theta_1 k)}\,2^{e_{data} - e_{LTS}}` with :math:`g = 1/(|H|^2 + \sigma^2)`, where k is the signed tone index
(bin k for k < N/2, k − N otherwise). Frequency words and phases are in turns times 2^32, and a positive word is
a positive frequency offset of the received signal.
