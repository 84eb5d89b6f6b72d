// Martingale-OFDMRX shared definitions

package mgo_pkg;

  // Block size
  localparam int NumRx = 4;

  // Sample and tone widths
  localparam int SampleWidth = 16;
  localparam int WideSampleWidth = SampleWidth + 1;
  localparam int NMax = 1024;
  localparam int Log2NMax = 10;
  localparam int BinWidth = 10;
  localparam int ToneIndexWidth = 11;
  localparam int ExpWidth = 4;
  localparam int RelWidth = 16;

  // Frequency words are signed turns per sample scaled by 2^32
  localparam int FreqWidth = 32;
  localparam int PhaseWidth = 32;
  localparam int AngleWidth = 16;

  // Packet bookkeeping
  localparam int SampleIndexWidth = 20;
  localparam int PktIdWidth = 2;
  localparam int NumPktSlots = 4;
  localparam int SymCountWidth = 16;
  localparam int ToneCountWidth = 32;
  localparam int PowerWidth = 32;
  localparam int NoiseWidth = 32;
  localparam int GainStepWidth = 6;
  localparam int StepSumWidth = 8;

  // Table sizes
  localparam int NumTaps = 64;
  localparam int TapWidth = 4;
  localparam int NumPilotsMax = 128;
  localparam int ToneEntryWidth = 8;

  // Register window of one receiver
  localparam int ApbAddrWidth = 15;
  localparam int RxWindowWidth = 13;
  localparam int ApbDataWidth = 32;

  // FFT buffers
  localparam int NumBuffers = 2;
  localparam int BufIdWidth = 1;
  localparam int BankDepth = NMax / 4;
  localparam int BankAddrWidth = Log2NMax - 2;
  localparam int FftReadLatency = 2;
  localparam int StoreReadLatency = 1;
  localparam int ToneReadLatency = 1;

  // Egress tone FIFO entries, excluding the closing-record slots
  localparam int EgressToneDepth = 32;

  // Output stream
  localparam int OutDataWidth = 48;
  localparam int RecordBeats = 6;
  localparam int RecordBeatWidth = 3;

  // Abort bound in cycles
  localparam int AbortBound = 64;

  // Complex samples
  typedef struct packed {
    logic signed [SampleWidth-1:0] im;
    logic signed [SampleWidth-1:0] re;
  } cplx16_t;

  // DC-free samples, exact for every input and DC estimate
  typedef struct packed {
    logic signed [WideSampleWidth-1:0] im;
    logic signed [WideSampleWidth-1:0] re;
  } cplx17_t;

  // Rotated sample with two bits below the input scale, before the output rounding
  localparam int RotatedWidth = WideSampleWidth + 2;

  typedef struct packed {
    logic signed [RotatedWidth-1:0] im;
    logic signed [RotatedWidth-1:0] re;
  } rotated_t;

  typedef logic [SampleIndexWidth-1:0] sample_index_t;
  typedef logic signed [FreqWidth-1:0] freq_t;
  typedef logic signed [PhaseWidth-1:0] phase_t;
  typedef logic signed [AngleWidth-1:0] angle_t;
  typedef logic [PktIdWidth-1:0] pkt_id_t;
  typedef logic [BinWidth-1:0] bin_t;
  typedef logic signed [ToneIndexWidth-1:0] tone_index_t;
  typedef logic [ExpWidth-1:0] fft_exp_t;

  // Derotated sample with its index in the packet
  typedef struct packed {
    sample_index_t index;
    cplx16_t       value;
  } dsample_t;

  // Receiver states
  typedef enum logic [2:0] {
    StDisabled = 3'd0,
    StListen   = 3'd1,
    StAcquire  = 3'd2,
    StTrain    = 3'd3,
    StTrack    = 3'd4,
    StAbort    = 3'd5,
    StSoftRst  = 3'd6
  } rx_state_e;

  // Closing record causes
  typedef enum logic [3:0] {
    CauseEnd           = 4'd0,
    CauseNotConfirmed  = 4'd1,
    CauseNoLts         = 4'd2,
    CausePreempted     = 4'd3,
    CauseHeaderError   = 4'd4,
    CauseHeaderTimeout = 4'd5,
    CauseBadLength     = 4'd6,
    CauseOverrun       = 4'd7,
    CauseInputStall    = 4'd8,
    CauseHostAbort     = 4'd9
  } cause_e;

  // FFT sizes, coded as log2(N) - 7
  typedef enum logic [1:0] {
    Fft128  = 2'd0,
    Fft256  = 2'd1,
    Fft512  = 2'd2,
    Fft1024 = 2'd3
  } fft_size_e;

  // Tone table entry
  typedef enum logic [1:0] {
    ToneNull  = 2'd0,
    ToneData  = 2'd1,
    TonePilot = 2'd2,
    ToneRsvd  = 2'd3
  } tone_type_e;

  // Training and pilot values: +1, +j, -1, -j
  typedef enum logic [1:0] {
    ValPlusOne  = 2'd0,
    ValPlusJ    = 2'd1,
    ValMinusOne = 2'd2,
    ValMinusJ   = 2'd3
  } unit_value_e;

  typedef struct packed {
    logic        reserved;
    unit_value_e pilot_value;
    unit_value_e train_value;
    logic        train;
    tone_type_e  kind;
  } tone_entry_t;

  // Reduced-precision correlator tap
  typedef struct packed {
    logic signed [TapWidth-1:0] im;
    logic signed [TapWidth-1:0] re;
  } tap_t;

  // Active configuration, per unit
  typedef struct packed {
    logic [7:0]  lag;
    logic [7:0]  window;
    logic [15:0] threshold;
    logic [15:0] rearm_threshold;
    logic [7:0]  hold_count;
    logic [3:0]  dc_shift;
    logic [3:0]  quant_shift;
  } det_cfg_t;

  // Detector flags of one sample
  typedef struct packed {
    logic full;
    logic periodic;
    logic aperiodic;
  } det_flags_t;

  typedef struct packed {
    logic        enable;
    logic [3:0]  window_log2;
    logic [7:0]  target_level;
    logic [7:0]  hysteresis;
    logic [3:0]  step_limit;
    logic [11:0] settle;
    logic [11:0] span;
    logic        dc_gain;
  } agc_cfg_t;

  // Fine-timing result widths
  localparam int FtPowerWidth = 43;
  localparam int FtEnergyWidth = 14;
  localparam int FtCodeWidth = 16;
  localparam int FtLevelWidth = FtCodeWidth + 2;
  localparam int FtSpanWidth = FtPowerWidth + 6;

  typedef struct packed {
    logic [6:0]  sp_taps;
    logic [6:0]  lts_taps;
    logic [4:0]  confirm_periods;
    logic [15:0] sp_threshold;
    logic [15:0] lts_threshold;
    logic [7:0]  edge_fraction;
    logic [5:0]  history_depth;
    logic [5:0]  timing_advance;
    logic [15:0] search_timeout;
    logic [2:0]  lts_span;
    logic [1:0]  sp_span;
    logic        track;
  } ft_cfg_t;

  typedef struct packed {
    fft_size_e  size;
    logic [8:0] cp_len;
  } fft_cfg_t;

  typedef struct packed {
    logic [1:0] smooth_taps;
    logic [7:0] w3_center;
    logic [7:0] w3_side;
    logic [7:0] w5_center;
    logic [7:0] w5_inner;
    logic [7:0] w5_outer;
  } ce_cfg_t;

  typedef struct packed {
    logic [7:0] num_pilots;
    logic [7:0] carrier_kp;
    logic [7:0] carrier_ki;
    logic [7:0] timing_kp;
    logic [7:0] timing_ki;
  } pilot_cfg_t;

  typedef struct packed {
    logic [3:0]  header_symbols;
    logic [15:0] max_length;
    logic [23:0] header_timeout;
    logic [15:0] stall_timeout;
  } seq_cfg_t;

  typedef struct packed {
    det_cfg_t   det;
    agc_cfg_t   agc;
    ft_cfg_t    ft;
    fft_cfg_t   fft;
    ce_cfg_t    ce;
    pilot_cfg_t pilot;
    seq_cfg_t   seq;
  } rx_cfg_t;

  // Transformed symbol handed from the FFT to the back end
  typedef enum logic {
    SymLts  = 1'b0,
    SymData = 1'b1
  } sym_kind_e;

  typedef struct packed {
    pkt_id_t                  pkt;
    sym_kind_e                kind;
    logic [SymCountWidth-1:0] number;
    fft_exp_t                 exponent;
    logic [BufIdWidth-1:0]    buffer;
  } sym_desc_t;

  // Estimate store word
  typedef struct packed {
    logic [RelWidth-1:0] reliability;
    logic [4:0]          gain_exp;
    logic [10:0]         gain_mant;
    cplx16_t             h_conj;
  } est_word_t;

  // Equalized tone from the equalizer to the egress
  typedef struct packed {
    pkt_id_t             pkt;
    logic                first_symbol;
    logic                header;
    logic                last_tone;
    logic                first_tone;
    bin_t                bin;
    logic [RelWidth-1:0] reliability;
    cplx16_t             value;
  } tone_t;

  // Packet measurements carried by the closing record
  typedef struct packed {
    freq_t                 coarse_freq;
    freq_t                 fine_freq;
    logic [PowerWidth-1:0] power;
    logic [NoiseWidth-1:0] noise;
  } meas_t;

  // Start of data window 0 in the record, counted in input samples
  localparam int SampleCountWidth = 32;

  // The accepted header length goes with the record, so that the egress can give an end record to a
  // packet whose last symbol completed before its abort.
  typedef struct packed {
    pkt_id_t                  pkt;
    cause_e                   cause;
    logic                     accepted;
    logic [SymCountWidth-1:0] length;
    meas_t                    meas;
  } close_t;

  // Output tuser fields
  typedef struct packed {
    pkt_id_t pkt;
    logic    abort_record;
    logic    end_record;
    logic    first_symbol;
    logic    header;
    logic    last_tone;
    logic    first_tone;
    bin_t    bin;
  } tuser_t;

  localparam int TuserWidth = $bits(tuser_t);

  // Register offsets within a receiver window
  localparam logic [RxWindowWidth-1:0] RegCtrl = 13'h000;
  localparam logic [RxWindowWidth-1:0] RegStatus = 13'h004;
  localparam logic [RxWindowWidth-1:0] RegIrqStatus = 13'h008;
  localparam logic [RxWindowWidth-1:0] RegIrqMask = 13'h00C;
  localparam logic [RxWindowWidth-1:0] RegFftCfg = 13'h010;
  localparam logic [RxWindowWidth-1:0] RegDetCfg = 13'h014;
  localparam logic [RxWindowWidth-1:0] RegDetThresh = 13'h018;
  localparam logic [RxWindowWidth-1:0] RegAgcCfg = 13'h01C;
  localparam logic [RxWindowWidth-1:0] RegAgcTime = 13'h020;
  localparam logic [RxWindowWidth-1:0] RegFtCfg = 13'h024;
  localparam logic [RxWindowWidth-1:0] RegFtThresh = 13'h028;
  localparam logic [RxWindowWidth-1:0] RegFtTiming = 13'h02C;
  localparam logic [RxWindowWidth-1:0] RegCeCfg = 13'h030;
  localparam logic [RxWindowWidth-1:0] RegPilotCfg = 13'h034;
  localparam logic [RxWindowWidth-1:0] RegHdrCfg = 13'h038;
  localparam logic [RxWindowWidth-1:0] RegHdrTimeout = 13'h03C;
  localparam logic [RxWindowWidth-1:0] RegStallTimeout = 13'h040;
  localparam logic [RxWindowWidth-1:0] RegCeWeights = 13'h044;
  localparam logic [RxWindowWidth-1:0] RegPilotLoop = 13'h048;
  localparam logic [RxWindowWidth-1:0] RegFtSpan = 13'h04C;
  localparam logic [RxWindowWidth-1:0] RegMeasCoarse = 13'h080;
  localparam logic [RxWindowWidth-1:0] RegMeasFine = 13'h084;
  localparam logic [RxWindowWidth-1:0] RegMeasPower = 13'h088;
  localparam logic [RxWindowWidth-1:0] RegMeasNoise = 13'h08C;
  localparam logic [RxWindowWidth-1:0] RegMeasClose = 13'h090;
  localparam logic [RxWindowWidth-1:0] RegCountPkt = 13'h094;
  localparam logic [RxWindowWidth-1:0] RegCountAbort = 13'h098;
  localparam logic [RxWindowWidth-1:0] RegCountSat = 13'h09C;
  localparam logic [RxWindowWidth-1:0] RegCountTrigger = 13'h0A0;
  localparam logic [RxWindowWidth-1:0] RegMeasTones = 13'h0A4;
  localparam logic [RxWindowWidth-1:0] RegId = 13'h0FC;
  localparam logic [RxWindowWidth-1:0] TableSpTaps = 13'h200;
  localparam logic [RxWindowWidth-1:0] TableLtsTaps = 13'h300;
  localparam logic [RxWindowWidth-1:0] TablePilots = 13'h400;
  localparam logic [RxWindowWidth-1:0] TableTones = 13'h1000;

  // Block identifier and release, read from ID
  typedef struct packed {
    logic [15:0] block;
    logic [7:0]  major;
    logic [7:0]  minor;
  } id_t;

  localparam id_t BlockId = '{block: 16'h4D47, major: 8'd1, minor: 8'd0};

  // Interrupt status bits
  typedef struct packed {
    logic commit_done;
    logic overrun;
    logic header_error;
    logic packet_abort;
    logic packet_end;
  } irq_t;

  localparam int IrqWidth = $bits(irq_t);

  // Sign-extend a tone bin to a signed frequency index
  function automatic tone_index_t bin_to_tone(input bin_t bin, input fft_size_e size);
    logic [BinWidth-1:0] half;
    half = bin_t'(64) << size;
    if (bin >= half) begin
      bin_to_tone = tone_index_t'({1'b0, bin}) - tone_index_t'({1'b0, half} << 1);
    end else begin
      bin_to_tone = tone_index_t'({1'b0, bin});
    end
  endfunction

endpackage
