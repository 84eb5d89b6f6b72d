Each receiver owns an 8 KiB window of the APB address space. Receiver r starts at byte address r × 0x2000, so
``paddr`` bits 14:13 select the receiver and bits 12:0 the offset given below. Every register is 32 bits wide
and word aligned. The C header ``sw/mgo_ofdmrx_regs.h`` carries the same offsets, fields and reset values.

Access rules
~~~~~~~~~~~~

The timing of an access depends only on its address. Registers and the tap and pilot tables complete with no
wait state (``pready`` high in the first access cycle). Every access to the tone table takes one wait state
(``pready`` high in the second access cycle), whether or not it is allowed.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Behaviour
   * - RW
     - Read and write. A write updates only the bytes whose ``pstrb`` bit is set
   * - RO
     - Read only. A write is ignored and completes without error
   * - W1S
     - Write one to act. The bit always reads zero
   * - W1C
     - Set by hardware, cleared by writing one. An event in the same cycle as the clearing write leaves the bit
       set
   * - TBL
     - Table entry, RW under the table rule below

``pstrb`` is honoured for every write, including W1S and W1C bits, which act only when their byte lane is
strobed. ``pstrb`` is ignored on reads, and ``pprot`` is accepted and ignored. ``paddr`` bits 1:0 are ignored.
Reserved bits read zero and ignore writes. An access to an address that is not listed reads zero, completes with
``pslverr`` and has no effect.

``pready`` is held low while the configuration logic is in reset. An access started in the first cycle after
``rst_n`` rises therefore waits until the block's reset synchronizer has released (2 cycles) and then completes
normally. A soft reset does not affect the APB interface, the registers or the tables.

Configuration registers (FFT_CFG to FT_SPAN) are shadow registers. A read returns the shadow value, which is
the last value written. The receiver runs on active copies, which are loaded from the shadows by a commit
(CTRL.COMMIT). A commit is applied at the first cycle in which the receiver is in LISTEN or DISABLED with an
idle back end. Until then STATUS.COMMIT_PENDING is set. In the cycle of the copy IRQ_STATUS.COMMIT_DONE is set,
and the detector clears its sums. Shadows and active copies leave reset with the same value, so no commit is
needed to run with the reset values.

