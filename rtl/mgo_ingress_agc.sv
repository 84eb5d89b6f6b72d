// Ingress gain control

module mgo_ingress_agc
  import mgo_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // The window and DC fields belong to the ingress datapath.
    /* verilator lint_off UNUSEDSIGNAL */
    input  agc_cfg_t                        cfg_agc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            input_open,
    input  logic                            sample_valid,
    input  logic                            power_valid,
    input  logic        [   PowerWidth-1:0] power,
    input  logic                            seq_ing_start,
    input  logic                            seq_ing_restore,
    output logic                            ing_seq_gain_busy,
    output logic                            gain_valid,
    input  logic                            gain_ready,
    output logic signed [GainStepWidth-1:0] gain_step,
    output logic signed [ StepSumWidth-1:0] step_sum
);

  // Level in 1/64 of the 0.5 dB unit of the target
  localparam int LevelFrac = 6;
  localparam int MantBits = 5;
  localparam int LeadWidth = $clog2(PowerWidth);
  localparam int LevelWidth = 15;
  localparam int ErrWidth = LevelWidth + 1;
  localparam int StepWidth = StepSumWidth;
  localparam int SumMax = (1 << (GainStepWidth - 1)) - 1;
  localparam int TimeWidth = 12;

  typedef logic [LevelWidth-1:0] level_t;
  typedef logic signed [ErrWidth-1:0] err_t;
  typedef logic signed [StepWidth-1:0] step_t;

  typedef enum logic [1:0] {
    AgcIdle    = 2'd0,
    AgcRequest = 2'd1,
    AgcSettle  = 2'd2
  } agc_state_e;

  // 20*log10(2) per octave and 20*log10 of the mantissa, taken at mid-interval
  localparam level_t LevelPerOctave = level_t'(385);

  function automatic level_t mantissa_level(int index);
    real mant;
    mant = 1.0 + (real'(index) + 0.5) / real'(1 << MantBits);
    return level_t'($rtoi(20.0 * $log10(mant) * real'(1 << LevelFrac) + 0.5));
  endfunction

  level_t mant_table[1<<MantBits];

  for (genvar index = 0; index < (1 << MantBits); index++) begin : g_table
    assign mant_table[index] = mantissa_level(index);
  end

  // Normalize the power
  logic lead_valid_q1;
  logic [LeadWidth-1:0] lead_exp_q1;
  logic [MantBits-1:0] lead_mant_q1;
  logic lead_zero_q1;
  logic [LeadWidth-1:0] lead_exp;
  logic [MantBits-1:0] lead_mant;

  function automatic logic [MantBits-1:0] mantissa(logic [PowerWidth-1:0] value,
                                                   logic [LeadWidth-1:0] lead);
    return MantBits'((value << (LeadWidth'(PowerWidth - 1) - lead)) >> (PowerWidth - 1 - MantBits));
  endfunction

  always_comb begin
    lead_exp = '0;
    for (int bit_index = 0; bit_index < PowerWidth; bit_index++) begin
      if (power[bit_index]) begin
        lead_exp = LeadWidth'(bit_index);
      end
    end
  end

  assign lead_mant = mantissa(power, lead_exp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_valid_q1 <= 1'b0;
    end else if (power_valid || lead_valid_q1 || seq_ing_start) begin
      lead_valid_q1 <= power_valid && cfg_agc.enable && !seq_ing_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_exp_q1  <= '0;
      lead_mant_q1 <= '0;
      lead_zero_q1 <= '0;
    end else if (power_valid) begin
      lead_exp_q1  <= lead_exp;
      lead_mant_q1 <= lead_mant;
      lead_zero_q1 <= power == '0;
    end
  end

  // Convert to a level
  logic   level_valid_q2;
  level_t level_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_q2 <= 1'b0;
    end else if (lead_valid_q1 || level_valid_q2 || seq_ing_start) begin
      level_valid_q2 <= lead_valid_q1 && !seq_ing_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q2 <= '0;
    end else if (lead_valid_q1) begin
      level_q2 <= lead_zero_q1 ? '0 :
          LevelWidth'(lead_exp_q1 * LevelPerOctave) + mant_table[lead_mant_q1];
    end
  end

  // Choose a step
  agc_state_e state_q;
  logic restore_pending_q;
  logic live_q;
  logic [3:0] steps_q;
  logic [TimeWidth-1:0] span_count_q;
  logic [TimeWidth-1:0] settle_count_q;
  step_t sum_q;
  err_t level_err;
  err_t level_margin;
  step_t step_raw;
  step_t step_low;
  step_t step_high;
  step_t step_clamped;
  logic step_wanted;
  logic gain_accept;

  assign level_err = err_t'(level_q2) - (err_t'(cfg_agc.target_level) <<< LevelFrac);
  assign level_margin = err_t'(cfg_agc.hysteresis) <<< LevelFrac;

  // Round the level error to whole dB and turn it into a gain change
  always_comb begin
    err_t rounded;
    rounded = (level_err + err_t'(1 <<< LevelFrac)) >>> (LevelFrac + 1);
    if (rounded > err_t'(SumMax)) begin
      step_raw = -step_t'(SumMax);
    end else if (rounded < -err_t'(SumMax)) begin
      step_raw = step_t'(SumMax);
    end else begin
      step_raw = -step_t'(rounded);
    end
  end

  // Keep the packet total within the step range so that one step restores it
  assign step_low = -step_t'(SumMax) - sum_q;
  assign step_high = step_t'(SumMax) - sum_q;
  assign step_clamped = step_raw < step_low ? step_low :
      step_raw > step_high ? step_high : step_raw;

  assign step_wanted = level_valid_q2 && state_q == AgcIdle && live_q && !restore_pending_q &&
      steps_q < cfg_agc.step_limit && span_count_q < cfg_agc.span &&
      (level_err > level_margin || level_err < -level_margin) && step_clamped != '0;

  assign gain_accept = gain_valid && gain_ready;
  assign step_sum = sum_q;
  assign gain_valid = state_q == AgcRequest;
  assign ing_seq_gain_busy = state_q != AgcIdle || restore_pending_q;

  // Step state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AgcIdle;
      gain_step <= '0;
      settle_count_q <= '0;
    end else begin
      unique case (state_q)
        AgcIdle: begin
          if (restore_pending_q && sum_q != '0) begin
            state_q   <= AgcRequest;
            gain_step <= GainStepWidth'(-sum_q);
          end else if (step_wanted) begin
            state_q   <= AgcRequest;
            gain_step <= GainStepWidth'(step_clamped);
          end
        end
        AgcRequest: begin
          if (gain_ready) begin
            state_q <= AgcSettle;
            settle_count_q <= '0;
          end
        end
        // The settle time counts input samples, so it ends at once while the input is closed
        AgcSettle: begin
          if ((settle_count_q >= cfg_agc.settle) || !input_open) begin
            state_q <= AgcIdle;
          end else if (sample_valid) begin
            settle_count_q <= settle_count_q + 1'b1;
          end
        end
        default: state_q <= AgcIdle;
      endcase
    end
  end

  // Packet bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_pending_q <= 1'b0;
      live_q <= 1'b0;
      steps_q <= '0;
      span_count_q <= '0;
      sum_q <= '0;
    end else begin
      if (seq_ing_restore) begin
        restore_pending_q <= 1'b1;
        live_q <= 1'b0;
      end else if (restore_pending_q && state_q == AgcIdle) begin
        restore_pending_q <= 1'b0;
      end else if (seq_ing_start) begin
        live_q <= 1'b1;
      end

      if (seq_ing_start) begin
        steps_q <= '0;
        span_count_q <= '0;
      end else begin
        if (gain_accept && live_q) begin
          steps_q <= steps_q + 1'b1;
        end
        if (sample_valid && live_q && span_count_q != '1) begin
          span_count_q <= span_count_q + 1'b1;
        end
      end

      if (gain_accept) begin
        sum_q <= sum_q + step_t'(gain_step);
      end
    end
  end

endmodule
