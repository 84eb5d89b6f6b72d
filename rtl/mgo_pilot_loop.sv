// Pilot slope, carrier loop and timing loop sequencer

module mgo_pilot_loop
  import mgo_pkg::*;
  import mgo_pilot_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // The pilot count is used by the unit top.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pilot_cfg_t                    cfg_pilot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fft_size_e                     cfg_pilot_size,
    input  logic                          pass_loop_kill,
    input  logic                          pass_loop_reset,
    input  pkt_id_t                       pass_loop_pkt,
    input  logic                          pilot_loop_mul,
    input  product_t                      mul_loop_product,
    input  logic                          est_loop_slope,
    input  logic                          pilot_loop_timing,
    input  logic                          est_loop_carrier,
    input  logic                          div_x_valid,
    input  logic       [InvMantWidth-1:0] div_x_mant,
    input  logic       [ InvExpWidth-1:0] div_x_exp,
    output mul_b_t                        loop_mul_b,
    output logic                          loop_mul_theta0,
    output logic                          loop_x_mul_want,
    output logic                          loop_x_carrier,
    output logic                          loop_x_slope_fire,
    output logic                          loop_x_slope_write,
    output phase_t                        loop_x_slope,
    output logic                          loop_x_theta1_done,
    output phase_t                        loop_x_theta1,
    output phase_t                        loop_x_drift,
    output pkt_id_t                       loop_x_pkt,
    output logic                          loop_x_idle,
    output logic                          loop_x_held,
    output logic                          loop_x_busy,
    output logic                          pilot_derot_track_valid,
    output pkt_id_t                       pilot_derot_track_pkt,
    output freq_t                         pilot_derot_track_freq,
    output phase_t                        pilot_derot_track_phase,
    output logic                          pilot_fft_adjust_valid,
    output pkt_id_t                       pilot_fft_adjust_pkt,
    output logic                          pilot_fft_adjust_late
);

  // Round-shift amounts less one
  localparam logic [ShiftWidth-1:0] PropShift = ShiftWidth'(8 - 1);
  localparam logic [ShiftWidth-1:0] IntShift = ShiftWidth'(11 - 1);
  localparam logic [ShiftWidth-1:0] SlopeShift = ShiftWidth'(3 - 1);
  localparam logic [ShiftWidth-1:0] FreqShift = ShiftWidth'(11 + 7 - 1);

  typedef enum logic [3:0] {
    LoopIdle            = 4'd0,
    SlopeWait           = 4'd1,
    SlopeMultiply       = 4'd2,
    SlopeRound          = 4'd3,
    SlopeSubtract       = 4'd4,
    TimingIntegral      = 4'd5,
    TimingProportional  = 4'd6,
    TimingRate          = 4'd7,
    TimingDrift         = 4'd8,
    TimingAddRate       = 4'd9,
    TimingSlip          = 4'd10,
    TimingForecast      = 4'd11,
    TimingHeld          = 4'd12,
    CarrierIntegral     = 4'd13,
    CarrierProportional = 4'd14,
    CarrierFreq         = 4'd15
  } loop_state_e;

  loop_state_e                  state_q;
  loop_state_e                  state_d;
  logic                         carrier_state;
  logic                         mul_state;
  logic                         mul_fire;
  mul_b_t                       mul_b_q;
  logic                         mul_b_load;
  mul_b_t                       mul_b_d;
  product_t                     product_q;
  logic        [ShiftWidth-1:0] shift_q;
  logic        [ShiftWidth-1:0] shift_d;
  logic                         round_valid_q;
  phase_t                       round_q;
  phase_t                       round_d;
  phase_t                       add_a;
  phase_t                       add_b;
  logic                         add_carry;
  phase_t                       add_sum;
  phase_t                       slip;
  phase_t                       slip_term;
  logic                         forecast_late;
  logic                         forecast_early;
  phase_t                       theta1_q;
  phase_t                       rate_q;
  phase_t                       drift_q;
  adjust_t                      pending_q;
  freq_t                        freq_q;
  phase_t                       rate_next_q;
  phase_t                       drift_next_q;
  adjust_t                      pending_next_q;
  pkt_id_t                      pkt_q;

  assign carrier_state = state_q == CarrierIntegral || state_q == CarrierProportional ||
      state_q == CarrierFreq;
  assign mul_state = state_q == SlopeMultiply || state_q == TimingIntegral ||
      state_q == TimingProportional || state_q == CarrierIntegral ||
      state_q == CarrierProportional;

  // A pilot keeps the multiplier, the step waits
  assign mul_fire = mul_state && !pilot_loop_mul;

  // Sequence the steps
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LoopIdle: ;
      SlopeWait: begin
        if (div_x_valid) begin
          state_d = SlopeMultiply;
        end
      end
      SlopeMultiply: begin
        if (mul_fire) begin
          state_d = SlopeRound;
        end
      end
      SlopeRound: state_d = SlopeSubtract;
      SlopeSubtract: state_d = LoopIdle;
      TimingIntegral: begin
        if (mul_fire) begin
          state_d = TimingProportional;
        end
      end
      TimingProportional: begin
        if (mul_fire) begin
          state_d = TimingRate;
        end
      end
      TimingRate: state_d = TimingDrift;
      TimingDrift: state_d = TimingAddRate;
      TimingAddRate: state_d = TimingSlip;
      TimingSlip: state_d = TimingForecast;
      TimingForecast: state_d = TimingHeld;
      TimingHeld: ;
      CarrierIntegral: begin
        if (mul_fire) begin
          state_d = CarrierProportional;
        end
      end
      CarrierProportional: begin
        if (mul_fire) begin
          state_d = CarrierFreq;
        end
      end
      CarrierFreq: state_d = LoopIdle;
      default: state_d = LoopIdle;
    endcase

    // A new pass ends the slope and timing steps of the old one, but not its carrier steps
    if (est_loop_slope) begin
      state_d = div_x_valid ? SlopeMultiply : SlopeWait;
    end
    if (pilot_loop_timing) begin
      state_d = TimingIntegral;
    end
    if (pass_loop_kill && !carrier_state) begin
      state_d = LoopIdle;
    end
    if (est_loop_carrier) begin
      state_d = CarrierIntegral;
    end
    if (pass_loop_reset) begin
      state_d = LoopIdle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LoopIdle;
    end else if (state_d != state_q) begin
      state_q <= state_d;
    end
  end

  // Multiplier operand B, loaded a cycle ahead
  always_comb begin
    mul_b_load = 1'b1;
    mul_b_d    = mul_b_q;
    if (est_loop_carrier) begin
      mul_b_d = mul_b_t'({1'b0, cfg_pilot.carrier_ki});
    end else if (state_q == CarrierIntegral && mul_fire) begin
      mul_b_d = mul_b_t'({1'b0, cfg_pilot.carrier_kp});
    end else if (pilot_loop_timing) begin
      mul_b_d = -mul_b_t'({1'b0, cfg_pilot.timing_ki});
    end else if (state_q == TimingIntegral && mul_fire) begin
      mul_b_d = -mul_b_t'({1'b0, cfg_pilot.timing_kp});
    end else if ((est_loop_slope || state_q == SlopeWait) && div_x_valid) begin
      mul_b_d = mul_b_t'({1'b0, div_x_mant});
    end else begin
      mul_b_load = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_b_q <= '0;
    end else if (mul_b_load) begin
      mul_b_q <= mul_b_d;
    end
  end

  assign loop_mul_b = mul_b_q;
  assign loop_mul_theta0 = (state_q == CarrierIntegral || state_q == CarrierProportional) &&
      !pilot_loop_mul;
  assign loop_x_mul_want = mul_state;
  assign loop_x_carrier = carrier_state;
  assign loop_x_slope_fire = state_q == SlopeMultiply && mul_fire;

  // Product and its shift
  always_comb begin
    unique case (state_q)
      SlopeMultiply:   shift_d = SlopeShift + ShiftWidth'(div_x_exp);
      TimingIntegral:  shift_d = IntShift;
      CarrierIntegral: shift_d = FreqShift + ShiftWidth'(cfg_pilot_size);
      default:         shift_d = PropShift;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= '0;
      shift_q   <= '0;
    end else if (mul_fire) begin
      product_q <= mul_loop_product;
      shift_q   <= shift_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
    end else if (mul_fire || round_valid_q) begin
      round_valid_q <= mul_fire;
    end
  end

  // Round half up: shift to one bit below the result, add one, drop that bit.
  // Every product fits the phase word after its shift, so nothing saturates.
  always_comb begin
    logic [PhaseWidth:0] shifted;
    shifted = (PhaseWidth + 1)'(product_q >>> shift_q);
    round_d = PhaseWidth'(prefix_add(add_word_t'(shifted), '0, 1'b1) >> 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= '0;
    end else if (round_valid_q) begin
      round_q <= round_d;
    end
  end

  // One sample of drift in slope units is 2^32 / N
  assign slip = phase_t'(1) <<< (PhaseWidth - 7 - int'(cfg_pilot_size));

  always_comb begin
    slip_term = '0;
    if (pending_q.active) begin
      slip_term = pending_q.late ? ~slip : slip;
    end
  end

  // Loop adder
  always_comb begin
    add_a     = drift_q;
    add_b     = round_q;
    add_carry = 1'b0;
    if (pilot_loop_timing) begin
      add_b = theta1_q;
    end else begin
      unique case (state_q)
        SlopeSubtract: begin
          add_a     = ~drift_q;
          add_carry = 1'b1;
        end
        TimingRate:  add_a = rate_q;
        TimingAddRate: begin
          add_a = drift_next_q;
          add_b = rate_next_q;
        end
        TimingSlip: begin
          add_a     = drift_next_q;
          add_b     = slip_term;
          add_carry = pending_q.active && pending_q.late;
        end
        TimingForecast: begin
          add_a = drift_next_q;
          add_b = rate_next_q;
        end
        CarrierFreq: add_a = freq_q;
        default:     ;
      endcase
    end
  end

  assign add_sum = PhaseWidth'(prefix_add(add_word_t'(add_a), add_word_t'(add_b), add_carry));

  // Forecast against half a sample, by masks of the sample size
  always_comb begin
    logic [PhaseWidth-2:0] below_mask;
    logic [PhaseWidth-2:0] level_mask;
    logic [PhaseWidth-2:0] above_mask;
    logic [PhaseWidth-2:0] magnitude;
    level_mask = (PhaseWidth - 1)'(slip >>> 1);
    below_mask = level_mask - (PhaseWidth - 1)'(1);
    above_mask = ~(below_mask | level_mask);
    magnitude = add_sum[PhaseWidth-2:0];
    forecast_late = !add_sum[PhaseWidth-1] && ((|(magnitude & above_mask)) ||
        ((|(magnitude & level_mask)) && (|(magnitude & below_mask))));
    forecast_early = add_sum[PhaseWidth-1] && (|(~magnitude & (above_mask | level_mask)));
  end

  // Slope of the first pass, and its residual for the timing steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta1_q <= '0;
    end else if (state_q == SlopeSubtract) begin
      theta1_q <= add_sum;
    end
  end

  assign loop_x_theta1_done = state_q == SlopeSubtract;
  assign loop_x_theta1      = theta1_q;
  assign loop_x_slope_write = pilot_loop_timing;
  assign loop_x_slope       = add_sum;

  // Timing update, held until the second pass completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_next_q    <= '0;
      drift_next_q   <= '0;
      pending_next_q <= '0;
    end else if (!pilot_loop_timing && (state_q == TimingRate || state_q == TimingDrift ||
                 state_q == TimingAddRate || state_q == TimingSlip ||
                 state_q == TimingForecast)) begin
      if (state_q == TimingRate) begin
        rate_next_q <= add_sum;
      end
      if (state_q == TimingDrift || state_q == TimingAddRate || state_q == TimingSlip) begin
        drift_next_q <= add_sum;
      end
      if (state_q == TimingForecast) begin
        pending_next_q.active <= forecast_late || forecast_early;
        pending_next_q.late   <= forecast_late;
      end
    end
  end

  // Loop state, reset on a new packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_q     <= '0;
      rate_q    <= '0;
      drift_q   <= '0;
      pending_q <= '0;
      freq_q    <= '0;
    end else if (pass_loop_reset) begin
      pkt_q     <= pass_loop_pkt;
      rate_q    <= '0;
      drift_q   <= '0;
      pending_q <= '0;
      freq_q    <= '0;
    end else if (est_loop_carrier || state_q == CarrierFreq) begin
      if (est_loop_carrier && state_q == TimingHeld) begin
        rate_q    <= rate_next_q;
        drift_q   <= drift_next_q;
        pending_q <= pending_next_q;
      end
      if (state_q == CarrierFreq) begin
        freq_q <= add_sum;
      end
    end
  end

  assign loop_x_drift = drift_q;
  assign loop_x_pkt   = pkt_q;
  assign loop_x_idle  = state_q == LoopIdle;
  assign loop_x_held  = state_q == TimingHeld;

  // Loop outputs, applied by the derotator and the FFT at the next window start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_derot_track_valid <= 1'b0;
      pilot_fft_adjust_valid  <= 1'b0;
    end else if (state_q == CarrierFreq || pilot_derot_track_valid) begin
      pilot_derot_track_valid <= state_q == CarrierFreq && !pass_loop_reset;
      pilot_fft_adjust_valid  <= state_q == CarrierFreq && !pass_loop_reset && pending_q.active;
    end
  end

  assign pilot_derot_track_pkt   = pkt_q;
  assign pilot_derot_track_freq  = freq_q;
  assign pilot_derot_track_phase = round_q;
  assign pilot_fft_adjust_pkt    = pkt_q;
  assign pilot_fft_adjust_late   = pending_q.late;

  assign loop_x_busy = state_q != LoopIdle || round_valid_q || pilot_derot_track_valid;

endmodule