Tables can be read or written only while STATUS.STATE is DISABLED and the back end is idle (STATUS.TABLE_OPEN
set). Any other table access completes with ``pslverr``, reads zero and has no effect. The tap and pilot tables
are reset to zero by ``rst_n``. The tone table is an SRAM and its contents are undefined after ``rst_n``.
Registers and tables keep their contents through a soft reset.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 58

   * - Offset
     - Name
     - Type
     - Content
   * - 0x000
     - CTRL
     - RW/W1S
     - Enable, commit, host abort, soft reset
   * - 0x004
     - STATUS
     - RO
     - Receiver state and pending operations
   * - 0x008
     - IRQ_STATUS
     - W1C
     - Interrupt status
   * - 0x00C
     - IRQ_MASK
     - RW
     - Interrupt enables
   * - 0x010
     - FFT_CFG
     - RW
     - FFT size and cyclic prefix
   * - 0x014
     - DET_CFG
     - RW
     - Detector lag, window, hold count, DC filter
   * - 0x018
     - DET_THRESH
     - RW
     - Detector thresholds
   * - 0x01C
     - AGC_CFG
     - RW
     - AGC enable, window, level, steps, DC gain following
   * - 0x020
     - AGC_TIME
     - RW
     - AGC settle time and span
   * - 0x024
     - FT_CFG
     - RW
     - Fine-timing correlator lengths, confirmation, edge fraction
   * - 0x028
     - FT_THRESH
     - RW
     - Fine-timing thresholds
   * - 0x02C
     - FT_TIMING
     - RW
     - Edge history, timing advance, LTS search timeout
   * - 0x030
     - CE_CFG
     - RW
     - Channel smoothing and 3-tap weights
   * - 0x034
     - PILOT_CFG
     - RW
     - Number of pilots
   * - 0x038
     - HDR_CFG
     - RW
     - Header symbols and maximum length
   * - 0x03C
     - HDR_TIMEOUT
     - RW
     - Header timeout
   * - 0x040
     - STALL_TIMEOUT
     - RW
     - Input stall timeout
   * - 0x044
     - CE_WEIGHTS
     - RW
     - Channel smoothing 5-tap weights
   * - 0x048
     - PILOT_LOOP
     - RW
     - Tracking loop gains
   * - 0x04C
     - FT_SPAN
     - RW
     - Fine-timing correlation spans and preamble tracking
   * - 0x080
     - MEAS_COARSE
     - RO
     - Last closing record: coarse frequency
   * - 0x084
     - MEAS_FINE
     - RO
     - Last closing record: fine frequency
   * - 0x088
     - MEAS_POWER
     - RO
     - Last closing record: power
   * - 0x08C
     - MEAS_NOISE
     - RO
     - Last closing record: noise
   * - 0x090
     - MEAS_CLOSE
     - RO
     - Last closing record: cause, packet, symbols
   * - 0x094
     - COUNT_PKT
     - RO
     - End records
   * - 0x098
     - COUNT_ABORT
     - RO
     - Abort records
   * - 0x09C
     - COUNT_SAT
     - RO
     - Saturated input samples
   * - 0x0A0
     - COUNT_TRIGGER
     - RO
     - Triggers taken
   * - 0x0A4
     - MEAS_TONES
     - RO
     - Last closing record: tones
   * - 0x0FC
     - ID
     - RO
     - Block identifier and release
   * - 0x200 + 4i
     - SP_TAPS[i]
     - TBL
     - Short-preamble taps, i = 0 to 63
   * - 0x300 + 4i
     - LTS_TAPS[i]
     - TBL
     - Long-training head taps, i = 0 to 63
   * - 0x400 + 4i
     - PILOTS[i]
     - TBL
     - Pilot list, i = 0 to 127
   * - 0x1000 + 4k
     - TONES[k]
     - TBL
     - Tone table, bin k = 0 to 1,023

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table:: CTRL (0x000)
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Bits
     - Field
     - Type
     - Reset
     - Function
   * - 0
     - ENABLE
     - RW
     - 0
     - Receiver enabled. Setting it starts listening and clears the detector sums. Clearing it while a packet is
       open aborts every open packet with HOST_ABORT, then the receiver goes to DISABLED
   * - 1
     - COMMIT
     - W1S
     - 0
     - Request a copy of the shadow registers to the active registers. A request while one is pending is merged
       with it
   * - 2
     - ABORT
     - W1S
     - 0
     - Host abort. Every open packet is aborted with HOST_ABORT and the receiver returns to LISTEN (or DISABLED).
       Ignored while no packet is open
   * - 3
     - SOFT_RESET
     - W1S
     - 0
     - Soft reset of this receiver. Ignored while a soft reset is in progress

A soft reset runs in three steps. The receiver first performs a host abort, and the step ends when no packet is
open and the back end is idle. Then the sequencer and datapath are held in reset for 16 cycles, and 2 more cycles
pass in the core reset synchronizer. STATUS.SOFT_RESET is set and STATUS.STATE reads SOFT_RESET from the write
until the end of the last step. CTRL.ENABLE keeps its value, so an enabled receiver returns to LISTEN.

.. list-table:: STATUS (0x004)
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Bits
     - Field
     - Type
     - Reset
     - Function
   * - 2:0
     - STATE
     - RO
     - 0
     - 0 DISABLED, 1 LISTEN, 2 ACQUIRE, 3 TRAIN, 4 TRACK, 5 ABORT, 6 SOFT_RESET
   * - 4
     - COMMIT_PENDING
     - RO
     - 0
     - A commit has been requested and not yet applied
   * - 5
     - SOFT_RESET
     - RO
     - 0
     - A soft reset is in progress
   * - 6
     - TABLE_OPEN
     - RO
     - 1
     - STATE is DISABLED and the back end is idle, so table accesses are allowed

TRACK ends when the last window of a packet has been captured, so STATE can read LISTEN while the back end still
equalizes the last symbols. TABLE_OPEN and the commit wait for those to finish.

A receiver leaves ``rst_n`` in DISABLED with an idle back end, so STATUS reads 0x40 (TABLE_OPEN) after reset.

.. list-table:: ID (0x0FC)
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Bits
     - Field
     - Type
     - Reset
     - Function
   * - 7:0
     - MINOR
     - RO
     - 0
     - Minor release number
   * - 15:8
     - MAJOR
     - RO
     - 1
     - Major release number
   * - 31:16
     - BLOCK
     - RO
     - 0x4D47
     - Block identifier, the same in every receiver window

ID is a constant. Release 1.0 reads 0x4D47_0100, and software can check it before it programs the block. A later
release changes MINOR when it only adds registers or fields, and MAJOR when a field changes its meaning.

