// Pilot tracking and drift loops

module mgo_pilot
  import mgo_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  pilot_cfg_t                      cfg_pilot,
    input  fft_size_e                       cfg_pilot_size,
    input  logic                            eq_pilot_valid,
    input  cplx16_t                         eq_pilot_c,
    input  tone_index_t                     eq_pilot_tone,
    input  logic                            eq_pilot_last,
    input  logic                            eq_pilot_pass,
    input  logic        [SymCountWidth-1:0] eq_pilot_symbol,
    input  pkt_id_t                         eq_pilot_pkt,
    output logic                            pilot_eq_result_valid,
    output logic                            pilot_eq_again,
    output phase_t                          pilot_eq_theta0,
    output phase_t                          pilot_eq_theta1,
    output logic                            pilot_derot_track_valid,
    output pkt_id_t                         pilot_derot_track_pkt,
    output freq_t                           pilot_derot_track_freq,
    output phase_t                          pilot_derot_track_phase,
    output logic                            pilot_fft_adjust_valid,
    output pkt_id_t                         pilot_fft_adjust_pkt,
    output logic                            pilot_fft_adjust_late,
    output logic                            pilot_x_busy
);

  // Widths
  localparam int SumWidth = SampleWidth + 8;
  localparam int ToneSumWidth = ToneIndexWidth + 7;
  localparam int SpreadWidth = 17;
  localparam int InvOutWidth = 16;
  localparam int InvExpWidth = $clog2(SpreadWidth);
  localparam int HalfCountWidth = 7;
  localparam int InvDistWidth = InvOutWidth + HalfCountWidth;
  localparam int SlopeProductWidth = AngleWidth + InvDistWidth + 1;
  localparam int GainWidth = 8;
  localparam int GainProductWidth = PhaseWidth + GainWidth + 1;
  localparam int PropShift = 8;
  localparam int IntShift = 11;
  localparam int RotIterations = 14;
  localparam int VecIterations = 16;

  localparam phase_t PhaseMax = {1'b0, {(PhaseWidth - 1) {1'b1}}};
  localparam phase_t PhaseMin = {1'b1, {(PhaseWidth - 1) {1'b0}}};

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [GainProductWidth-1:0] gain_product_t;

  typedef enum logic [2:0] {
    StIdle      = 3'd0,
    StCollect   = 3'd1,
    StVectorLow = 3'd2,
    StVectorUp  = 3'd3,
    StAngles    = 3'd4,
    StSlope     = 3'd5,
    StResidual  = 3'd6,
    StResult    = 3'd7
  } state_e;

  // Rotation tag
  typedef struct packed {
    logic epoch;
    logic lower;
    logic upper;
    logic last;
  } rot_tag_t;

  // Vectoring tag, upper is clear for the lower half and the full sum
  typedef struct packed {
    logic epoch;
    logic upper;
  } vec_tag_t;

  state_e                                state_q;
  logic                                  in_pass_q;
  logic                                  epoch_q;
  pkt_id_t                               pass_pkt_q;
  logic          [    SymCountWidth-1:0] pass_symbol_q;
  logic                                  pass_second_q;
  logic          [                  7:0] index_q;
  logic          [                  7:0] index_d;
  logic                                  new_pass;
  logic                                  new_packet;
  logic          [                  7:0] pilot_count;
  logic          [   HalfCountWidth-1:0] half_count;
  phase_t                                rot_slope_q;
  phase_t                                rot_slope_d;
  phase_t                                angle_product;
  logic                                  rot_valid_q1;
  cplx16_t                               rot_c_q1;
  angle_t                                rot_angle_q1;
  rot_tag_t                              rot_tag_q1;
  logic                                  rot_out_valid;
  logic signed   [      SampleWidth-1:0] rot_out_re;
  logic signed   [      SampleWidth-1:0] rot_out_im;
  rot_tag_t                              rot_out_tag;
  logic                                  rot_out_live;
  logic          [                  5:0] rot_inflight_q;
  sum_t                                  lower_re_q;
  sum_t                                  lower_im_q;
  sum_t                                  upper_re_q;
  sum_t                                  upper_im_q;
  logic signed   [     ToneSumWidth-1:0] tone_lower_q;
  logic signed   [     ToneSumWidth-1:0] tone_upper_q;
  logic                                  spread_start_q;
  logic                                  spread_valid_q;
  logic          [      SpreadWidth-1:0] spread_q;
  logic signed   [     ToneSumWidth-1:0] spread_d;
  logic                                  spread_busy_q;
  logic                                  inv_out_valid;
  logic          [      InvOutWidth-1:0] inv_out_mant;
  logic          [      InvExpWidth-1:0] inv_out_exp;
  logic                                  inv_out_zero;
  logic                                  inv_valid_q;
  logic          [     InvDistWidth-1:0] inv_dist_q;
  logic          [      InvExpWidth-1:0] inv_exp_q;
  logic                                  vec_in_valid;
  sum_t                                  vec_in_x;
  sum_t                                  vec_in_y;
  vec_tag_t                              vec_in_tag;
  logic                                  vec_out_valid;
  angle_t                                vec_out_angle;
  vec_tag_t                              vec_out_tag;
  logic                                  vec_out_live;
  angle_t                                angle_lower_q;
  angle_t                                angle_upper_q;
  logic                                  angle_lower_seen_q;
  logic                                  angle_upper_seen_q;
  logic signed   [SlopeProductWidth-1:0] slope_product_q;
  phase_t                                residual_q;
  phase_t                                residual_d;
  phase_t                                theta0_q;
  phase_t                                theta1_q;

  // Loop state
  pkt_id_t                               loop_pkt_q;
  phase_t                                drift_q;
  phase_t                                rate_q;
  logic signed   [                  1:0] pending_q;
  freq_t                                 freq_q;
  logic                                  loop_valid_q1;
  logic                                  loop_valid_q2;
  logic                                  loop_valid_q3;
  gain_product_t                         timing_prop_q1;
  gain_product_t                         timing_int_q1;
  gain_product_t                         carrier_prop_q1;
  gain_product_t                         carrier_int_q1;
  phase_t                                timing_prop_q2;
  phase_t                                step_q2;
  phase_t                                forecast_d;
  phase_t                                slip;
  phase_t                                half_slip;

  // Pass bookkeeping
  assign new_pass = eq_pilot_valid && (!in_pass_q || eq_pilot_pkt != pass_pkt_q ||
      eq_pilot_symbol != pass_symbol_q || eq_pilot_pass != pass_second_q);
  assign new_packet = new_pass && !eq_pilot_pass &&
      (eq_pilot_symbol == '0 || eq_pilot_pkt != loop_pkt_q);
  assign index_d = new_pass ? '0 : index_q;
  assign pilot_count = cfg_pilot.num_pilots > 8'(NumPilotsMax) ? 8'(NumPilotsMax) :
      cfg_pilot.num_pilots;
  assign half_count = HalfCountWidth'(pilot_count >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q     <= 1'b0;
      epoch_q       <= 1'b0;
      pass_pkt_q    <= '0;
      pass_symbol_q <= '0;
      pass_second_q <= 1'b0;
      index_q       <= '0;
      rot_slope_q   <= '0;
    end else if (eq_pilot_valid) begin
      in_pass_q <= !eq_pilot_last;
      index_q   <= index_d + 8'd1;
      if (new_pass) begin
        epoch_q       <= !epoch_q;
        pass_pkt_q    <= eq_pilot_pkt;
        pass_symbol_q <= eq_pilot_symbol;
        pass_second_q <= eq_pilot_pass;
        rot_slope_q   <= rot_slope_d;
      end
    end
  end

  // Remove the predicted slope in the first pass and the full slope in the second
  always_comb begin
    rot_slope_d = rot_slope_q;
    if (new_pass) begin
      if (eq_pilot_pass) begin
        rot_slope_d = -theta1_q;
      end else if (new_packet) begin
        rot_slope_d = '0;
      end else begin
        rot_slope_d = drift_q;
      end
    end
  end

  // Keep the product modulo one turn
  assign angle_product = rot_slope_d * phase_t'(eq_pilot_tone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid_q1 <= 1'b0;
    end else if (eq_pilot_valid || rot_valid_q1) begin
      rot_valid_q1 <= eq_pilot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (eq_pilot_valid) begin
      rot_c_q1 <= eq_pilot_c;
      rot_angle_q1     <= angle_t'((angle_product +
          (PhaseWidth)'(1 << (PhaseWidth - AngleWidth - 1))) >> (PhaseWidth - AngleWidth));
      rot_tag_q1.epoch <= new_pass ? !epoch_q : epoch_q;
      rot_tag_q1.lower <= eq_pilot_pass || index_d < 8'(half_count);
      rot_tag_q1.upper <= !eq_pilot_pass && index_d >= pilot_count - 8'(half_count);
      rot_tag_q1.last <= eq_pilot_last;
    end
  end

  // Tone sums of the two halves, for the half distance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_lower_q   <= '0;
      tone_upper_q   <= '0;
      spread_start_q <= 1'b0;
    end else if (eq_pilot_valid || spread_start_q) begin
      spread_start_q <= eq_pilot_valid && eq_pilot_last && !eq_pilot_pass &&
          (new_packet || !inv_valid_q);
      if (eq_pilot_valid && !eq_pilot_pass) begin
        if (new_pass) begin
          tone_lower_q <= '0;
          tone_upper_q <= '0;
        end
        if (index_d < 8'(half_count)) begin
          tone_lower_q <= (new_pass ? '0 : tone_lower_q) + ToneSumWidth'(eq_pilot_tone);
        end
        if (index_d >= pilot_count - 8'(half_count)) begin
          tone_upper_q <= (new_pass ? '0 : tone_upper_q) + ToneSumWidth'(eq_pilot_tone);
        end
      end
    end
  end

  // Reciprocal of the tone spread, once per packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_valid_q <= 1'b0;
    end else if (spread_start_q || spread_valid_q) begin
      spread_valid_q <= spread_start_q;
    end
  end

  assign spread_d = tone_upper_q - tone_lower_q;

  always_ff @(posedge clk) begin
    if (spread_start_q) begin
      spread_q <= spread_d > 0 ? SpreadWidth'(spread_d) : '0;
    end
  end

  mgo_recip #(
      .InWidth (SpreadWidth),
      .OutWidth(InvOutWidth),
      .TagWidth(1)
  ) u_spread_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spread_valid_q),
      .in_x     (spread_q),
      .in_tag   (1'b0),
      .out_valid(inv_out_valid),
      .out_mant (inv_out_mant),
      .out_exp  (inv_out_exp),
      .out_zero (inv_out_zero),
      // One spread is in flight at a time, so no tag is needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_tag  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The inverse half distance is n / spread
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread_busy_q <= 1'b0;
      inv_valid_q   <= 1'b0;
      inv_dist_q    <= '0;
      inv_exp_q     <= '0;
    end else if (spread_start_q || inv_out_valid || new_packet) begin
      if (spread_start_q) begin
        spread_busy_q <= 1'b1;
      end else if (inv_out_valid) begin
        spread_busy_q <= 1'b0;
      end
      if (new_packet) begin
        inv_valid_q <= 1'b0;
      end else if (inv_out_valid) begin
        inv_valid_q <= 1'b1;
        inv_dist_q  <= inv_out_zero ? '0 : InvDistWidth'(inv_out_mant) * InvDistWidth'(half_count);
        inv_exp_q   <= inv_out_exp;
      end
    end
  end

  // Rotate each pilot
  mgo_cordic #(
      .DataWidth   (SampleWidth),
      .AngleWidth  (AngleWidth),
      .Iterations  (RotIterations),
      .StagesPerReg(2),
      .Vectoring   (1'b0),
      .TagWidth    ($bits(rot_tag_t))
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_valid_q1),
      .in_x     (rot_c_q1.re),
      .in_y     (rot_c_q1.im),
      .in_angle (rot_angle_q1),
      .in_tag   (rot_tag_q1),
      .out_valid(rot_out_valid),
      .out_x    (rot_out_re),
      .out_y    (rot_out_im),
      // The residual angle of a rotation is not used.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_angle(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_tag  (rot_out_tag)
  );

  assign rot_out_live = rot_out_valid && rot_out_tag.epoch == epoch_q;

  // Count pilots inside the rotator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_inflight_q <= '0;
    end else if (rot_valid_q1 != rot_out_valid) begin
      rot_inflight_q <= rot_valid_q1 ? rot_inflight_q + 6'd1 : rot_inflight_q - 6'd1;
    end
  end

  // Accumulate the halves, or the whole set in the second pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_re_q <= '0;
      lower_im_q <= '0;
      upper_re_q <= '0;
      upper_im_q <= '0;
    end else if (eq_pilot_valid && new_pass) begin
      lower_re_q <= '0;
      lower_im_q <= '0;
      upper_re_q <= '0;
      upper_im_q <= '0;
    end else if (rot_out_live) begin
      if (rot_out_tag.lower) begin
        lower_re_q <= lower_re_q + sum_t'(rot_out_re);
        lower_im_q <= lower_im_q + sum_t'(rot_out_im);
      end
      if (rot_out_tag.upper) begin
        upper_re_q <= upper_re_q + sum_t'(rot_out_re);
        upper_im_q <= upper_im_q + sum_t'(rot_out_im);
      end
    end
  end

  // Angles of the sums
  assign vec_in_valid = state_q == StVectorLow || state_q == StVectorUp;
  assign vec_in_x = state_q == StVectorUp ? upper_re_q : lower_re_q;
  assign vec_in_y = state_q == StVectorUp ? upper_im_q : lower_im_q;
  assign vec_in_tag.epoch = epoch_q;
  assign vec_in_tag.upper = state_q == StVectorUp;

  mgo_cordic #(
      .DataWidth   (SumWidth),
      .AngleWidth  (AngleWidth),
      .Iterations  (VecIterations),
      .StagesPerReg(2),
      .Vectoring   (1'b1),
      .TagWidth    ($bits(vec_tag_t))
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vec_in_valid),
      .in_x     (vec_in_x),
      .in_y     (vec_in_y),
      .in_angle ('0),
      .in_tag   (vec_in_tag),
      .out_valid(vec_out_valid),
      // Only the angle of a sum is needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_x    (),
      .out_y    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_angle(vec_out_angle),
      .out_tag  (vec_out_tag)
  );

  assign vec_out_live = vec_out_valid && vec_out_tag.epoch == epoch_q;

  // Estimator control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else if (eq_pilot_valid && new_pass) begin
      state_q <= StCollect;
    end else begin
      unique case (state_q)
        StIdle:      ;
        StCollect: begin
          if (rot_out_live && rot_out_tag.last) begin
            state_q <= StVectorLow;
          end
        end
        StVectorLow: state_q <= pass_second_q ? StAngles : StVectorUp;
        StVectorUp:  state_q <= StAngles;
        StAngles: begin
          if (pass_second_q ? angle_lower_seen_q : angle_upper_seen_q) begin
            state_q <= pass_second_q ? StResult : StSlope;
          end
        end
        StSlope: begin
          if (inv_valid_q) begin
            state_q <= StResidual;
          end
        end
        StResidual:  state_q <= StResult;
        StResult:    state_q <= StIdle;
        default:     state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_lower_seen_q <= 1'b0;
      angle_upper_seen_q <= 1'b0;
      angle_lower_q      <= '0;
      angle_upper_q      <= '0;
    end else if (state_q == StVectorLow) begin
      angle_lower_seen_q <= 1'b0;
      angle_upper_seen_q <= 1'b0;
    end else if (vec_out_live) begin
      if (vec_out_tag.upper) begin
        angle_upper_q      <= vec_out_angle;
        angle_upper_seen_q <= 1'b1;
      end else begin
        angle_lower_q      <= vec_out_angle;
        angle_lower_seen_q <= 1'b1;
      end
    end
  end

  // Residual slope, angle difference over the half distance
  always_ff @(posedge clk) begin
    if (state_q == StSlope) begin
      slope_product_q <= (SlopeProductWidth)'(angle_t'(angle_upper_q - angle_lower_q)) *
          $signed({1'b0, inv_dist_q});
    end
  end

  always_comb begin
    logic signed [SlopeProductWidth:0] rounded;
    rounded = (SlopeProductWidth + 1)'(slope_product_q);
    if (inv_exp_q != '0) begin
      rounded = rounded + ((SlopeProductWidth + 1)'(1) <<< (inv_exp_q - InvExpWidth'(1)));
    end
    rounded = rounded >>> inv_exp_q;
    if (rounded > (SlopeProductWidth + 1)'(PhaseMax)) begin
      residual_d = PhaseMax;
    end else if (rounded < (SlopeProductWidth + 1)'(PhaseMin)) begin
      residual_d = PhaseMin;
    end else begin
      residual_d = PhaseWidth'(rounded);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_q <= '0;
      theta0_q   <= '0;
      theta1_q   <= '0;
    end else if (state_q == StResidual) begin
      residual_q <= residual_d;
      theta1_q   <= residual_d - rot_slope_q;
    end else if (state_q == StAngles && pass_second_q && angle_lower_seen_q) begin
      theta0_q <= {angle_lower_q, {(PhaseWidth - AngleWidth) {1'b0}}};
    end
  end

  // Results to the equalizer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_eq_result_valid <= 1'b0;
      pilot_eq_again        <= 1'b0;
    end else if (state_q == StResult || pilot_eq_result_valid) begin
      pilot_eq_result_valid <= state_q == StResult && !(eq_pilot_valid && new_pass);
      pilot_eq_again        <= !pass_second_q;
    end
  end

  assign pilot_eq_theta0 = theta0_q;
  assign pilot_eq_theta1 = theta1_q;

  // Loop gains, proportional and integral
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_valid_q1 <= 1'b0;
      loop_valid_q2 <= 1'b0;
      loop_valid_q3 <= 1'b0;
    end else if (state_q == StResult || loop_valid_q1 || loop_valid_q2 || loop_valid_q3) begin
      loop_valid_q1 <= state_q == StResult && pass_second_q && !(eq_pilot_valid && new_pass);
      loop_valid_q2 <= loop_valid_q1;
      loop_valid_q3 <= loop_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StResult) begin
      timing_prop_q1  <= -gain_product_t'(residual_q) * $signed({1'b0, cfg_pilot.timing_kp});
      timing_int_q1   <= -gain_product_t'(residual_q) * $signed({1'b0, cfg_pilot.timing_ki});
      carrier_prop_q1 <= theta0_q * $signed({1'b0, cfg_pilot.carrier_kp});
      carrier_int_q1  <= theta0_q * $signed({1'b0, cfg_pilot.carrier_ki});
    end
  end

  function automatic phase_t round_shift(gain_product_t value, int shift);
    gain_product_t rounded;
    rounded = (value + (gain_product_t'(1) <<< (shift - 1))) >>> shift;
    if (rounded > gain_product_t'(PhaseMax)) begin
      return PhaseMax;
    end else if (rounded < gain_product_t'(PhaseMin)) begin
      return PhaseMin;
    end
    return PhaseWidth'(rounded);
  endfunction

  // One sample of drift in slope units is 2^32 / N
  assign slip       = phase_t'(1) <<< (PhaseWidth - 7 - int'(cfg_pilot_size));
  assign half_slip  = slip >>> 1;
  assign forecast_d = drift_q + rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_pkt_q     <= '0;
      drift_q        <= '0;
      rate_q         <= '0;
      pending_q      <= '0;
      freq_q         <= '0;
      timing_prop_q2 <= '0;
      step_q2        <= '0;
    end else if (eq_pilot_valid && new_packet) begin
      loop_pkt_q <= eq_pilot_pkt;
      drift_q    <= '0;
      rate_q     <= '0;
      pending_q  <= '0;
      freq_q     <= '0;
    end else if (loop_valid_q1) begin
      rate_q         <= rate_q + round_shift(timing_int_q1, IntShift);
      freq_q         <= freq_q + round_shift(carrier_int_q1, IntShift + 7 + int'(cfg_pilot_size));
      timing_prop_q2 <= round_shift(timing_prop_q1, PropShift);
      step_q2        <= round_shift(carrier_prop_q1, PropShift);
    end else if (loop_valid_q2) begin
      drift_q <= drift_q + rate_q + timing_prop_q2 - (pending_q == 2'sd1 ? slip : '0) +
          (pending_q == -2'sd1 ? slip : '0);
    end else if (loop_valid_q3) begin
      if (forecast_d > half_slip) begin
        pending_q <= 2'sd1;
      end else if (forecast_d < -half_slip) begin
        pending_q <= -2'sd1;
      end else begin
        pending_q <= 2'sd0;
      end
    end
  end

  // Loop outputs, applied by the derotator and the FFT at the next window start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_derot_track_valid <= 1'b0;
      pilot_derot_track_pkt   <= '0;
      pilot_derot_track_freq  <= '0;
      pilot_derot_track_phase <= '0;
      pilot_fft_adjust_valid  <= 1'b0;
      pilot_fft_adjust_pkt    <= '0;
      pilot_fft_adjust_late   <= 1'b0;
    end else if (loop_valid_q3 || pilot_derot_track_valid) begin
      pilot_derot_track_valid <= loop_valid_q3;
      pilot_fft_adjust_valid  <= loop_valid_q3 && (forecast_d > half_slip ||
          forecast_d < -half_slip);
      if (loop_valid_q3) begin
        pilot_derot_track_pkt   <= loop_pkt_q;
        pilot_derot_track_freq  <= freq_q;
        pilot_derot_track_phase <= step_q2;
        pilot_fft_adjust_pkt    <= loop_pkt_q;
        pilot_fft_adjust_late   <= forecast_d > half_slip;
      end
    end
  end

  // A pass cut short leaves the estimator waiting in collect, which needs no clock
  assign pilot_x_busy = (state_q != StIdle && state_q != StCollect) || rot_valid_q1 ||
      rot_inflight_q != '0 || spread_busy_q ||
      spread_start_q || spread_valid_q || loop_valid_q1 || loop_valid_q2 || loop_valid_q3 ||
      pilot_eq_result_valid || pilot_derot_track_valid || pilot_fft_adjust_valid;

endmodule
