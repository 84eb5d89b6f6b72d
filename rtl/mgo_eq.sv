// Equalizer

module mgo_eq
  import mgo_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               blk_rst_n,
    input  fft_size_e                                          cfg_eq_size,
    input  logic        [              7:0]                    cfg_eq_num_pilots,
    input  bin_t        [ NumPilotsMax-1:0]                    cfg_eq_pilots,
    input  logic        [              3:0]                    cfg_eq_header_symbols,
    input  logic                                               fft_eq_sym_valid,
    output logic                                               eq_fft_sym_ready,
    input  sym_desc_t                                          fft_eq_sym,
    output logic                                               eq_fft_rd_valid,
    output bin_t                                               eq_fft_rd_bin,
    input  cplx16_t                                            fft_eq_rd_data,
    output logic                                               eq_cfg_tone_rd_en,
    output bin_t                                               eq_cfg_tone_rd_bin,
    input  tone_entry_t                                        cfg_eq_tone_rd_data,
    output logic                                               eq_store_rd_en,
    output bin_t                                               eq_store_addr,
    input  est_word_t                                          store_eq_rdata,
    input  logic                                               ce_eq_lts_valid,
    input  pkt_id_t                                            ce_eq_lts_pkt,
    input  fft_exp_t                                           ce_eq_lts_exp,
    output logic                                               eq_pilot_valid,
    output cplx16_t                                            eq_pilot_c,
    output tone_index_t                                        eq_pilot_tone,
    output logic                                               eq_pilot_last,
    output logic                                               eq_pilot_pass,
    output logic        [SymCountWidth-1:0]                    eq_pilot_symbol,
    output pkt_id_t                                            eq_pilot_pkt,
    input  logic                                               pilot_eq_result_valid,
    input  logic                                               pilot_eq_again,
    input  phase_t                                             pilot_eq_theta0,
    input  phase_t                                             pilot_eq_theta1,
    input  logic        [  NumPktSlots-1:0][SymCountWidth-1:0] seq_eq_limit,
    input  logic        [  NumPktSlots-1:0]                    seq_eq_limit_final,
    input  logic                                               seq_eq_abort,
    input  pkt_id_t                                            seq_eq_abort_pkt,
    output logic                                               eq_seq_symbol_done,
    output pkt_id_t                                            eq_seq_symbol_pkt,
    output logic        [SymCountWidth-1:0]                    eq_seq_symbol_number,
    output logic                                               eq_egr_valid,
    output tone_t                                              eq_egr_tone,
    input  logic                                               egr_eq_credit,
    output logic        [  NumPktSlots-1:0]                    eq_egr_pending,
    output logic                                               eq_x_busy
);

  // Datapath widths
  localparam int ProductWidth = 2 * SampleWidth + 1;
  localparam int ShiftWidth = 6;
  localparam int ScaledWidth = 23;
  localparam int GainedWidth = 22;
  localparam int PhasorWidth = 17;
  localparam int OutShift = 17;
  localparam int RotAngleWidth = 18;
  localparam int AngleDrop = PhaseWidth - RotAngleWidth;
  localparam int GainMantWidth = 11;
  localparam int GainExpWidth = 5;
  localparam int ExpDiffWidth = ExpWidth + 1;
  localparam int ShiftSumWidth = ShiftWidth + 2;
  localparam int CreditWidth = $clog2(EgressToneDepth + 1);
  localparam int PilotIndexWidth = $clog2(NumPilotsMax + 1);
  localparam int FetchWidth = $clog2(NumPilotsMax);
  localparam int Copies = 4;

  // Right shifts of the product. A data tone is scaled by 2^(e_data - e_LTS - gain_exp) into
  // 14 fraction bits before the gain, and a pilot by 2^-15.
  localparam int ScaleOffset = 15;
  localparam logic [ShiftWidth-1:0] PilotShift = ShiftWidth'(45);

  localparam phase_t AngleRound = phase_t'(1) <<< (AngleDrop - 1);

  typedef enum logic [3:0] {
    EqIdle      = 4'd0,
    EqLimit     = 4'd1,
    EqPilot     = 4'd2,
    EqPilotWait = 4'd3,
    EqDataStart = 4'd4,
    EqData      = 4'd5,
    EqMark      = 4'd6,
    EqDrain     = 4'd7,
    EqFinish    = 4'd8
  } eq_state_e;

  // Item ahead of the reads
  typedef struct packed {
    logic                     marker;
    logic                     complete;
    logic                     probe;
    logic                     pilot;
    logic                     last;
    bin_t                     bin;
    logic [RotAngleWidth-1:0] angle;
  } item_t;

  typedef struct packed {
    item_t       item;
    logic        first_tone;
    unit_value_e pilot_value;
  } front_t;

  // Read data with the item
  typedef struct packed {
    front_t                   front;
    cplx16_t sample;
    cplx16_t                  h_conj;
    logic [GainMantWidth-1:0] gain_mant;
    logic [GainExpWidth-1:0]  gain_exp;
    logic [RelWidth-1:0]      reliability;
  } read_t;

  // Fields that leave with a tone
  typedef struct packed {
    logic                marker;
    logic                complete;
    logic                first_tone;
    logic [RelWidth-1:0] reliability;
  } tone_tag_t;

  // Fields through the first product, with the shift twice, one copy per shifter
  typedef struct packed {
    logic [ShiftWidth-1:0]    shift_re;
    tone_tag_t                tone;
    logic                     pilot;
    logic                     last;
    unit_value_e              turn_re;
    unit_value_e              turn_im;
    bin_t                     bin;
    logic [RotAngleWidth-1:0] angle;
    logic [GainMantWidth-1:0] gain_mant;
    logic [ShiftWidth-1:0]    shift_im;
  } product_tag_t;

  typedef struct packed {
    tone_tag_t tone;
    bin_t      bin;
  } rotate_tag_t;

  eq_state_e                                          state_q;
  eq_state_e                                          state_d;
  sym_desc_t                                          desc_q;
  fft_size_e                                          size_q;
  logic         [                3:0]                 half_onehot_q;
  logic         [                1:0]                 clear_q;
  logic         [                1:0]                 take_q;
  phase_t                                             theta1_half;
  fft_size_e                                          size_tone_q;
  logic signed  [   ExpDiffWidth-1:0]                 exp_diff_q;
  logic                                               pass_q;
  logic         [PilotIndexWidth-1:0]                 pilot_index_q;
  logic         [PilotIndexWidth-1:0]                 pilot_count_q;
  logic         [PilotIndexWidth-1:0]                 pilot_count_d;
  logic         [       BinWidth-1:0][FetchWidth-1:0] fetch_q;
  bin_t                                               fetch_bin;
  logic         [       BinWidth-1:0]                 fetch_run_q;
  bin_t                                               scan_bin_q;
  bin_t                                               half_bin;
  bin_t                                               bin_mask;
  logic                                               scan_last;
  phase_t                                             psi_base_q;
  phase_t                                             theta1_q;
  phase_t                                             psi_q;
  logic         [    CreditWidth-1:0]                 credit_q;
  logic         [    CreditWidth-1:0]                 credit_base;
  logic                                               first_pending_q;
  logic         [    NumPktSlots-1:0]                 aborted_q;
  fft_exp_t     [    NumPktSlots-1:0]                 lts_exp_q;
  logic                                               finish_done_q;
  logic                                               cut_q;
  logic                                               desc_aborted;
  logic                                               desc_limited;
  logic                                               desc_final;
  logic                                               drained;

  // Issue stage
  logic                                               s0_valid;
  item_t                                              s0_item;
  logic                                               s0_spend;
  logic                                               s0_scan;

  // Front pipeline
  logic                                               s1_valid_q;
  item_t                                              s1_item_q;
  logic                                               s1_keep;
  logic                                               s1_data;
  logic                                               s1_tone;
  logic                                               s1_refund;
  logic                                               s2_valid_q;
  front_t                                             s2_front_q;
  logic         [         Copies-1:0]                 s3_valid_q;
  front_t                                             s3_front_q;
  read_t                                              s4_read_d;
  logic         [         Copies-1:0]                 s4_valid_q;
  read_t                                              s4_read_q;

  // Products, scaling and rotation
  product_tag_t                                       product_in_tag;
  logic         [         Copies-1:0]                 product_valid;
  logic signed  [   ProductWidth-1:0]                 product_re;
  logic signed  [   ProductWidth-1:0]                 product_im;
  product_tag_t                                       product_tag;
  logic         [         Copies-1:0]                 gained_valid;
  logic signed  [    GainedWidth-1:0]                 gained_re;
  logic signed  [    GainedWidth-1:0]                 gained_im;
  bin_t                                               gained_bin;
  tone_tag_t                                          gained_tag;
  logic signed  [    PhasorWidth-1:0]                 phasor_re;
  logic signed  [    PhasorWidth-1:0]                 phasor_im;
  logic signed  [    PhasorWidth-1:0]                 phasor_re_copy;
  logic signed  [    PhasorWidth-1:0]                 phasor_im_copy;
  logic         [         Copies-1:0]                 rot_valid;
  logic signed  [    SampleWidth-1:0]                 rot_re;
  logic signed  [    SampleWidth-1:0]                 rot_im;
  rotate_tag_t                                        rot_tag;

  // The descriptor kind and buffer and the training fields are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output hold
  logic                                               hold_valid_q;
  tone_t                                              hold_tone_q;
  tone_t                                              rot_tone;
  logic         [    CreditWidth-1:0]                 inflight_q;
  logic                                               inflight_nonzero;

  assign unused_inputs = ^{desc_q.kind, desc_q.buffer, desc_q.exponent, cfg_eq_tone_rd_data.reserved,
                           cfg_eq_tone_rd_data.train_value, cfg_eq_tone_rd_data.train};

  // The read stages below are aligned for these latencies.
  if (FftReadLatency != 2 || StoreReadLatency != 1 || ToneReadLatency != 1) begin : g_bad_latency
    $fatal(1, "mgo_eq: read latencies do not match the stage alignment");
  end

  // Bins in ascending frequency order
  assign half_bin = bin_t'(64) << size_q;
  assign bin_mask = (half_bin << 1) - bin_t'(1);
  assign scan_last = scan_bin_q == ((half_bin - bin_t'(1)) & bin_mask);

  // Descriptor checks
  assign desc_aborted = aborted_q[desc_q.pkt];
  assign desc_limited = desc_q.number >= seq_eq_limit[desc_q.pkt];
  assign desc_final = seq_eq_limit_final[desc_q.pkt];
  assign pilot_count_d = (cfg_eq_num_pilots > 8'(NumPilotsMax)) ? PilotIndexWidth'(NumPilotsMax) :
      PilotIndexWidth'(cfg_eq_num_pilots);

  // Select the next bin. The bin comes straight from a register, because it addresses the tone
  // table macro through the back-end multiplexer.
  always_comb begin
    s0_valid      = 1'b0;
    s0_spend      = 1'b0;
    s0_item       = '0;
    s0_item.bin   = scan_bin_q;
    s0_item.angle = psi_q[PhaseWidth-1-:RotAngleWidth];
    unique case (state_q)
      EqPilot: begin
        s0_valid      = 1'b1;
        s0_item.pilot = 1'b1;
        s0_item.last  = pilot_index_q == pilot_count_q - PilotIndexWidth'(1);
      end
      // After an abort the rest of the pass is scanned without reads or credits, because the pass
      // is still complete if no data bin follows the last tone issued.
      EqData: begin
        if (desc_aborted && cut_q) begin
          s0_valid       = 1'b1;
          s0_item.marker = 1'b1;
        end else if (desc_aborted) begin
          s0_valid      = 1'b1;
          s0_item.probe = 1'b1;
        end else if (credit_q != '0) begin
          s0_valid = 1'b1;
          s0_spend = 1'b1;
        end
      end
      EqMark: begin
        s0_valid       = 1'b1;
        s0_item.marker = 1'b1;
      end
      default: ;
    endcase
  end

  assign s0_scan = s0_spend || s0_item.probe;

  // Control
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      EqIdle: begin
        if (fft_eq_sym_valid && !eq_fft_sym_ready) begin
          state_d = EqLimit;
        end
      end
      EqLimit: begin
        if (desc_aborted || (desc_limited && desc_final)) begin
          state_d = EqFinish;
        end else if (!desc_limited) begin
          state_d = (pilot_count_d == '0) ? EqDataStart : EqPilot;
        end
      end
      EqPilot: begin
        if (s0_item.last) begin
          state_d = EqPilotWait;
        end
      end
      EqPilotWait: begin
        if (pilot_eq_result_valid) begin
          if (desc_aborted) begin
            state_d = EqFinish;
          end else if (pilot_eq_again) begin
            state_d = EqPilot;
          end else begin
            state_d = EqDataStart;
          end
        end
      end
      EqDataStart: state_d = EqData;
      EqData: begin
        if (s0_item.marker) begin
          state_d = EqDrain;
        end else if (s0_scan && scan_last) begin
          state_d = EqMark;
        end
      end
      EqMark: state_d = EqDrain;
      EqDrain: begin
        if (drained) begin
          state_d = EqFinish;
        end
      end
      EqFinish: state_d = EqIdle;
      default: state_d = EqIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EqIdle;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // Latch the descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q     <= '0;
      exp_diff_q <= '0;
    end else if (state_q == EqIdle && state_d == EqLimit) begin
      desc_q     <= fft_eq_sym;
      exp_diff_q <= ExpDiffWidth'(fft_eq_sym.exponent) - ExpDiffWidth'(lts_exp_q[fft_eq_sym.pkt]);
    end
  end

  // Latch the size three times, for the scan, the angle and the pilot tones, the second one as a
  // one-hot select. Synthesis would merge the copies, so they are kept.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_q        <= Fft128;
      half_onehot_q <= 4'b0001;
      size_tone_q   <= Fft128;
    end else if (state_q == EqIdle && state_d == EqLimit) begin
      size_q        <= cfg_eq_size;
      half_onehot_q <= 4'b0001 << cfg_eq_size;
      size_tone_q   <= cfg_eq_size;
    end
  end

  // Pilot pass counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q        <= 1'b0;
      pilot_index_q <= '0;
      pilot_count_q <= '0;
    end else if (state_q == EqLimit) begin
      pass_q        <= 1'b0;
      pilot_index_q <= '0;
      pilot_count_q <= pilot_count_d;
    end else if (state_q == EqPilot) begin
      pilot_index_q <= pilot_index_q + PilotIndexWidth'(1);
    end else if (state_q == EqPilotWait && pilot_eq_result_valid) begin
      pass_q        <= 1'b1;
      pilot_index_q <= '0;
    end
  end

  // Fetch the pilot list one entry ahead. Each bin bit has its own copy of the index and of the
  // pass flag, so that no select drives more than 64 multiplexer inputs. Outside a pass the index
  // waits at the second pilot.
  for (genvar bit_index = 0; bit_index < BinWidth; bit_index++) begin : g_fetch
    logic [NumPilotsMax-1:0] column;

    for (genvar pilot = 0; pilot < NumPilotsMax; pilot++) begin : g_column
      assign column[pilot] = cfg_eq_pilots[pilot][bit_index];
    end

    assign fetch_bin[bit_index] = column[fetch_q[bit_index]];

    // Synthesis would merge the copies, so each is kept.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_run_q[bit_index] <= 1'b0;
        fetch_q[bit_index]     <= FetchWidth'(1);
      end else begin
        if (fetch_run_q[bit_index] != (state_d == EqPilot)) begin
          fetch_run_q[bit_index] <= state_d == EqPilot;
        end
        if (fetch_run_q[bit_index]) begin
          fetch_q[bit_index] <= fetch_q[bit_index] + FetchWidth'(1);
        end else if (fetch_q[bit_index] != FetchWidth'(1)) begin
          fetch_q[bit_index] <= FetchWidth'(1);
        end
      end
    end
  end

  // Decode the states that load the pilot result, once for each of its two words. Synthesis would
  // merge the copies, so they are kept.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
      take_q  <= '0;
    end else begin
      for (int copy = 0; copy < 2; copy++) begin
        if (clear_q[copy] != (state_d == EqLimit)) begin
          clear_q[copy] <= state_d == EqLimit;
        end
        if (take_q[copy] != (state_d == EqPilotWait)) begin
          take_q[copy] <= state_d == EqPilotWait;
        end
      end
    end
  end

  // Pilot result. The angle at the first scanned bin, tone -N/2, and the angle rounding are folded
  // into the base.
  always_comb begin
    theta1_half = '0;
    for (int size = 0; size < 4; size++) begin
      if (half_onehot_q[size]) begin
        theta1_half = theta1_half | (pilot_eq_theta1 <<< (6 + size));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta1_q <= '0;
    end else if (clear_q[0]) begin
      theta1_q <= '0;
    end else if (take_q[0] && pilot_eq_result_valid) begin
      theta1_q <= pilot_eq_theta1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psi_base_q <= AngleRound;
    end else if (clear_q[1]) begin
      psi_base_q <= AngleRound;
    end else if (take_q[1] && pilot_eq_result_valid) begin
      psi_base_q <= AngleRound - pilot_eq_theta0 + theta1_half;
    end
  end

  // Next bin to read and the rotation angle. Outside the passes the first pilot waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_bin_q <= '0;
    end else if (state_q == EqPilot) begin
      scan_bin_q <= fetch_bin;
    end else if (state_q == EqDataStart) begin
      scan_bin_q <= half_bin & bin_mask;
    end else if (s0_scan) begin
      scan_bin_q <= (scan_bin_q + bin_t'(1)) & bin_mask;
    end else if (state_q != EqData) begin
      scan_bin_q <= cfg_eq_pilots[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psi_q <= '0;
    end else if (state_q == EqDataStart) begin
      psi_q <= psi_base_q;
    end else if (s0_spend) begin
      psi_q <= psi_q - theta1_q;
    end
  end

  // Reserve a credit per scanned bin before its type is known, refund it for other bins. The counter
  // is on the block reset because the egress FIFO keeps its tones through a soft reset. The refund
  // comes from the tone table macro late in the cycle, so it only selects between two sums.
  assign credit_base = credit_q - CreditWidth'(s0_spend) + CreditWidth'(egr_eq_credit);

  always_ff @(posedge clk or negedge blk_rst_n) begin
    if (!blk_rst_n) begin
      credit_q <= CreditWidth'(EgressToneDepth);
    end else if (s0_spend || s1_refund || egr_eq_credit) begin
      credit_q <= s1_refund ? credit_base + CreditWidth'(1) : credit_base;
    end
  end

  // Abort flags and LTS exponents per packet
  for (genvar pkt = 0; pkt < NumPktSlots; pkt++) begin : g_pkt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aborted_q[pkt] <= 1'b0;
      end else if (seq_eq_abort && seq_eq_abort_pkt == pkt_id_t'(pkt)) begin
        aborted_q[pkt] <= 1'b1;
      end else if (ce_eq_lts_valid && ce_eq_lts_pkt == pkt_id_t'(pkt)) begin
        aborted_q[pkt] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lts_exp_q[pkt] <= '0;
      end else if (ce_eq_lts_valid && ce_eq_lts_pkt == pkt_id_t'(pkt)) begin
        lts_exp_q[pkt] <= ce_eq_lts_exp;
      end
    end
  end

  // Stage 1: tone type known
  assign s1_data = s1_valid_q && !s1_item_q.marker && !s1_item_q.pilot
      && cfg_eq_tone_rd_data.kind == ToneData;
  assign s1_tone = s1_data && !s1_item_q.probe && !desc_aborted;
  assign s1_keep = s1_valid_q && (s1_item_q.marker || s1_item_q.pilot || s1_tone);
  assign s1_refund = s1_valid_q && !s1_item_q.marker && !s1_item_q.pilot && !s1_item_q.probe
      && !s1_tone;

  // Note a data bin left without its read. The pass is complete exactly when none was, and the end
  // marker takes that flag here, one stage behind the last bin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
    end else if (state_q == EqDataStart) begin
      cut_q <= 1'b0;
    end else if (s1_data && !s1_tone) begin
      cut_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s0_valid || s1_valid_q) begin
      s1_valid_q <= s0_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_item_q <= '0;
    end else if (s0_valid) begin
      s1_item_q <= s0_item;
    end
  end

  // Stage 2: first tone of the symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else if (state_q == EqDataStart) begin
      first_pending_q <= 1'b1;
    end else if (s1_tone) begin
      first_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s1_keep || s2_valid_q) begin
      s2_valid_q <= s1_keep;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_front_q <= '0;
    end else if (s1_keep) begin
      s2_front_q.item          <= s1_item_q;
      s2_front_q.item.complete <= s1_item_q.marker && !cut_q;
      s2_front_q.first_tone    <= s1_tone && first_pending_q;
      s2_front_q.pilot_value   <= cfg_eq_tone_rd_data.pilot_value;
    end
  end

  // Stage 3: store read issued
  mgo_eq_stage #(
      .Width ($bits(front_t)),
      .Copies(Copies)
  ) u_s3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({Copies{s2_valid_q}}),
      .in_data  (s2_front_q),
      .out_valid(s3_valid_q),
      .out_data (s3_front_q)
  );

  // Stage 4: register the read data straight from the buffer and the store
  assign s4_read_d.front       = s3_front_q;
  assign s4_read_d.sample      = fft_eq_rd_data;
  assign s4_read_d.h_conj      = store_eq_rdata.h_conj;
  assign s4_read_d.gain_mant   = store_eq_rdata.gain_mant;
  assign s4_read_d.gain_exp    = store_eq_rdata.gain_exp;
  assign s4_read_d.reliability = store_eq_rdata.reliability;

  mgo_eq_stage #(
      .Width ($bits(read_t)),
      .Copies(Copies)
  ) u_s4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s3_valid_q),
      .in_data  (s4_read_d),
      .out_valid(s4_valid_q),
      .out_data (s4_read_q)
  );

  // Read ports
  assign eq_cfg_tone_rd_en = s0_valid && !s0_item.marker;
  assign eq_cfg_tone_rd_bin = scan_bin_q;
  assign eq_fft_rd_valid = s1_keep && !s1_item_q.marker;
  assign eq_fft_rd_bin = s1_item_q.bin;
  assign eq_store_rd_en = s2_valid_q && !s2_front_q.item.marker;
  assign eq_store_addr = s2_front_q.item.bin;

  // Y times conj(H) at full precision, with the shift of each tone
  always_comb begin
    logic [ShiftWidth-1:0] data_shift;
    data_shift = ShiftWidth'(ShiftSumWidth'(ScaleOffset) + ShiftSumWidth'(s4_read_q.gain_exp)
        - ShiftSumWidth'(exp_diff_q));
    product_in_tag.tone.marker = s4_read_q.front.item.marker;
    product_in_tag.tone.complete = s4_read_q.front.item.complete;
    product_in_tag.tone.first_tone = s4_read_q.front.first_tone;
    product_in_tag.tone.reliability = s4_read_q.reliability;
    product_in_tag.pilot = s4_read_q.front.item.pilot;
    product_in_tag.last = s4_read_q.front.item.last;
    product_in_tag.turn_re = s4_read_q.front.item.pilot ? s4_read_q.front.pilot_value : ValPlusOne;
    product_in_tag.turn_im = product_in_tag.turn_re;
    product_in_tag.bin = s4_read_q.front.item.bin;
    product_in_tag.angle = s4_read_q.front.item.angle;
    product_in_tag.gain_mant = s4_read_q.gain_mant;
    product_in_tag.shift_re = s4_read_q.front.item.pilot ? PilotShift : data_shift;
    product_in_tag.shift_im = product_in_tag.shift_re;
  end

  mgo_eq_cmul #(
      .AWidth  (SampleWidth),
      .BWidth  (SampleWidth),
      .OutWidth(ProductWidth),
      .Shift   (0),
      .TagWidth($bits(product_tag_t)),
      .Copies  (Copies),
      .KeepData(1)
  ) u_product (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid_q),
      .a_re     (s4_read_q.sample.re),
      .a_im     (s4_read_q.sample.im),
      .b_re     (s4_read_q.h_conj.re),
      .b_im     (s4_read_q.h_conj.im),
      .b_re_copy(s4_read_q.h_conj.re),
      .b_im_copy(s4_read_q.h_conj.im),
      .in_tag   (product_in_tag),
      .out_valid(product_valid),
      .p_re     (product_re),
      .p_im     (product_im),
      .out_tag  (product_tag)
  );

  // Exponent shift, pilot values and gain
  mgo_eq_scale #(
      .InWidth    (ProductWidth),
      .GainWidth  (GainMantWidth),
      .ShiftWidth (ShiftWidth),
      .ScaledWidth(ScaledWidth),
      .OutWidth   (GainedWidth),
      .TagWidth   ($bits(tone_tag_t)),
      .Copies     (Copies)
  ) u_scale (
      .clk        (clk),
      .rst_n      (rst_n),
      .size       (size_tone_q),
      .in_valid   (product_valid),
      .in_re      (product_re),
      .in_im      (product_im),
      .in_shift_re(product_tag.shift_re),
      .in_shift_im(product_tag.shift_im),
      .in_pilot   (product_tag.pilot),
      .in_turn_re (product_tag.turn_re),
      .in_turn_im (product_tag.turn_im),
      .in_last    (product_tag.last),
      .in_bin     (product_tag.bin),
      .in_gain    (product_tag.gain_mant),
      .in_tag     (product_tag.tone),
      .pilot_valid(eq_pilot_valid),
      .pilot_c    (eq_pilot_c),
      .pilot_tone (eq_pilot_tone),
      .pilot_last (eq_pilot_last),
      .out_valid  (gained_valid),
      .out_re     (gained_re),
      .out_im     (gained_im),
      .out_bin    (gained_bin),
      .out_tag    (gained_tag)
  );

  assign eq_pilot_pass = pass_q;
  assign eq_pilot_symbol = desc_q.number;
  assign eq_pilot_pkt = desc_q.pkt;

  // Phasor for the angle, ready with the gain stage
  mgo_eq_rotate #(
      .AngleWidth(RotAngleWidth),
      .Copies    (Copies)
  ) u_rotate (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (product_valid),
      .in_angle   (product_tag.angle),
      .out_re     (phasor_re),
      .out_im     (phasor_im),
      .out_re_copy(phasor_re_copy),
      .out_im_copy(phasor_im_copy)
  );

  // Phase correction, rounded to Q3.12
  mgo_eq_cmul #(
      .AWidth  (GainedWidth),
      .BWidth  (PhasorWidth),
      .OutWidth(SampleWidth),
      .Shift   (OutShift),
      .TagWidth($bits(rotate_tag_t)),
      .Copies  (Copies)
  ) u_correct (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gained_valid),
      .a_re     (gained_re),
      .a_im     (gained_im),
      .b_re     (phasor_re),
      .b_im     (phasor_im),
      .b_re_copy(phasor_re_copy),
      .b_im_copy(phasor_im_copy),
      .in_tag   ({gained_tag, gained_bin}),
      .out_valid(rot_valid),
      .p_re     (rot_re),
      .p_im     (rot_im),
      .out_tag  (rot_tag)
  );

  always_comb begin
    rot_tone              = '0;
    rot_tone.pkt          = desc_q.pkt;
    rot_tone.first_symbol = desc_q.number == '0;
    rot_tone.header       = desc_q.number < SymCountWidth'(cfg_eq_header_symbols);
    rot_tone.first_tone   = rot_tag.tone.first_tone;
    rot_tone.bin          = rot_tag.bin;
    rot_tone.reliability  = rot_tag.tone.reliability;
    rot_tone.value.re     = rot_re;
    rot_tone.value.im     = rot_im;
  end

  // Hold the newest tone until the next one or the end marker shows whether it is the last
  assign drained = rot_valid[3] && rot_tag.tone.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (rot_valid[0]) begin
      hold_valid_q <= !rot_tag.tone.marker;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tone_q <= '0;
    end else if (rot_valid[1] && !rot_tag.tone.marker) begin
      hold_tone_q <= rot_tone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_egr_valid <= 1'b0;
    end else if (eq_egr_valid || rot_valid[0]) begin
      eq_egr_valid <= rot_valid[0] && hold_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_egr_tone <= '0;
    end else if (rot_valid[2] && hold_valid_q) begin
      eq_egr_tone           <= hold_tone_q;
      eq_egr_tone.last_tone <= rot_tag.tone.marker && rot_tag.tone.complete;
    end
  end

  // Tones issued but not yet pushed. A push needs a tone in flight, so the count stays nonzero
  // exactly when a tone is issued or the pushes do not empty it.
  assign inflight_nonzero = s1_tone || inflight_q != CreditWidth'(eq_egr_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (s1_tone || eq_egr_valid) begin
      inflight_q <= inflight_q + CreditWidth'(s1_tone) - CreditWidth'(eq_egr_valid);
    end
  end

  for (genvar pkt = 0; pkt < NumPktSlots; pkt++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eq_egr_pending[pkt] <= 1'b0;
      end else if (s1_tone || eq_egr_valid || eq_egr_pending[pkt]) begin
        eq_egr_pending[pkt] <= inflight_nonzero && desc_q.pkt == pkt_id_t'(pkt);
      end
    end
  end

  // Symbol done and descriptor pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_done_q <= 1'b0;
    end else if (state_q == EqLimit || drained) begin
      finish_done_q <= drained && rot_tag.tone.complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_fft_sym_ready     <= 1'b0;
      eq_seq_symbol_done   <= 1'b0;
      eq_seq_symbol_pkt    <= '0;
      eq_seq_symbol_number <= '0;
    end else if (state_q == EqFinish || eq_fft_sym_ready) begin
      eq_fft_sym_ready     <= state_q == EqFinish;
      eq_seq_symbol_done   <= state_q == EqFinish && finish_done_q;
      eq_seq_symbol_pkt    <= desc_q.pkt;
      eq_seq_symbol_number <= desc_q.number;
    end
  end

  assign eq_x_busy = state_q != EqIdle || eq_fft_sym_ready || eq_egr_valid || eq_pilot_valid
      || s1_valid_q || s2_valid_q || s3_valid_q[0] || s4_valid_q[0] || hold_valid_q
      || eq_egr_pending != '0;

endmodule