Interrupts
~~~~~~~~~~

IRQ_STATUS (0x008, W1C) and IRQ_MASK (0x00C, RW) share one layout. Both reset to zero, and ``irq`` is high while
IRQ_STATUS & IRQ_MASK is nonzero. Status bits are set whatever the mask. The record events are set in the cycle
the closing record is queued in the output FIFO, which follows every tone of the packet in the FIFO but can
precede the record's transfer on ``m_axis``.

.. list-table:: IRQ_STATUS and IRQ_MASK
   :header-rows: 1
   :widths: 10 18 72

   * - Bit
     - Field
     - Event
   * - 0
     - PACKET_END
     - An end record was queued
   * - 1
     - PACKET_ABORT
     - An abort record was queued (any cause other than END)
   * - 2
     - HEADER_ERROR
     - An abort record with cause HEADER_ERROR was queued
   * - 3
     - OVERRUN
     - An abort record with cause OVERRUN was queued
   * - 4
     - COMMIT_DONE
     - A commit was applied

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

Every field below is RW with a shadow copy. The units and ranges of a field are those of the unit that uses it
(see the unit descriptions). Fixed-point formats: UQ0.16 is an unsigned fraction with 1.0 = 65536, UQ0.8 one
with 1.0 = 256, and UQ1.7 one with 1.0 = 128.

.. list-table:: FFT_CFG (0x010)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 1:0
     - SIZE
     - 0
     - FFT size N: 0 = 128, 1 = 256, 2 = 512, 3 = 1,024
   * - 24:16
     - CP_LEN
     - 16
     - Cyclic prefix in samples, 8 to N/4

.. list-table:: DET_CFG (0x014)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - LAG
     - 64
     - Short-preamble period L in samples, 16 to 128
   * - 15:8
     - WINDOW
     - 64
     - Correlation window W in samples, 16 to 128
   * - 23:16
     - HOLD_COUNT
     - 16
     - Samples K for which the metric must hold before a trigger
   * - 27:24
     - DC_SHIFT
     - 6
     - Detector DC filter time constant 2^−DC_SHIFT. The filter starts as a running mean after reset and
       reaches this constant after 2^DC_SHIFT samples
   * - 31:28
     - QUANT_SHIFT
     - 9
     - Right shift (with rounding) applied to DC-free samples before the detector keeps 4 bits per part
       (saturated to ±7). Choose it so that the noise floor in listen is 1 to 2 LSB after the shift, which is
       2^QUANT_SHIFT to 2^(QUANT_SHIFT+1) LSB rms at the input. While accepted gain steps sum to S dB, the
       detector uses QUANT_SHIFT + ⌊S/6.02⌋ (at least 0), which keeps the noise at 1 to 4 LSB after the shift
       unless the held attenuation brings the raw noise below 1 LSB

.. list-table:: DET_THRESH (0x018)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 15:0
     - THRESHOLD
     - 0x4000
     - Trigger threshold T, UQ0.16 (the test is \|P\|² ≥ T·R²)
   * - 31:16
     - REARM_THRESHOLD
     - 0x1000
     - Re-arm threshold, UQ0.16. The metric must stay below it for W samples

.. list-table:: AGC_CFG (0x01C)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ENABLE
     - 0
     - AGC gain-step requests enabled
   * - 1
     - DC_GAIN
     - 1
     - Scale the packet's DC estimate with the accepted gain steps. Set it when the DC offset enters ahead of the
       stepped gain, clear it when the offset is added after it
   * - 7:4
     - WINDOW_LOG2
     - 5
     - Power window of 2^WINDOW_LOG2 samples
   * - 15:8
     - TARGET_LEVEL
     - 132
     - Target level in 0.5 dB units of 10·log10(mean \|x\|² / 1 LSB²)
   * - 23:16
     - HYSTERESIS
     - 6
     - Half width of the accepted level window, 0.5 dB units
   * - 27:24
     - STEP_LIMIT
     - 3
     - Maximum gain steps per packet

.. list-table:: AGC_TIME (0x020)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 11:0
     - SETTLE
     - 32
     - Samples to wait after an accepted step before the next power measurement
   * - 27:16
     - SPAN
     - 256
     - Samples after the trigger beyond which no step is requested

The ingress removes one DC estimate from the whole packet, which the detector takes from noise before the packet
(see the Detector document, section Packet DC estimate). DET_CFG.QUANT_SHIFT must put the listen noise at 1 to
2 LSB after the shift, because the detector takes a block with 8 or more samples of 8·2^QUANT_SHIFT or more as
holding a signal and does not trust it.

