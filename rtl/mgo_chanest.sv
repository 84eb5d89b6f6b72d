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
    input  logic                         ft_ce_half_scale,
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
  localparam int HalfWidth = EnergyWidth / 2;
  localparam int FracBits = 6;
  localparam int RecipInWidth = 48;
  localparam int RecipExpWidth = $clog2(RecipInWidth);
  localparam int MantWidth = 11;
  localparam int RelPartWidth = HalfWidth + MantWidth;
  localparam int RelProductWidth = EnergyWidth + MantWidth;
  localparam int RelShiftWidth = RelProductWidth + 2;
  localparam int RelKeepWidth = RelWidth + 1;
  localparam int ShiftCountWidth = 5;
  localparam int CountWidth = BinWidth + 1;
  localparam logic [RelWidth-1:0] RelMax = '1;

  typedef logic signed [LsWidth-1:0] ls_t;
  typedef logic [RecipInWidth-1:0] wide_t;

  typedef enum logic [3:0] {
    StIdle    = 4'd0,
    StLoad    = 4'd1,
    StShift   = 4'd2,
    StLaunch  = 4'd3,
    StRecip   = 4'd4,
    StPass    = 4'd5,
    StDrain   = 4'd6,
    StReport  = 4'd7,
    StRelease = 4'd8
  } state_e;

  // Fields that travel with a bin to the store write
  typedef struct packed {
    logic    train;
    logic    power_zero;
    cplx16_t h;
  } est_tag_t;

  // Conjugated and zeroed off the training tones
  typedef struct packed {
    logic                train;
    cplx16_t             h_conj;
    logic [RelWidth-1:0] reliability;
  } write_tag_t;

  state_e                                            state_q;
  state_e                                            state_d;
  logic        [    NumPktSlots-1:0][NoiseWidth-1:0] noise_q;
  logic        [    NumPktSlots-1:0]                 half_scale_q;
  pkt_id_t                                           sym_pkt_q;
  pkt_id_t                                           noise_pkt_q;
  fft_exp_t                                          sym_exp_q;
  fft_size_e                                         size_q;
  ce_cfg_t                                           cfg_q;
  logic        [     CountWidth-1:0]                 count_q;
  logic        [     CountWidth-1:0]                 write_count_q;
  logic        [     CountWidth-1:0]                 num_bins;
  logic        [     CountWidth-1:0]                 num_slots;
  logic                                              phase_q;
  logic                                              issue;
  logic                                              write_last;

  // Noise in transform units
  logic signed [                6:0]                 sigma_shift;
  wide_t                                             sigma_q;
  logic        [ShiftCountWidth-1:0]                 shift_count_q;
  logic                                              shift_left_q;
  logic                                              round_q;
  logic        [      MantWidth-1:0]                 sigma_inv_mant_q;
  logic        [  RecipExpWidth-1:0]                 sigma_inv_exp_q;
  logic                                              sigma_inv_zero_q;

  // Issue, tone and LS estimate
  logic                                              issue_valid_q;
  logic                                              issue_real_q;
  bin_t                                              issue_bin_q;
  logic                                              tone_valid_q;
  logic                                              tone_real_q;
  logic                                              tone_train_q;
  unit_value_e                                       tone_value_q;
  logic                                              ls_valid_q;
  ls_t                                               ls_re;
  ls_t                                               ls_im;

  // Smoothed estimate, one part per cycle, and its power
  logic                                              part_valid;
  logic                                              part_train;
  logic signed [    SampleWidth-1:0]                 part;
  logic        [                1:0]                 part_second_q;
  logic signed [    SampleWidth-1:0]                 h_re_q;
  logic        [    EnergyWidth-1:0]                 part_square;
  logic        [    EnergyWidth-1:0]                 re_square_q;
  logic        [                2:0]                 power_valid_q;
  logic        [    EnergyWidth-1:0]                 power_q;
  est_tag_t                                          power_tag_q;

  // Denominator, reliability and tags
  logic        [     RecipInWidth:0]                 denom_sum;
  logic                                              denom_valid_q;
  wide_t                                             denom_q;
  est_tag_t                                          denom_tag_q;
  logic        [      HalfWidth-1:0]                 rel_operand;
  logic        [   RelPartWidth-1:0]                 rel_part;
  logic        [   RelPartWidth-1:0]                 rel_low_q;
  logic                                              rel_sum_valid_q;
  logic        [RelProductWidth-1:0]                 rel_sum_q;
  logic        [       RelWidth-1:0]                 reliability_d;
  logic                                              rel_valid_q;
  write_tag_t                                        rel_tag_q;
  logic                                              hold_valid_q;
  write_tag_t                                        write_tag_q;

  // Reciprocal, shared by the noise and the per-bin gain
  logic                                              recip_in_valid;
  wide_t                                             recip_in_x;
  logic                                              recip_valid;
  logic        [      MantWidth-1:0]                 recip_mant;
  logic        [  RecipExpWidth-1:0]                 recip_exp;
  logic                                              recip_zero;

  // Descriptor and tone fields that belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                              unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fields = ^{fft_ce_sym.kind, fft_ce_sym.number, fft_ce_sym.buffer,
      cfg_ce_tone_rd_data.reserved, cfg_ce_tone_rd_data.pilot_value, cfg_ce_tone_rd_data.kind};

  // The stage offsets below are aligned for these latencies.
  if (FftReadLatency != 2 || ToneReadLatency != 1) begin : g_bad_latency
    $fatal(1, "mgo_chanest: read latencies do not match the stage alignment");
  end

  // Per-packet noise from fine timing
  for (genvar pkt = 0; pkt < NumPktSlots; pkt++) begin : g_noise
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        noise_q[pkt] <= '0;
        half_scale_q[pkt] <= 1'b0;
      end else if (ft_ce_noise_valid && seq_ce_pkt == pkt_id_t'(pkt)) begin
        noise_q[pkt] <= ft_ce_noise;
        half_scale_q[pkt] <= ft_ce_half_scale;
      end
    end
  end

  // Control
  assign num_bins = CountWidth'(128) << size_q;
  assign num_slots = num_bins + CountWidth'(2);
  assign issue = state_q == StPass && !phase_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:    if (fft_ce_sym_valid) state_d = StLoad;
      StLoad:    state_d = StShift;
      StShift:   if (shift_count_q == '0) state_d = StLaunch;
      StLaunch:  state_d = StRecip;
      StRecip:   if (recip_valid) state_d = StPass;
      StPass:    if (issue && count_q == num_slots - CountWidth'(1)) state_d = StDrain;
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

  // Latch the descriptor and configuration. The noise select has its own copy of the packet, and
  // synthesis would merge the copies, so they are kept.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_pkt_q   <= '0;
      noise_pkt_q <= '0;
      sym_exp_q   <= '0;
      size_q      <= Fft128;
      cfg_q       <= '0;
    end else if (state_q == StIdle && fft_ce_sym_valid) begin
      sym_pkt_q   <= fft_ce_sym.pkt;
      noise_pkt_q <= fft_ce_sym.pkt;
      sym_exp_q   <= fft_ce_sym.exponent;
      size_q      <= cfg_ce_size;
      cfg_q       <= cfg_ce;
    end
  end

  assign ce_x_busy = state_q != StIdle;
  assign ce_eq_lts_valid = state_q == StReport;
  assign ce_eq_lts_pkt = sym_pkt_q;
  assign ce_eq_lts_exp = sym_exp_q;
  assign ce_fft_sym_ready = state_q == StRelease;

  // Scale the noise into transform units, N * noise / 4^(e + h) with FracBits fraction bits, one bit per
  // cycle. A right shift keeps the last bit shifted out and adds it once after the last step, which
  // rounds half up exactly once. The noise is read one cycle after the descriptor is taken, so
  // that a noise word written in that cycle is used.
  assign sigma_shift      = 7'(7 + FracBits) + 7'(size_q) - 7'({sym_exp_q, 1'b0}) -
      7'({half_scale_q[noise_pkt_q], 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_count_q <= '0;
      shift_left_q  <= 1'b0;
    end else if (state_q == StLoad) begin
      shift_count_q <= ShiftCountWidth'(sigma_shift < 0 ? -sigma_shift : sigma_shift);
      shift_left_q  <= sigma_shift >= 0;
    end else if (state_q == StShift && shift_count_q != '0) begin
      shift_count_q <= shift_count_q - ShiftCountWidth'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma_q <= '0;
      round_q <= '0;
    end else begin
      if (state_q == StLoad) begin
        sigma_q <= wide_t'(noise_q[noise_pkt_q]);
        round_q <= 1'b0;
      end else if (state_q == StShift && shift_count_q != '0) begin
        sigma_q <= shift_left_q ? sigma_q << 1 : sigma_q >> 1;
        round_q <= !shift_left_q && sigma_q[0];
      end else if (state_q == StShift) begin
        sigma_q <= sigma_q + wide_t'(round_q);
      end
    end
  end

  // Latch the reciprocal of the noise, once per packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sigma_inv_mant_q <= '0;
      sigma_inv_exp_q  <= '0;
      sigma_inv_zero_q <= '0;
    end else if (state_q == StRecip && recip_valid) begin
      sigma_inv_mant_q <= recip_mant;
      sigma_inv_exp_q  <= recip_exp;
      sigma_inv_zero_q <= recip_zero;
    end
  end

  // Issue reads in ascending tone order, one every other cycle, then two padding slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      count_q <= '0;
    end else if (state_q == StRecip) begin
      phase_q <= 1'b0;
      count_q <= '0;
    end else if (state_q == StPass) begin
      phase_q <= !phase_q;
      if (issue) begin
        count_q <= count_q + CountWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (issue_valid_q || issue) begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_real_q <= '0;
      issue_bin_q  <= '0;
    end else if (issue) begin
      issue_real_q <= count_q < num_bins;
      issue_bin_q  <= bin_t'(count_q ^ (num_bins >> 1)) & bin_t'(num_bins - CountWidth'(1));
    end
  end

  assign ce_fft_rd_valid    = issue_valid_q & issue_real_q;
  assign ce_fft_rd_bin      = issue_bin_q;
  assign ce_cfg_tone_rd_en  = issue_valid_q & issue_real_q;
  assign ce_cfg_tone_rd_bin = issue_bin_q;

  // Take the tone entry one cycle after the read, and the readout one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_valid_q <= 1'b0;
      ls_valid_q   <= 1'b0;
    end else if (issue_valid_q || tone_valid_q || ls_valid_q) begin
      tone_valid_q <= issue_valid_q;
      ls_valid_q   <= tone_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_real_q  <= '0;
      tone_train_q <= '0;
      tone_value_q <= unit_value_e'('0);
    end else begin
      if (tone_valid_q) begin
        tone_real_q  <= issue_real_q;
        tone_train_q <= issue_real_q && cfg_ce_tone_rd_data.train;
        tone_value_q <= cfg_ce_tone_rd_data.train_value;
      end
    end
  end

  // LS estimate from the readout, H = Y * conj(X), with the other tones and the padding zeroed
  always_comb begin
    ls_t y_re;
    ls_t y_im;
    y_re = ls_t'(fft_ce_rd_data.re);
    y_im = ls_t'(fft_ce_rd_data.im);
    unique case (tone_value_q)
      ValPlusOne: begin
        ls_re = y_re;
        ls_im = y_im;
      end
      ValPlusJ: begin
        ls_re = y_im;
        ls_im = -y_re;
      end
      ValMinusOne: begin
        ls_re = -y_re;
        ls_im = -y_im;
      end
      default: begin
        ls_re = -y_im;
        ls_im = y_re;
      end
    endcase
    if (!tone_train_q) begin
      ls_re = '0;
      ls_im = '0;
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
      .in_valid (ls_valid_q),
      .in_real  (tone_real_q),
      .in_train (tone_train_q),
      .in_re    (ls_re),
      .in_im    (ls_im),
      .out_valid(part_valid),
      .out_train(part_train),
      .out_part (part)
  );

  // Square the real part, then add the square of the imaginary part
  assign part_square = EnergyWidth'(part * part);

  // Copies of the stage flags, because each enables more than 64 bits. Synthesis would merge them,
  // so each copy is kept in its own process.
  for (genvar copy = 0; copy < 2; copy++) begin : g_part_second
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        part_second_q[copy] <= 1'b0;
      end else if (part_valid || part_second_q[copy]) begin
        part_second_q[copy] <= part_valid;
      end
    end
  end

  for (genvar copy = 0; copy < 3; copy++) begin : g_power_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        power_valid_q[copy] <= 1'b0;
      end else if (part_second_q[copy%2] || power_valid_q[copy]) begin
        power_valid_q[copy] <= part_second_q[copy%2];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_re_q <= '0;
      re_square_q <= '0;
    end else if (part_valid) begin
      h_re_q      <= part;
      re_square_q <= part_square;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= '0;
      power_tag_q.train <= '0;
      power_tag_q.power_zero <= '0;
    end else if (part_second_q[0]) begin
      power_q                <= re_square_q + part_square;
      power_tag_q.train      <= part_train;
      power_tag_q.power_zero <= h_re_q == '0 && part == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_tag_q.h <= '0;
    end else if (part_second_q[1]) begin
      power_tag_q.h.re <= h_re_q;
      power_tag_q.h.im <= part;
    end
  end

  // Denominator |H|^2 + sigma^2 with FracBits fraction bits, saturated, and the reliability product
  // |H|^2 * m_s, the lower half of the power in the first cycle and the upper half in the second
  assign denom_sum = ((RecipInWidth + 1)'(power_q) << FracBits) + (RecipInWidth + 1)'(sigma_q);
  assign rel_operand = power_valid_q[2] ? power_q[HalfWidth-1:0] : power_q[EnergyWidth-1:HalfWidth];
  assign rel_part = RelPartWidth'(rel_operand * sigma_inv_mant_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denom_valid_q   <= 1'b0;
      rel_sum_valid_q <= 1'b0;
      rel_valid_q     <= 1'b0;
      hold_valid_q    <= 1'b0;
    end else if (power_valid_q[2] || denom_valid_q || rel_sum_valid_q || rel_valid_q || hold_valid_q)
    begin
      denom_valid_q   <= power_valid_q[2];
      rel_sum_valid_q <= denom_valid_q;
      rel_valid_q     <= rel_sum_valid_q;
      hold_valid_q    <= rel_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denom_q <= '0;
    end else if (power_valid_q[0]) begin
      denom_q <= denom_sum[RecipInWidth] ? '1 : denom_sum[RecipInWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      denom_tag_q <= '0;
      rel_low_q   <= '0;
    end else if (power_valid_q[1]) begin
      denom_tag_q <= power_tag_q;
      rel_low_q   <= rel_part;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_sum_q <= '0;
    end else if (denom_valid_q) begin
      rel_sum_q <= RelProductWidth'(rel_low_q) + (RelProductWidth'(rel_part) << HalfWidth);
    end
  end

  // Reliability as UQ10.6, 2 |H|^2 m_s / 2^e_s rounded half up. The product is shifted with one
  // bit below the result, which takes the rounding as an increment of the kept bits.
  always_comb begin
    logic [RelShiftWidth-1:0] shifted;
    shifted = {rel_sum_q, 2'b00} >> sigma_inv_exp_q;
    if (sigma_inv_zero_q) begin
      reliability_d = denom_tag_q.power_zero ? '0 : RelMax;
    end else if (shifted[RelShiftWidth-1:RelKeepWidth] != '0 || &shifted[RelKeepWidth-1:0]) begin
      reliability_d = RelMax;
    end else begin
      reliability_d = RelWidth'((RelKeepWidth'(shifted[RelKeepWidth-1:0]) + RelKeepWidth'(1)) >> 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_tag_q <= '0;
    end else if (rel_sum_valid_q) begin
      rel_tag_q.train <= denom_tag_q.train;
      rel_tag_q.h_conj.re <= denom_tag_q.train ? denom_tag_q.h.re : '0;
      rel_tag_q.h_conj.im   <= !denom_tag_q.train ? '0 :
          (denom_tag_q.h.im == -16'sd32768) ? 16'sd32767 : -denom_tag_q.h.im;
      rel_tag_q.reliability <= denom_tag_q.train ? reliability_d : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tag_q <= '0;
    end else if (hold_valid_q) begin
      write_tag_q <= rel_tag_q;
    end
  end

  // Reciprocal of the noise before the pass, then the gain of every bin
  assign recip_in_valid = state_q == StLaunch || denom_valid_q;
  assign recip_in_x = (state_q == StLaunch) ? sigma_q : denom_q;

  mgo_chanest_recip #(
      .InWidth (RecipInWidth),
      .OutWidth(MantWidth)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_x     (recip_in_x),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_exp  (recip_exp),
      .out_zero (recip_zero)
  );

  // Write the store in ascending tone order, all zeros off the training tones
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count_q <= '0;
    end else if (state_q == StRecip) begin
      write_count_q <= '0;
    end else if (ce_store_wr_en) begin
      write_count_q <= write_count_q + CountWidth'(1);
    end
  end

  assign ce_store_wr_en = recip_valid && (state_q == StPass || state_q == StDrain);
  assign ce_store_addr = bin_t'(write_count_q ^ (num_bins >> 1)) & bin_t'(num_bins - CountWidth'(1));
  assign write_last = ce_store_wr_en && write_count_q == num_bins - CountWidth'(1);

  always_comb begin
    ce_store_wdata             = '0;
    ce_store_wdata.h_conj      = write_tag_q.h_conj;
    ce_store_wdata.reliability = write_tag_q.reliability;
    if (write_tag_q.train) begin
      // A denominator below 1.0 saturates the gain and one of 2^32 or more flushes it.
      if (recip_zero || recip_exp < RecipExpWidth'(FracBits)) begin
        ce_store_wdata.gain_mant = '1;
        ce_store_wdata.gain_exp  = '0;
      end else if (recip_exp > RecipExpWidth'(FracBits + 31)) begin
        ce_store_wdata.gain_mant = '0;
        ce_store_wdata.gain_exp  = '0;
      end else begin
        ce_store_wdata.gain_mant = recip_mant;
        ce_store_wdata.gain_exp  = 5'(recip_exp - RecipExpWidth'(FracBits));
      end
    end
  end

endmodule
