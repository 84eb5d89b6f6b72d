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
  localparam int PilotRotWidth = ProductWidth + 1;
  localparam int PilotShift = 15;
  localparam int RotWidth = SampleWidth + 4;
  localparam int RotFrac = 2;
  localparam int RotAngleWidth = 18;
  localparam int RotIterations = 16;
  localparam int AngleDrop = PhaseWidth - RotAngleWidth;
  localparam int GainMantWidth = 11;
  localparam int GainExpWidth = 5;
  localparam int ShiftWidth = 6;
  localparam int ExpDiffWidth = ExpWidth + 1;
  localparam int ShiftSumWidth = ShiftWidth + 2;
  localparam int CreditWidth = $clog2(EgressToneDepth + 1);
  localparam int PilotIndexWidth = $clog2(NumPilotsMax + 1);

  // Shift offset for 14 fraction bits into the rotator and the 2^-11 of the gain code
  localparam int ScaleOffset = 15;

  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};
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

  // Side information through the product
  typedef struct packed {
    logic                     marker;
    logic                     complete;
    logic                     pilot;
    logic                     last;
    logic                     first_tone;
    unit_value_e              pilot_value;
    bin_t                     bin;
    logic [RotAngleWidth-1:0] angle;
    logic [RelWidth-1:0]      reliability;
    logic [GainExpWidth-1:0]  gain_exp;
  } side_t;

  typedef struct packed {
    logic                marker;
    logic                complete;
    logic                first_tone;
    bin_t                bin;
    logic [RelWidth-1:0] reliability;
  } rot_side_t;

  typedef struct packed {
    rot_side_t                side;
    logic [RotAngleWidth-1:0] angle;
  } scale_side_t;

  typedef struct packed {
    logic                            last;
    bin_t                            bin;
    logic signed [PilotRotWidth-1:0] re;
    logic signed [PilotRotWidth-1:0] im;
  } pilot_rot_t;

  eq_state_e                         state_q;
  eq_state_e                         state_d;
  sym_desc_t                         desc_q;
  logic signed [   ExpDiffWidth-1:0] exp_diff_q;
  logic                              pass_q;
  logic        [PilotIndexWidth-1:0] pilot_index_q;
  logic        [PilotIndexWidth-1:0] pilot_count_q;
  logic        [PilotIndexWidth-1:0] pilot_count_d;
  bin_t                              scan_bin_q;
  bin_t                              half_bin;
  bin_t                              bin_mask;
  logic                              scan_last;
  phase_t                            psi_base_q;
  phase_t                            theta1_q;
  phase_t                            psi_q;
  logic        [    CreditWidth-1:0] credit_q;
  logic                              first_pending_q;
  logic        [    NumPktSlots-1:0] aborted_q;
  fft_exp_t    [    NumPktSlots-1:0] lts_exp_q;
  logic                              finish_done_q;
  logic                              desc_aborted;
  logic                              desc_limited;
  logic                              desc_final;
  logic                              drained;

  // Issue stage
  logic                              s0_valid;
  item_t                             s0_item;
  logic                              s0_spend;

  // Front pipeline
  logic                              s1_valid_q;
  item_t                             s1_item_q;
  logic                              s1_keep;
  logic                              s1_tone;
  logic                              s1_refund;
  logic                              s2_valid_q;
  front_t                            s2_front_q;
  logic                              s3_valid_q;
  front_t                            s3_front_q;
  logic                              s4_valid_q;
  side_t                             s4_side_q;
  cplx16_t                           s4_sample_q;
  cplx16_t                           s4_h_conj_q;
  logic        [  GainMantWidth-1:0] s4_gain_mant_q;

  // Product and branches
  logic                              prod_valid;
  logic signed [   ProductWidth-1:0] prod_re;
  logic signed [   ProductWidth-1:0] prod_im;
  side_t                             prod_side;
  logic        [  GainMantWidth-1:0] prod_gain_mant;
  logic                              pilot_rot_valid_q;
  pilot_rot_t                        pilot_rot_q;
  logic                              scale_in_valid;
  logic        [     ShiftWidth-1:0] scale_shift;
  scale_side_t                       scale_in_side;
  logic                              scale_valid;
  logic signed [       RotWidth-1:0] scale_re;
  logic signed [       RotWidth-1:0] scale_im;
  scale_side_t                       scale_side;
  logic                              rot_valid;
  logic signed [       RotWidth-1:0] rot_re;
  logic signed [       RotWidth-1:0] rot_im;
  rot_side_t                         rot_side;

  // The residual angle, the descriptor kind and buffer and the training fields are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  RotAngleWidth-1:0] rot_angle;
  logic                              unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output hold
  logic                              hold_valid_q;
  tone_t                             hold_tone_q;
  tone_t                             rot_tone;
  logic        [    CreditWidth-1:0] inflight_q;
  logic        [    CreditWidth-1:0] inflight_d;

  assign unused_inputs = ^{desc_q.kind, desc_q.buffer, desc_q.exponent, cfg_eq_tone_rd_data.reserved,
                           cfg_eq_tone_rd_data.train_value, cfg_eq_tone_rd_data.train};

  // The read stages below are aligned for these latencies.
  if (FftReadLatency != 2 || StoreReadLatency != 1 || ToneReadLatency != 1) begin : g_bad_latency
    $fatal(1, "mgo_eq: read latencies do not match the stage alignment");
  end

  // Bins in ascending frequency order
  assign half_bin = bin_t'(64) << cfg_eq_size;
  assign bin_mask = (half_bin << 1) - bin_t'(1);
  assign scan_last = scan_bin_q == ((half_bin - bin_t'(1)) & bin_mask);

  // Descriptor checks
  assign desc_aborted = aborted_q[desc_q.pkt];
  assign desc_limited = desc_q.number >= seq_eq_limit[desc_q.pkt];
  assign desc_final = seq_eq_limit_final[desc_q.pkt];
  assign pilot_count_d = (cfg_eq_num_pilots > 8'(NumPilotsMax)) ? PilotIndexWidth'(NumPilotsMax) :
      PilotIndexWidth'(cfg_eq_num_pilots);

  // Select the next bin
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
        s0_item.bin   = cfg_eq_pilots[pilot_index_q[PilotIndexWidth-2:0]];
        s0_item.last  = pilot_index_q == pilot_count_q - PilotIndexWidth'(1);
      end
      EqData: begin
        if (desc_aborted) begin
          s0_valid       = 1'b1;
          s0_item.marker = 1'b1;
        end else if (credit_q != '0) begin
          s0_valid = 1'b1;
          s0_spend = 1'b1;
        end
      end
      EqMark: begin
        s0_valid         = 1'b1;
        s0_item.marker   = 1'b1;
        s0_item.complete = 1'b1;
      end
      default: ;
    endcase
  end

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
        end else if (s0_spend && scan_last) begin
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

  // Pilot result, with the angle rounding folded into the common phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psi_base_q <= AngleRound;
      theta1_q   <= '0;
    end else if (state_q == EqLimit) begin
      psi_base_q <= AngleRound;
      theta1_q   <= '0;
    end else if (state_q == EqPilotWait && pilot_eq_result_valid) begin
      psi_base_q <= AngleRound - pilot_eq_theta0;
      theta1_q   <= pilot_eq_theta1;
    end
  end

  // Scan bin and rotation angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_bin_q <= '0;
      psi_q      <= '0;
    end else if (state_q == EqDataStart) begin
      scan_bin_q <= half_bin & bin_mask;
      psi_q      <= (theta1_q <<< (6 + int'(cfg_eq_size))) + psi_base_q;
    end else if (s0_spend) begin
      scan_bin_q <= (scan_bin_q + bin_t'(1)) & bin_mask;
      psi_q      <= psi_q - theta1_q;
    end
  end

  // Reserve a credit per scanned bin before its type is known, refund it for other bins. The counter
  // is on the block reset because the egress FIFO keeps its tones through a soft reset.
  always_ff @(posedge clk or negedge blk_rst_n) begin
    if (!blk_rst_n) begin
      credit_q <= CreditWidth'(EgressToneDepth);
    end else if (s0_spend || s1_refund || egr_eq_credit) begin
      credit_q <= credit_q - CreditWidth'(s0_spend) + CreditWidth'(s1_refund)
          + CreditWidth'(egr_eq_credit);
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
  assign s1_tone = s1_valid_q && !s1_item_q.marker && !s1_item_q.pilot
      && cfg_eq_tone_rd_data.kind == ToneData && !desc_aborted;
  assign s1_keep = s1_valid_q && (s1_item_q.marker || s1_item_q.pilot || s1_tone);
  assign s1_refund = s1_valid_q && !s1_item_q.marker && !s1_item_q.pilot && !s1_tone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s0_valid || s1_valid_q) begin
      s1_valid_q <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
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

  always_ff @(posedge clk) begin
    if (s1_keep) begin
      s2_front_q.item        <= s1_item_q;
      s2_front_q.first_tone  <= s1_tone && first_pending_q;
      s2_front_q.pilot_value <= cfg_eq_tone_rd_data.pilot_value;
    end
  end

  // Stage 3: store read issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else if (s2_valid_q || s3_valid_q) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_front_q <= s2_front_q;
    end
  end

  // Stage 4: register the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (s3_valid_q || s4_valid_q) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_side_q.marker      <= s3_front_q.item.marker;
      s4_side_q.complete    <= s3_front_q.item.complete;
      s4_side_q.pilot       <= s3_front_q.item.pilot;
      s4_side_q.last        <= s3_front_q.item.last;
      s4_side_q.first_tone  <= s3_front_q.first_tone;
      s4_side_q.pilot_value <= s3_front_q.pilot_value;
      s4_side_q.bin         <= s3_front_q.item.bin;
      s4_side_q.angle       <= s3_front_q.item.angle;
      s4_side_q.reliability <= store_eq_rdata.reliability;
      s4_side_q.gain_exp    <= store_eq_rdata.gain_exp;
      s4_gain_mant_q        <= store_eq_rdata.gain_mant;
      s4_sample_q           <= fft_eq_rd_data;
      s4_h_conj_q           <= store_eq_rdata.h_conj;
    end
  end

  // Read ports
  assign eq_cfg_tone_rd_en = s0_valid && !s0_item.marker;
  assign eq_cfg_tone_rd_bin = s0_item.bin;
  assign eq_fft_rd_valid = s1_keep && !s1_item_q.marker;
  assign eq_fft_rd_bin = s1_item_q.bin;
  assign eq_store_rd_en = s2_valid_q && !s2_front_q.item.marker;
  assign eq_store_addr = s2_front_q.item.bin;

  // Y times conj(H) at full precision
  mgo_cmul #(
      .AWidth  (SampleWidth),
      .BWidth  (SampleWidth),
      .OutWidth(ProductWidth),
      .Shift   (0),
      .ConjB   (0),
      .TagWidth($bits(side_t) + GainMantWidth)
  ) u_product (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s4_valid_q),
      .a_re     (s4_sample_q.re),
      .a_im     (s4_sample_q.im),
      .b_re     (s4_h_conj_q.re),
      .b_im     (s4_h_conj_q.im),
      .in_tag   ({s4_side_q, s4_gain_mant_q}),
      .out_valid(prod_valid),
      .p_re     (prod_re),
      .p_im     (prod_im),
      .out_tag  ({prod_side, prod_gain_mant})
  );

  // Rotate a pilot by conj(P)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_rot_valid_q <= 1'b0;
    end else if (pilot_rot_valid_q || prod_valid) begin
      pilot_rot_valid_q <= prod_valid && prod_side.pilot;
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid && prod_side.pilot) begin
      pilot_rot_q.last <= prod_side.last;
      pilot_rot_q.bin  <= prod_side.bin;
      unique case (prod_side.pilot_value)
        ValPlusOne: begin
          pilot_rot_q.re <= PilotRotWidth'(prod_re);
          pilot_rot_q.im <= PilotRotWidth'(prod_im);
        end
        ValPlusJ: begin
          pilot_rot_q.re <= PilotRotWidth'(prod_im);
          pilot_rot_q.im <= -PilotRotWidth'(prod_re);
        end
        ValMinusOne: begin
          pilot_rot_q.re <= -PilotRotWidth'(prod_re);
          pilot_rot_q.im <= -PilotRotWidth'(prod_im);
        end
        default: begin
          pilot_rot_q.re <= -PilotRotWidth'(prod_im);
          pilot_rot_q.im <= PilotRotWidth'(prod_re);
        end
      endcase
    end
  end

  // Round the pilot value
  function automatic logic signed [SampleWidth-1:0] pilot_round(
      logic signed [PilotRotWidth-1:0] value);
    logic signed [PilotRotWidth:0] rounded;
    rounded = ((PilotRotWidth + 1)'(value) + ((PilotRotWidth + 1)'(1) <<< (PilotShift - 1)))
        >>> PilotShift;
    if (rounded > (PilotRotWidth + 1)'(SampleMax)) begin
      return SampleMax;
    end else if (rounded < (PilotRotWidth + 1)'(SampleMin)) begin
      return SampleMin;
    end
    return SampleWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_pilot_valid <= 1'b0;
    end else if (eq_pilot_valid || pilot_rot_valid_q) begin
      eq_pilot_valid <= pilot_rot_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_rot_valid_q) begin
      eq_pilot_c.re <= pilot_round(pilot_rot_q.re);
      eq_pilot_c.im <= pilot_round(pilot_rot_q.im);
      eq_pilot_tone <= bin_to_tone(pilot_rot_q.bin, cfg_eq_size);
      eq_pilot_last <= pilot_rot_q.last;
    end
  end

  assign eq_pilot_pass = pass_q;
  assign eq_pilot_symbol = desc_q.number;
  assign eq_pilot_pkt = desc_q.pkt;

  // Gain and exponent scaling
  assign scale_in_valid = prod_valid && !prod_side.pilot;
  assign scale_shift = ShiftWidth'(ShiftSumWidth'(ScaleOffset) + ShiftSumWidth'(prod_side.gain_exp)
      - ShiftSumWidth'(exp_diff_q));
  assign scale_in_side.side.marker = prod_side.marker;
  assign scale_in_side.side.complete = prod_side.complete;
  assign scale_in_side.side.first_tone = prod_side.first_tone;
  assign scale_in_side.side.bin = prod_side.bin;
  assign scale_in_side.side.reliability = prod_side.reliability;
  assign scale_in_side.angle = prod_side.angle;

  mgo_eq_scale #(
      .InWidth   (ProductWidth),
      .GainWidth (GainMantWidth),
      .ShiftWidth(ShiftWidth),
      .LeftShift (RotFrac + 17),
      .OutWidth  (RotWidth),
      .TagWidth  ($bits(scale_side_t))
  ) u_scale (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_in_valid),
      .in_re    (prod_re),
      .in_im    (prod_im),
      .in_gain  (prod_gain_mant),
      .in_shift (scale_shift),
      .in_tag   (scale_in_side),
      .out_valid(scale_valid),
      .out_re   (scale_re),
      .out_im   (scale_im),
      .out_tag  (scale_side)
  );

  // Phase correction
  mgo_cordic #(
      .DataWidth   (RotWidth),
      .AngleWidth  (RotAngleWidth),
      .Iterations  (RotIterations),
      .StagesPerReg(1),
      .Vectoring   (0),
      .TagWidth    ($bits(rot_side_t))
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid),
      .in_x     (scale_re),
      .in_y     (scale_im),
      .in_angle (scale_side.angle),
      .in_tag   (scale_side.side),
      .out_valid(rot_valid),
      .out_x    (rot_re),
      .out_y    (rot_im),
      .out_angle(rot_angle),
      .out_tag  (rot_side)
  );

  // Round to Q3.12
  function automatic logic signed [SampleWidth-1:0] output_round(logic signed [RotWidth-1:0] value);
    logic signed [RotWidth:0] rounded;
    rounded = ((RotWidth + 1)'(value) + (RotWidth + 1)'(1 << (RotFrac - 1))) >>> RotFrac;
    if (rounded > (RotWidth + 1)'(SampleMax)) begin
      return SampleMax;
    end else if (rounded < (RotWidth + 1)'(SampleMin)) begin
      return SampleMin;
    end
    return SampleWidth'(rounded);
  endfunction

  always_comb begin
    rot_tone              = '0;
    rot_tone.pkt          = desc_q.pkt;
    rot_tone.first_symbol = desc_q.number == '0;
    rot_tone.header       = desc_q.number < SymCountWidth'(cfg_eq_header_symbols);
    rot_tone.first_tone   = rot_side.first_tone;
    rot_tone.bin          = rot_side.bin;
    rot_tone.reliability  = rot_side.reliability;
    rot_tone.value.re     = output_round(rot_re);
    rot_tone.value.im     = output_round(rot_im);
  end

  // Hold the newest tone until the next one or the end marker shows whether it is the last
  assign drained = rot_valid && rot_side.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (rot_valid) begin
      hold_valid_q <= !rot_side.marker;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid && !rot_side.marker) begin
      hold_tone_q <= rot_tone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_egr_valid <= 1'b0;
    end else if (eq_egr_valid || rot_valid) begin
      eq_egr_valid <= rot_valid && hold_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid && hold_valid_q) begin
      eq_egr_tone           <= hold_tone_q;
      eq_egr_tone.last_tone <= rot_side.marker && rot_side.complete;
    end
  end

  // Tones issued but not yet pushed
  assign inflight_d = inflight_q + CreditWidth'(s1_tone) - CreditWidth'(eq_egr_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (s1_tone || eq_egr_valid) begin
      inflight_q <= inflight_d;
    end
  end

  for (genvar pkt = 0; pkt < NumPktSlots; pkt++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eq_egr_pending[pkt] <= 1'b0;
      end else if (s1_tone || eq_egr_valid || eq_egr_pending[pkt]) begin
        eq_egr_pending[pkt] <= inflight_d != '0 && desc_q.pkt == pkt_id_t'(pkt);
      end
    end
  end

  // Symbol done and descriptor pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_done_q <= 1'b0;
    end else if (state_q == EqLimit || drained) begin
      finish_done_q <= drained && rot_side.complete && !desc_aborted;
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
      eq_seq_symbol_done   <= state_q == EqFinish && finish_done_q && !desc_aborted;
      eq_seq_symbol_pkt    <= desc_q.pkt;
      eq_seq_symbol_number <= desc_q.number;
    end
  end

  assign eq_x_busy = state_q != EqIdle || eq_fft_sym_ready || eq_egr_valid || eq_pilot_valid
      || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || hold_valid_q
      || eq_egr_pending != '0;

endmodule