.. list-table:: FT_CFG (0x024)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 6:0
     - SP_TAPS
     - 64
     - Short-preamble correlator length in taps, a multiple of 8 from 8 to 64. The low three bits are ignored,
       values below 8 act as 8 and values above 64 as 64
   * - 14:8
     - LTS_TAPS
     - 64
     - Long-training correlator length M in taps, with the same encoding as SP_TAPS
   * - 20:16
     - CONFIRM_PERIODS
     - 4
     - Periods of L = DET_CFG.LAG samples, after the 16 samples that follow the trigger, within which a
       short-preamble peak must confirm it
   * - 31:24
     - EDGE_FRACTION
     - 128
     - Leading-edge fraction of the LTS peak magnitude, UQ0.8

.. list-table:: FT_THRESH (0x028)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 15:0
     - SP_THRESHOLD
     - 0x2000
     - Short-preamble peak threshold: the squared normalized correlation ρ² in UQ0.16 of the correlated
       samples and taps. It also serves a preemption candidate
   * - 31:16
     - LTS_THRESHOLD
     - 0x2000
     - Long-training peak threshold, the squared normalized correlation ρ² in UQ0.16

.. list-table:: FT_TIMING (0x02C)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 5:0
     - HISTORY_DEPTH
     - 16
     - Correlation magnitudes D kept before the LTS peak for the leading-edge search
   * - 13:8
     - TIMING_ADVANCE
     - 4
     - Samples by which the LTS1 window starts before the leading edge
   * - 31:16
     - SEARCH_TIMEOUT
     - 1024
     - Samples after the last short-preamble peak within which an LTS peak must be found. The search also
       ends when the LTS position passes L + N − 8 samples after the start of that peak's period. With
       FT_SPAN.TRACK set, short-preamble peaks are also taken only within this many samples after the confirming
       peak, and NO_LTS waits until the chain of peaks has ended

.. list-table:: FT_SPAN (0x04C)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 2:0
     - LTS_SPAN
     - 0
     - The LTS test sums W = 2\ :sup:`LTS_SPAN` consecutive results, 1 to 64. Values above 6 act as 6. With 0 the
       LTS peak and the leading-edge search work on single results
   * - 5:4
     - SP_SPAN
     - 0
     - The short-preamble test sums W\ :sub:`sp` = 2\ :sup:`SP_SPAN` consecutive results, 1 to 8
   * - 8
     - TRACK
     - 0
     - Preamble tracking for dispersive channels: a later short-preamble peak is measured against the largest
       accepted level, the chain of peaks lasts while the detector finds the input periodic, a peak is refused
       where the detector flags the input aperiodic, and the window is released at its deadline

With the reset value the search works exactly as the other fine-timing fields describe. With a span above one,
LTS_THRESHOLD and SP_THRESHOLD give the mean ρ² over the span. The Fine timing document (section Spans and
preamble tracking) defines the tests, and the interface specification gives the settings for dispersive
channels.

.. list-table:: CE_CFG (0x030)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 1:0
     - SMOOTH_TAPS
     - 0
     - Smoothing across frequency: 0 none, 1 three taps, 2 five taps, 3 behaves as 2
   * - 15:8
     - W3_CENTER
     - 64
     - Three-tap centre weight, UQ1.7
   * - 23:16
     - W3_SIDE
     - 32
     - Three-tap side weight, UQ1.7

.. list-table:: CE_WEIGHTS (0x044)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - W5_CENTER
     - 48
     - Five-tap centre weight, UQ1.7
   * - 15:8
     - W5_INNER
     - 32
     - Five-tap inner weight, UQ1.7
   * - 23:16
     - W5_OUTER
     - 8
     - Five-tap outer weight, UQ1.7

The host loads weights that sum to 1.0 (W3_CENTER + 2·W3_SIDE = 128, W5_CENTER + 2·W5_INNER + 2·W5_OUTER = 128).

.. list-table:: PILOT_CFG (0x034)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - NUM_PILOTS
     - 0
     - Number of entries of the pilot list in use, 1 to 128. Must be programmed before packets are received

.. list-table:: PILOT_LOOP (0x048)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 7:0
     - CARRIER_KP
     - 0
     - Carrier loop proportional gain
   * - 15:8
     - CARRIER_KI
     - 0
     - Carrier loop integral gain
   * - 23:16
     - TIMING_KP
     - 0
     - Timing loop proportional gain
   * - 31:24
     - TIMING_KI
     - 0
     - Timing loop integral gain

