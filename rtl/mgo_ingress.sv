// Ingress

module mgo_ingress
  import mgo_pkg::*;
(
    input  logic                            clk,
    input  logic                            gclk,
    input  logic                            rst_n,
    input  logic                            blk_rst_n,
    input  logic                            test_en,
    input  agc_cfg_t                        cfg_ing_agc,
    input  logic                            seq_ing_accept,
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  cplx16_t                         s_axis_tdata,
    output logic                            ing_det_sample_valid,
    output cplx16_t                         ing_det_sample,
    input  cplx16_t                         det_ing_dc,
    output cplx16_t                         ing_det_removed_dc,
    output logic signed [ StepSumWidth-1:0] ing_det_gain_sum,
    input  logic                            seq_ing_start,
    input  logic                            seq_ing_restore,
    output logic                            ing_seq_gain_busy,
    output logic                            ing_derot_sample_valid,
    output cplx17_t                         ing_derot_sample,
    output logic                            ing_ft_saturated,
    output logic                            ing_x_power_valid,
    output logic        [   PowerWidth-1:0] ing_x_power,
    output logic                            ing_cfg_saturated,
    output logic                            gain_valid,
    input  logic                            gain_ready,
    output logic signed [GainStepWidth-1:0] gain_step
);

  localparam int GapWidth = 3;
  localparam logic [GapWidth-1:0] GapCycles = 3'd7;
  localparam int GainFracWidth = 16;
  localparam int GainWidth = GainFracWidth + 6;
  localparam int StepSumMax = (1 << (GainStepWidth - 1)) - 1;
  localparam int GainIndexWidth = $clog2(2 * StepSumMax + 1);
  localparam int ScaledWidth = SampleWidth + GainWidth + 1;
  localparam int SquareWidth = 2 * WideSampleWidth - 1;
  localparam int MagWidth = 2 * WideSampleWidth;
  localparam int WindowLog2Max = 15;
  localparam int AccWidth = MagWidth + WindowLog2Max;
  localparam int CountWidth = WindowLog2Max + 1;
  localparam logic signed [SampleWidth-1:0] SampleMax = 16'sh7fff;
  localparam logic signed [SampleWidth-1:0] SampleMin = -16'sh8000;

  typedef logic [GainWidth-1:0] gain_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // Input handshake, on the free-running clock
  logic [GapWidth-1:0] gap_q;
  logic handshake;
  logic sample_clk;

  assign s_axis_tready = seq_ing_accept && gap_q == '0;
  assign handshake = s_axis_tvalid && s_axis_tready;

  // Hold tready low for seven cycles after each accepted sample, and after rst_n. The gap runs on the block
  // reset, so a soft reset neither shortens it nor adds one, and a sample offered when a soft reset ends is
  // taken in the first cycle the sequencer accepts input.
  always_ff @(posedge clk or negedge blk_rst_n) begin
    if (!blk_rst_n) begin
      gap_q <= GapCycles;
    end else if (handshake || gap_q != '0) begin
      gap_q <= handshake ? GapCycles : gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_det_sample_valid <= 1'b0;
    end else if (handshake || ing_det_sample_valid) begin
      ing_det_sample_valid <= handshake;
    end
  end

  // Register the sample behind its own gate
  mgo_clock_gate u_sample_gate (
      .clk    (clk),
      .en     (handshake),
      .test_en(test_en),
      .gclk   (sample_clk)
  );

  always_ff @(posedge sample_clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_det_sample <= '0;
    end else if (handshake) begin
      ing_det_sample <= s_axis_tdata;
    end
  end

  // Flag saturated samples
  logic det_sample_railed;

  assign det_sample_railed = ing_det_sample.re == SampleMax || ing_det_sample.re == SampleMin ||
      ing_det_sample.im == SampleMax || ing_det_sample.im == SampleMin;
  assign ing_cfg_saturated = ing_det_sample_valid && det_sample_railed;

  // DC removal, power and AGC run on the gated clock from here on
  cplx16_t dc_q;
  logic dc_refresh_q;
  logic signed [StepSumWidth-1:0] step_sum;
  logic restart_pending_q;
  logic hold_q1;
  logic restart_q1;
  logic square_valid_q2;
  logic hold_q2;
  logic restart_q2;
  logic [SquareWidth-1:0] square_re_q2;
  logic [SquareWidth-1:0] square_im_q2;
  logic mag_valid_q3;
  logic hold_q3;
  logic restart_q3;
  logic [MagWidth-1:0] mag_q3;
  logic [AccWidth-1:0] acc_q;
  logic [CountWidth-1:0] count_q;
  logic total_valid_q4;
  logic [AccWidth-1:0] total_q4;
  logic [AccWidth-1:0] acc_sum;
  logic [CountWidth-1:0] count_next;
  logic window_end;

  // Pipeline strobes
  // The gate can close with a strobe in flight, which would then reappear when it opens again, so a
  // start clears every strobe and masks the outputs for its own cycle.
  logic derot_valid_q1;
  logic power_valid_q5;

  assign ing_derot_sample_valid = derot_valid_q1 && !seq_ing_start;
  assign ing_x_power_valid = power_valid_q5 && !seq_ing_start;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      derot_valid_q1 <= 1'b0;
      square_valid_q2 <= 1'b0;
      mag_valid_q3 <= 1'b0;
      total_valid_q4 <= 1'b0;
      power_valid_q5 <= 1'b0;
    end else if (seq_ing_start || ing_det_sample_valid || derot_valid_q1 || square_valid_q2 ||
                 mag_valid_q3 || total_valid_q4 || power_valid_q5) begin
      derot_valid_q1 <= ing_det_sample_valid && !seq_ing_start;
      square_valid_q2 <= ing_derot_sample_valid;
      mag_valid_q3 <= square_valid_q2 && !seq_ing_start;
      total_valid_q4 <= mag_valid_q3 && !hold_q3 && window_end && !seq_ing_start;
      power_valid_q5 <= total_valid_q4 && !seq_ing_start;
    end
  end

  // Remove the held DC estimate, exact at 17 bits, and carry the saturation flag to fine timing
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      ing_derot_sample <= '0;
      ing_ft_saturated <= 1'b0;
      hold_q1 <= '0;
      restart_q1 <= '0;
    end else if (ing_det_sample_valid) begin
      ing_derot_sample.re <= WideSampleWidth'(ing_det_sample.re) - WideSampleWidth'(dc_q.re);
      ing_derot_sample.im <= WideSampleWidth'(ing_det_sample.im) - WideSampleWidth'(dc_q.im);
      ing_ft_saturated <= det_sample_railed;
      hold_q1 <= ing_seq_gain_busy;
      restart_q1 <= restart_pending_q;
    end
  end

  // Tag the first sample after a start so that it opens a new power window
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending_q <= 1'b0;
    end else if (seq_ing_start || ing_det_sample_valid) begin
      restart_pending_q <= seq_ing_start;
    end
  end

  // Gain of every step sum, 2^16 * 10^(S/20) rounded
  function automatic gain_t step_gain(int step);
    return gain_t'($rtoi(real'(1 << GainFracWidth) * 10.0 ** (real'(step) / 20.0) + 0.5));
  endfunction

  gain_t gain_table[2*StepSumMax+1];

  for (genvar index = 0; index <= 2 * StepSumMax; index++) begin : g_gain
    assign gain_table[index] = step_gain(index - StepSumMax);
  end

  // Scale the detector's estimate by the gain steps taken since listen
  gain_t dc_gain;
  logic [GainIndexWidth-1:0] step_index;

  assign step_index = GainIndexWidth'(step_sum + StepSumWidth'(StepSumMax));
  assign dc_gain = cfg_ing_agc.dc_gain ? gain_table[step_index] : gain_t'(1 << GainFracWidth);

  function automatic logic signed [SampleWidth-1:0] scale_dc(logic signed [SampleWidth-1:0] dc,
                                                             gain_t gain);
    scaled_t scaled;
    scaled = (scaled_t'(dc) * $signed({1'b0, gain}) + scaled_t'(1 <<< (GainFracWidth - 1))) >>>
        GainFracWidth;
    if (scaled > scaled_t'(SampleMax)) begin
      return SampleMax;
    end else if (scaled < scaled_t'(SampleMin)) begin
      return SampleMin;
    end
    return SampleWidth'(scaled);
  endfunction

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      dc_refresh_q <= 1'b0;
    end else if (dc_refresh_q || (gain_valid && gain_ready)) begin
      dc_refresh_q <= gain_valid && gain_ready;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      dc_q <= '0;
    end else if (seq_ing_start || dc_refresh_q) begin
      dc_q.re <= scale_dc(det_ing_dc.re, dc_gain);
      dc_q.im <= scale_dc(det_ing_dc.im, dc_gain);
    end
  end

  assign ing_det_removed_dc = dc_q;
  assign ing_det_gain_sum   = step_sum;

  // Square the DC-free sample
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      square_re_q2 <= '0;
      square_im_q2 <= '0;
      hold_q2 <= '0;
      restart_q2 <= '0;
    end else if (ing_derot_sample_valid) begin
      square_re_q2 <= SquareWidth'(ing_derot_sample.re * ing_derot_sample.re);
      square_im_q2 <= SquareWidth'(ing_derot_sample.im * ing_derot_sample.im);
      hold_q2 <= hold_q1;
      restart_q2 <= restart_q1;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      mag_q3 <= '0;
      hold_q3 <= '0;
      restart_q3 <= '0;
    end else if (square_valid_q2) begin
      mag_q3 <= MagWidth'(square_re_q2) + MagWidth'(square_im_q2);
      hold_q3 <= hold_q2;
      restart_q3 <= restart_q2;
    end
  end

  // Accumulate one power window
  assign acc_sum = (restart_q3 ? '0 : acc_q) + AccWidth'(mag_q3);
  assign count_next = (restart_q3 ? '0 : count_q) + 1'b1;
  assign window_end = count_next == CountWidth'(1) << cfg_ing_agc.window_log2;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q   <= '0;
      count_q <= '0;
    end else if (mag_valid_q3) begin
      if (hold_q3 || window_end) begin
        acc_q   <= '0;
        count_q <= '0;
      end else begin
        acc_q   <= acc_sum;
        count_q <= count_next;
      end
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      total_q4 <= '0;
    end else if (mag_valid_q3 && !hold_q3 && window_end) begin
      total_q4 <= acc_sum;
    end
  end

  // Scale the window sum to a mean and limit it to the power field
  logic [AccWidth-1:0] mean;

  assign mean = total_q4 >> cfg_ing_agc.window_log2;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      ing_x_power <= '0;
    end else if (total_valid_q4) begin
      ing_x_power <= (|mean[AccWidth-1:PowerWidth]) ? '1 : PowerWidth'(mean);
    end
  end

  // Gain control
  mgo_ingress_agc u_agc (
      .clk              (gclk),
      .rst_n            (rst_n),
      .cfg_agc          (cfg_ing_agc),
      .input_open       (seq_ing_accept),
      .sample_valid     (ing_det_sample_valid),
      .power_valid      (ing_x_power_valid),
      .power            (ing_x_power),
      .seq_ing_start    (seq_ing_start),
      .seq_ing_restore  (seq_ing_restore),
      .ing_seq_gain_busy(ing_seq_gain_busy),
      .gain_valid       (gain_valid),
      .gain_ready       (gain_ready),
      .gain_step        (gain_step),
      .step_sum         (step_sum)
  );

endmodule
