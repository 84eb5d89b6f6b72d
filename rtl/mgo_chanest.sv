// Channel estimator

module mgo_chanest
  import mgo_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  ce_cfg_t                      cfg_ce,
    input  fft_size_e                    cfg_ce_size,
    input  logic                         fft_ce_sym_valid,
    output logic                         ce_fft_sym_ready,
    input  sym_desc_t                    fft_ce_sym,
    output logic                         ce_fft_rd_valid,
    output bin_t                         ce_fft_rd_bin,
    input  cplx16_t                      fft_ce_rd_data,
    output logic                         ce_cfg_tone_rd_en,
    output bin_t                         ce_cfg_tone_rd_bin,
    input  tone_entry_t                  cfg_ce_tone_rd_data,
    input  logic                         ft_ce_noise_valid,
    input  logic        [NoiseWidth-1:0] ft_ce_noise,
    input  pkt_id_t                      seq_ce_pkt,
    output logic                         ce_store_wr_en,
    output bin_t                         ce_store_addr,
    output est_word_t                    ce_store_wdata,
    output logic                         ce_eq_lts_valid,
    output pkt_id_t                      ce_eq_lts_pkt,
    output fft_exp_t                     ce_eq_lts_exp,
    output logic                         ce_x_busy
);

  // Widths
  localparam int LsWidth = SampleWidth + 1;
  localparam int EnergyWidth = 2 * SampleWidth;
  localparam int FracBits = 6;
  localparam int RecipInWidth = 48;
  localparam int RecipExpWidth = $clog2(RecipInWidth);
  localparam int SigmaOutWidth = 16;
  localparam int GainOutWidth = 11;
  localparam int RelProductWidth = EnergyWidth + SigmaOutWidth;
  localparam int ShiftWidth = 6;
  localparam int CountWidth = BinWidth + 1;
  localparam logic [RelWidth-1:0] RelMax = '1;

  typedef logic signed [LsWidth-1:0] ls_t;
  typedef logic [RecipInWidth-1:0] wide_t;

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StNoise   = 3'd1,
    StRecip   = 3'd2,
    StPass    = 3'd3,
    StDrain   = 3'd4,
    StReport  = 3'd5,
    StRelease = 3'd6
  } state_e;

  // Slot travelling down the pipeline
  typedef struct packed {
    logic real_bin;
    logic last;
    bin_t bin;
  } slot_t;

  // LS estimate with its tone flag
  typedef struct packed {
    logic  train;
    slot_t slot;
    ls_t   re;
    ls_t   im;
  } ls_entry_t;

  typedef struct packed {
    logic    train;
    logic    last;
    bin_t    bin;
    cplx16_t h;
  } est_t;

  typedef struct packed {
    logic                            train;
    logic                            last;
    bin_t                            bin;
    cplx16_t                         h;
    logic signed [2*SampleWidth-1:0] re_sq;
    logic signed [2*SampleWidth-1:0] im_sq;
  } square_t;

  typedef struct packed {
    logic                   train;
    logic                   last;
    bin_t                   bin;
    cplx16_t                h;
    logic [EnergyWidth-1:0] power;
  } power_t;

  typedef struct packed {
    logic                                 train;
    logic                                 last;
    bin_t                                 bin;
    cplx16_t                              h;
    logic                                 power_zero;
    wide_t                                denom;
    logic [SampleWidth+SigmaOutWidth-1:0] rel_high;
    logic [SampleWidth+SigmaOutWidth-1:0] rel_low;
  } rel_part_t;

  typedef struct packed {
    logic                       train;
    logic                       last;
    bin_t                       bin;
    cplx16_t                    h;
    logic                       power_zero;
    wide_t                      denom;
    logic [RelProductWidth-1:0] rel_product;
  } rel_sum_t;

  // Tag carried through the gain reciprocal
  typedef struct packed {
    logic                train;
    logic                last;
    bin_t                bin;
    cplx16_t             h_conj;
    logic [RelWidth-1:0] reliability;
  } gain_tag_t;

  localparam int GainTagWidth = $bits(gain_tag_t);

  state_e                                          state_q;
  state_e                                          state_d;
  logic        [  NumPktSlots-1:0][NoiseWidth-1:0] noise_q;
  pkt_id_t                                         sym_pkt_q;
  fft_exp_t                                        sym_exp_q;
  fft_size_e                                       size_q;
  ce_cfg_t                                         cfg_q;
  logic        [   CountWidth-1:0]                 count_q;
  logic        [   CountWidth-1:0]                 num_bins;
  logic        [   CountWidth-1:0]                 num_slots;
  wide_t                                           sigma_d;
  wide_t                                           sigma_q;
  logic                                            sigma_valid_q;
  logic        [SigmaOutWidth-1:0]                 sigma_inv_mant_q;
  logic        [RecipExpWidth-1:0]                 sigma_inv_exp_q;
  logic                                            sigma_inv_zero_q;
  logic                                            sigma_recip_valid;
  logic        [SigmaOutWidth-1:0]                 sigma_recip_mant;
  logic        [RecipExpWidth-1:0]                 sigma_recip_exp;
  logic                                            sigma_recip_zero;
  logic                                            issue_valid_q1;
  slot_t                                           issue_slot_q1;
  logic                                            slot_valid_q2;
  slot_t                                           slot_q2;
  logic                                            slot_valid_q3;
  slot_t                                           slot_q3;
  logic                                            tone_train_q3;
  unit_value_e                                     tone_value_q3;
  ls_entry_t                                       ls_d3;
  logic                                            ls_valid_q4;
  ls_entry_t                                       ls_q4;
  logic                                            est_valid_q8;
  est_t                                            est_q8;
  logic                                            square_valid_q9;
  square_t                                         square_q9;
  logic                                            power_valid_q10;
  power_t                                          power_q10;
  logic        [   RecipInWidth:0]                 denom_d10;
  logic                                            rel_part_valid_q11;
  rel_part_t                                       rel_part_q11;
  logic                                            rel_sum_valid_q12;
  rel_sum_t                                        rel_sum_q12;
  logic                                            gain_in_valid_q13;
  wide_t                                           gain_in_denom_q13;
  gain_tag_t                                       gain_in_tag_q13;
  logic        [     RelWidth-1:0]                 reliability_d13;
  logic                                            gain_out_valid;
  logic        [ GainOutWidth-1:0]                 gain_out_mant;
  logic        [RecipExpWidth-1:0]                 gain_out_exp;
  logic                                            gain_out_zero;
  gain_tag_t                                       gain_out_tag;
  logic                                            write_last;

  // Descriptor and tone fields that belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                            unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{fft_ce_sym.kind, fft_ce_sym.number, fft_ce_sym.buffer,
      cfg_ce_tone_rd_data.reserved, cfg_ce_tone_rd_data.pilot_value, cfg_ce_tone_rd_data.kind};

  // Per-packet noise from fine timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q <= '0;
    end else if (ft_ce_noise_valid) begin
      noise_q[seq_ce_pkt] <= ft_ce_noise;
    end
  end

  // Control
  assign num_bins  = CountWidth'(128) << size_q;
  assign num_slots = num_bins + CountWidth'(2);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:    if (fft_ce_sym_valid) state_d = StNoise;
      StNoise:   state_d = StRecip;
      StRecip:   if (sigma_recip_valid) state_d = StPass;
      StPass:    if (count_q == num_slots - CountWidth'(1)) state_d = StDrain;
      StDrain:   if (write_last) state_d = StReport;
      StReport:  state_d = StRelease;
      StRelease: state_d = StIdle;
      default:   state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // Latch the descriptor and configuration
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_pkt_q <= '0;
      sym_exp_q <= '0;
      size_q <= Fft128;
      cfg_q <= '0;
    end else if (state_q == StIdle && fft_ce_sym_valid) begin
      sym_pkt_q <= fft_ce_sym.pkt;
      sym_exp_q <= fft_ce_sym.exponent;
      size_q <= cfg_ce_size;
      cfg_q <= cfg_ce;
    end
  end

  // Count pass slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (state_q == StRecip) begin
      count_q <= '0;
    end else if (state_q == StPass) begin
      count_q <= count_q + CountWidth'(1);
    end
  end

  assign ce_x_busy        = state_q != StIdle;
  assign ce_eq_lts_valid  = state_q == StReport;
  assign ce_eq_lts_pkt    = sym_pkt_q;
  assign ce_eq_lts_exp    = sym_exp_q;
  assign ce_fft_sym_ready = state_q == StRelease;

  // Scale the noise into transform units, N * noise / 4^e with FracBits fraction bits
  always_comb begin
    int shift;
    wide_t noise;
    noise = wide_t'(noise_q[sym_pkt_q]);
    shift = 7 + int'(size_q) + FracBits - 2 * int'(sym_exp_q);
    if (shift >= 0) begin
      sigma_d = noise << shift;
    end else begin
      sigma_d = (noise + (wide_t'(1) << (-shift - 1))) >> (-shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma_valid_q <= 1'b0;
    end else if (sigma_valid_q || (state_q == StNoise)) begin
      sigma_valid_q <= state_q == StNoise;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StNoise) begin
      sigma_q <= sigma_d;
    end
  end

  // Reciprocal of the noise, once per packet
  mgo_recip #(
      .InWidth (RecipInWidth),
      .OutWidth(SigmaOutWidth),
      .TagWidth(1)
  ) u_sigma_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sigma_valid_q),
      .in_x     (sigma_q),
      .in_tag   (1'b0),
      .out_valid(sigma_recip_valid),
      .out_mant (sigma_recip_mant),
      .out_exp  (sigma_recip_exp),
      .out_zero (sigma_recip_zero),
      // The noise reciprocal needs no tag.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_tag  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (sigma_recip_valid) begin
      sigma_inv_mant_q <= sigma_recip_mant;
      sigma_inv_exp_q  <= sigma_recip_exp;
      sigma_inv_zero_q <= sigma_recip_zero;
    end
  end

  // Issue reads in ascending tone order, then two padding slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q1 <= 1'b0;
    end else if (issue_valid_q1 || (state_q == StPass)) begin
      issue_valid_q1 <= state_q == StPass;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StPass) begin
      issue_slot_q1.real_bin <= count_q < num_bins;
      issue_slot_q1.last <= count_q == num_bins - CountWidth'(1);
      issue_slot_q1.bin <= bin_t'(count_q ^ (num_bins >> 1)) & bin_t'(num_bins - CountWidth'(1));
    end
  end

  assign ce_fft_rd_valid    = issue_valid_q1 & issue_slot_q1.real_bin;
  assign ce_fft_rd_bin      = issue_slot_q1.bin;
  assign ce_cfg_tone_rd_en  = issue_valid_q1 & issue_slot_q1.real_bin;
  assign ce_cfg_tone_rd_bin = issue_slot_q1.bin;

  // Wait for the tone entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q2 <= 1'b0;
      slot_valid_q3 <= 1'b0;
    end else if (issue_valid_q1 || slot_valid_q2 || slot_valid_q3) begin
      slot_valid_q2 <= issue_valid_q1;
      slot_valid_q3 <= slot_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_q1) begin
      slot_q2 <= issue_slot_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_q2) begin
      slot_q3 <= slot_q2;
      tone_train_q3 <= cfg_ce_tone_rd_data.train;
      tone_value_q3 <= cfg_ce_tone_rd_data.train_value;
    end
  end

  // LS estimate, H = Y * conj(X)
  always_comb begin
    ls_t y_re;
    ls_t y_im;
    y_re        = ls_t'(fft_ce_rd_data.re);
    y_im        = ls_t'(fft_ce_rd_data.im);
    ls_d3.slot  = slot_q3;
    ls_d3.train = slot_q3.real_bin & tone_train_q3;
    unique case (tone_value_q3)
      ValPlusOne: begin
        ls_d3.re = y_re;
        ls_d3.im = y_im;
      end
      ValPlusJ: begin
        ls_d3.re = y_im;
        ls_d3.im = -y_re;
      end
      ValMinusOne: begin
        ls_d3.re = -y_re;
        ls_d3.im = -y_im;
      end
      default: begin
        ls_d3.re = -y_im;
        ls_d3.im = y_re;
      end
    endcase

    // Zero other tones so that padding slots never carry stale readout data into a window
    if (!ls_d3.train) begin
      ls_d3.re = '0;
      ls_d3.im = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_valid_q4 <= 1'b0;
    end else if (ls_valid_q4 || slot_valid_q3) begin
      ls_valid_q4 <= slot_valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_q3) begin
      ls_q4 <= ls_d3;
    end
  end

  // Smoothing across frequency
  mgo_chanest_smooth #(
      .LsWidth(LsWidth)
  ) u_smooth (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == StRecip),
      .cfg      (cfg_q),
      .in_valid (ls_valid_q4),
      .in_real  (ls_q4.slot.real_bin),
      .in_train (ls_q4.train),
      .in_last  (ls_q4.slot.last),
      .in_bin   (ls_q4.slot.bin),
      .in_re    (ls_q4.re),
      .in_im    (ls_q4.im),
      .out_valid(est_valid_q8),
      .out_train(est_q8.train),
      .out_last (est_q8.last),
      .out_bin  (est_q8.bin),
      .out_h    (est_q8.h)
  );

  // Squares of the estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q9 <= 1'b0;
    end else if (square_valid_q9 || est_valid_q8) begin
      square_valid_q9 <= est_valid_q8;
    end
  end

  always_ff @(posedge clk) begin
    if (est_valid_q8) begin
      square_q9.train <= est_q8.train;
      square_q9.last  <= est_q8.last;
      square_q9.bin   <= est_q8.bin;
      square_q9.h     <= est_q8.h;
      square_q9.re_sq <= est_q8.h.re * est_q8.h.re;
      square_q9.im_sq <= est_q8.h.im * est_q8.h.im;
    end
  end

  // Power of the estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q10 <= 1'b0;
    end else if (power_valid_q10 || square_valid_q9) begin
      power_valid_q10 <= square_valid_q9;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q9) begin
      power_q10.train <= square_q9.train;
      power_q10.last  <= square_q9.last;
      power_q10.bin   <= square_q9.bin;
      power_q10.h     <= square_q9.h;
      power_q10.power <= unsigned'(square_q9.re_sq) + unsigned'(square_q9.im_sq);
    end
  end

  // Denominator and reliability partial products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_part_valid_q11 <= 1'b0;
    end else if (rel_part_valid_q11 || power_valid_q10) begin
      rel_part_valid_q11 <= power_valid_q10;
    end
  end

  assign denom_d10 = ((RecipInWidth + 1)'(power_q10.power) << FracBits) +
      (RecipInWidth + 1)'(sigma_q);

  always_ff @(posedge clk) begin
    if (power_valid_q10) begin
      rel_part_q11.train      <= power_q10.train;
      rel_part_q11.last       <= power_q10.last;
      rel_part_q11.bin        <= power_q10.bin;
      rel_part_q11.h          <= power_q10.h;
      rel_part_q11.power_zero <= power_q10.power == '0;
      rel_part_q11.denom      <= denom_d10[RecipInWidth] ? '1 : denom_d10[RecipInWidth-1:0];
      rel_part_q11.rel_high   <= power_q10.power[EnergyWidth-1:SampleWidth] * sigma_inv_mant_q;
      rel_part_q11.rel_low    <= power_q10.power[SampleWidth-1:0] * sigma_inv_mant_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_sum_valid_q12 <= 1'b0;
    end else if (rel_sum_valid_q12 || rel_part_valid_q11) begin
      rel_sum_valid_q12 <= rel_part_valid_q11;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_part_valid_q11) begin
      rel_sum_q12.train <= rel_part_q11.train;
      rel_sum_q12.last <= rel_part_q11.last;
      rel_sum_q12.bin <= rel_part_q11.bin;
      rel_sum_q12.h <= rel_part_q11.h;
      rel_sum_q12.power_zero <= rel_part_q11.power_zero;
      rel_sum_q12.denom <= rel_part_q11.denom;
      rel_sum_q12.rel_product <= (RelProductWidth'(rel_part_q11.rel_high) << SampleWidth) +
          RelProductWidth'(rel_part_q11.rel_low);
    end
  end

  // Reliability as UQ10.6, |H|^2 * mant >> (16 + exp - 12)
  always_comb begin
    logic [ShiftWidth:0] shift;
    logic [RelProductWidth-1:0] scaled;
    shift  = (ShiftWidth + 1)'(sigma_inv_exp_q) + (ShiftWidth + 1)'(SigmaOutWidth - 2 * FracBits);
    scaled = (rel_sum_q12.rel_product + ((RelProductWidth'(1) << shift) >> 1)) >> shift;
    if (sigma_inv_zero_q) begin
      reliability_d13 = rel_sum_q12.power_zero ? '0 : RelMax;
    end else if (scaled > RelProductWidth'(RelMax)) begin
      reliability_d13 = RelMax;
    end else begin
      reliability_d13 = RelWidth'(scaled);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_in_valid_q13 <= 1'b0;
    end else if (gain_in_valid_q13 || rel_sum_valid_q12) begin
      gain_in_valid_q13 <= rel_sum_valid_q12;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_sum_valid_q12) begin
      gain_in_denom_q13 <= rel_sum_q12.denom;
      gain_in_tag_q13.train <= rel_sum_q12.train;
      gain_in_tag_q13.last <= rel_sum_q12.last;
      gain_in_tag_q13.bin <= rel_sum_q12.bin;
      gain_in_tag_q13.h_conj.re <= rel_sum_q12.h.re;
      gain_in_tag_q13.h_conj.im <= rel_sum_q12.h.im == -16'sd32768 ? 16'sd32767 : -rel_sum_q12.h.im;
      gain_in_tag_q13.reliability <= reliability_d13;
    end
  end

  // Per-tone MMSE gain, 1 / (|H|^2 + sigma^2)
  mgo_recip #(
      .InWidth (RecipInWidth),
      .OutWidth(GainOutWidth),
      .TagWidth(GainTagWidth)
  ) u_gain_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gain_in_valid_q13),
      .in_x     (gain_in_denom_q13),
      .in_tag   (gain_in_tag_q13),
      .out_valid(gain_out_valid),
      .out_mant (gain_out_mant),
      .out_exp  (gain_out_exp),
      .out_zero (gain_out_zero),
      .out_tag  (gain_out_tag)
  );

  // Write the store, all zeros off the training tones
  always_comb begin
    ce_store_wdata = '0;
    if (gain_out_tag.train) begin
      ce_store_wdata.h_conj      = gain_out_tag.h_conj;
      ce_store_wdata.reliability = gain_out_tag.reliability;
      // A denominator below 1.0 saturates the gain and one of 2^32 or more flushes it.
      if (gain_out_zero || gain_out_exp < RecipExpWidth'(FracBits)) begin
        ce_store_wdata.gain_mant = '1;
        ce_store_wdata.gain_exp  = '0;
      end else if (gain_out_exp > RecipExpWidth'(FracBits + 31)) begin
        ce_store_wdata.gain_mant = '0;
        ce_store_wdata.gain_exp  = '0;
      end else begin
        ce_store_wdata.gain_mant = gain_out_mant;
        ce_store_wdata.gain_exp  = 5'(gain_out_exp - RecipExpWidth'(FracBits));
      end
    end
  end

  assign ce_store_wr_en = gain_out_valid;
  assign ce_store_addr  = gain_out_tag.bin;
  assign write_last     = gain_out_valid & gain_out_tag.last;

endmodule