Each proportional gain is the field value divided by 256 and each integral gain the field value divided by 2,048.
A value of 64 for all four fields suits the two-symbol update delay. With the reset value of zero the loops hold
their initial state.

.. list-table:: HDR_CFG (0x038)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 3:0
     - HEADER_SYMBOLS
     - 1
     - Header symbols H, 1 to 15
   * - 31:16
     - MAX_LENGTH
     - 1024
     - Largest accepted packet length L_pkt in data symbols

.. list-table:: HDR_TIMEOUT (0x03C)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 23:0
     - TIMEOUT
     - 0x040000
     - Cycles after the last header symbol has been equalized within which the header result must arrive. Zero
       disables this limit (the buffer rule still applies)

.. list-table:: STALL_TIMEOUT (0x040)
   :header-rows: 1
   :widths: 10 18 10 62

   * - Bits
     - Field
     - Reset
     - Function
   * - 15:0
     - TIMEOUT
     - 4096
     - Cycles without an input sample after which an open packet is aborted with INPUT_STALL. Zero disables it

Measurements and counters
~~~~~~~~~~~~~~~~~~~~~~~~~

The measurement registers hold the contents of the last closing record queued in the output FIFO, except the
window start of record beat 5, which is carried on the output only. They are all loaded in the same cycle,
together with the record events of IRQ_STATUS, and reset to zero. A later record
overwrites them, so read them before the next packet can close. Frequency words are signed turns per sample times
2^32.

.. list-table:: Measurement registers
   :header-rows: 1
   :widths: 12 16 10 62

   * - Offset
     - Register
     - Bits
     - Content
   * - 0x080
     - MEAS_COARSE
     - 31:0
     - Coarse frequency word
   * - 0x084
     - MEAS_FINE
     - 31:0
     - Fine frequency word
   * - 0x088
     - MEAS_POWER
     - 31:0
     - Power, mean \|x\|² in LSB²
   * - 0x08C
     - MEAS_NOISE
     - 31:0
     - Noise variance per sample in LSB²
   * - 0x090
     - MEAS_CLOSE
     - 3:0
     - CAUSE, cause code of the record
   * -
     -
     - 5:4
     - PACKET, packet number
   * -
     -
     - 31:16
     - SYMBOLS, data symbols issued
   * - 0x0A4
     - MEAS_TONES
     - 31:0
     - Tones issued

The counters are 32 bits wide, RO, reset to zero by ``rst_n`` only and wrap around.

.. list-table:: Counters
   :header-rows: 1
   :widths: 12 18 70

   * - Offset
     - Register
     - Counts
   * - 0x094
     - COUNT_PKT
     - End records queued
   * - 0x098
     - COUNT_ABORT
     - Abort records queued
   * - 0x09C
     - COUNT_SAT
     - Accepted input samples with I or Q at −32,768 or 32,767
   * - 0x0A0
     - COUNT_TRIGGER
     - Detector triggers taken, including those that start a preemption candidate

Tables
~~~~~~

One entry per word. The tap tables are read by fine timing from entry 0 up to the programmed length, the pilot
list from entry 0 up to PILOT_CFG.NUM_PILOTS − 1, and the tone table by bin number.

.. list-table:: SP_TAPS[i] (0x200 + 4i) and LTS_TAPS[i] (0x300 + 4i)
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Function
   * - 3:0
     - RE
     - Real part of tap i, signed 4 bits
   * - 7:4
     - IM
     - Imaginary part of tap i, signed 4 bits

.. list-table:: PILOTS[i] (0x400 + 4i)
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Function
   * - 9:0
     - BIN
     - FFT bin of pilot i. List the pilots in ascending frequency order

.. list-table:: TONES[k] (0x1000 + 4k)
   :header-rows: 1
   :widths: 10 18 72

   * - Bits
     - Field
     - Function
   * - 1:0
     - KIND
     - 0 NULL, 1 DATA, 2 PILOT, 3 reserved (treated as NULL)
   * - 2
     - TRAIN
     - Bin k is a training tone of the long training symbol
   * - 4:3
     - TRAIN_VALUE
     - Training value X: 0 = +1, 1 = +j, 2 = −1, 3 = −j
   * - 6:5
     - PILOT_VALUE
     - Pilot value P, same coding

Entries k = N to 1,023 are unused at FFT sizes below 1,024.
