// Detector checker

module mgo_detect_chk
  import mgo_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ing_det_sample_valid,
    input logic                           seq_det_clear,
    input logic                           seq_det_take,
    input logic                           det_seq_trigger,
    input logic                           det_x_coarse_valid,
    input logic                           armed_q,
    input logic        [             8:0] fill_q,
    input logic        [             8:0] lag,
    input logic        [             8:0] window,
    input cplx16_t                        det_ing_dc,
    input logic                           block_dc_valid,
    input logic        [            15:0] settle_q,
    input det_cfg_t                       cfg_det,
    input logic signed [StepSumWidth-1:0] ing_det_gain_sum,
    input logic        [             3:0] quant_shift_q,
    input logic                           seq_det_hdr_wait,
    input cplx16_t                        ing_det_removed_dc,
    input logic                           ing_det_gain_busy,
    input logic                           seq_x_front_en,
    input logic signed [            31:0] dc_re_q,
    input logic signed [            31:0] dc_im_q
);

  localparam int CoarseLatency = 21;
  localparam int MinSpacing = 8;

  // Count clock edges since the last strobe. The clock stops while the receiver is disabled, so the count
  // restarts at the clear of an enable. Every property reads only this cycle and flops that the reset
  // clears, because Verilator keeps a multi-cycle attempt alive across a reset of a gated clock.
  logic [              3:0] since_strobe_q;
  logic                     take_q;
  logic                     clear_q;
  logic [CoarseLatency-1:0] launch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_strobe_q <= '1;
    end else if (seq_det_clear) begin
      since_strobe_q <= '1;
    end else if (ing_det_sample_valid) begin
      since_strobe_q <= '0;
    end else if (since_strobe_q != '1) begin
      since_strobe_q <= since_strobe_q + 1'b1;
    end
  end

  // Remember takes and clears
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q   <= 1'b0;
      clear_q  <= 1'b0;
      launch_q <= '0;
    end else begin
      take_q   <= seq_det_take && !seq_det_clear;
      clear_q  <= seq_det_clear;
      launch_q <= {launch_q[CoarseLatency-2:0], seq_det_take};
    end
  end

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_det_sample_valid && !seq_det_clear |-> since_strobe_q >= 4'(MinSpacing - 1))
  else $error("mgo_detect_chk: sample strobes closer than %0d cycles", MinSpacing);

  // Remember the DC estimate and the takes that may change it
  logic    any_take_q;
  cplx16_t dc_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_take_q <= 1'b0;
      dc_seen_q  <= '0;
    end else begin
      any_take_q <= seq_det_take;
      dc_seen_q  <= det_ing_dc;
    end
  end

  a_dc_held_between_takes :
  assert property (@(posedge clk) disable iff (!rst_n) det_ing_dc != dc_seen_q |-> any_take_q)
  else $error("mgo_detect_chk: DC estimate changed without a take");

  a_block_dc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(block_dc_valid))
  else $error("mgo_detect_chk: block DC validity unknown");

  // The settle count stops at 2^DC_SHIFT, at most 2^15
  a_settle_range :
  assert property (@(posedge clk) disable iff (!rst_n) settle_q != '0 && settle_q <= 16'h8000)
  else $error("mgo_detect_chk: blocker settle count %0d out of range", settle_q);

  a_trigger_armed :
  assert property (@(posedge clk) disable iff (!rst_n) det_seq_trigger |-> armed_q)
  else $error("mgo_detect_chk: trigger while disarmed");

  a_trigger_filled :
  assert property (@(posedge clk) disable iff (!rst_n) det_seq_trigger |-> fill_q >= lag + window)
  else $error("mgo_detect_chk: trigger before lag + window samples");

  a_take_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) !take_q || (!det_seq_trigger && !armed_q))
  else $error("mgo_detect_chk: take did not disarm");

  a_clear_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_q || (!det_seq_trigger && armed_q && fill_q == '0))
  else $error("mgo_detect_chk: clear did not restart the detector");

  a_coarse_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      !launch_q[CoarseLatency-1] || det_x_coarse_valid)
  else $error("mgo_detect_chk: no coarse result %0d cycles after a launch", CoarseLatency);

  // The coarse CORDIC computes one estimate at a time, and a take disarms the detector for at least
  // L + W samples, so no take comes while an estimate is in flight
  a_take_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) seq_det_take |-> launch_q == '0)
  else $error("mgo_detect_chk: take within %0d cycles of the previous one", CoarseLatency);

  // Quantizer shift from the held gain, floor(S / 6.0206) bits on QUANT_SHIFT within 0 to 15
  localparam int StepSumMax = (1 << (GainStepWidth - 1)) - 1;

  function automatic int expected_shift(int quant_shift, int step);
    int shift;
    shift = quant_shift + int'($floor(real'(step) / (20.0 * $log10(2.0))));
    return shift < 0 ? 0 : shift > 15 ? 15 : shift;
  endfunction

  logic [3:0] shift_table[StepSumMax*2+1][16];

  for (genvar step = 0; step <= 2 * StepSumMax; step++) begin : g_step
    for (genvar shift = 0; shift < 16; shift++) begin : g_shift
      assign shift_table[step][shift] = 4'(expected_shift(shift, step - StepSumMax));
    end
  end

  logic       unused_cfg;
  logic [5:0] step_index;
  logic [3:0] shift_expected;
  logic [3:0] shift_expected_q;
  logic       shift_seen_q;

  assign unused_cfg = ^{cfg_det};
  assign step_index = 6'(ing_det_gain_sum + StepSumWidth'(StepSumMax));
  assign shift_expected = shift_table[step_index][cfg_det.quant_shift];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_expected_q <= '0;
      shift_seen_q <= 1'b0;
    end else begin
      shift_expected_q <= shift_expected;
      shift_seen_q <= 1'b1;
    end
  end

  a_quant_shift_follows_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_seen_q |-> quant_shift_q == shift_expected_q)
  else $error("mgo_detect_chk: quantizer shift %0d, expected %0d", quant_shift_q, shift_expected_q);

  a_gain_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_det_gain_sum >= -StepSumWidth'(StepSumMax) && ing_det_gain_sum <= StepSumWidth'(StepSumMax))
  else $error("mgo_detect_chk: gain sum %0d out of range", ing_det_gain_sum);

  // Record whether the last take handed a block mean to the ingress, and whether a quiet sample, the
  // only kind that can store a block, has been strobed since
  logic take_seen_q;
  logic seen_block_q;
  logic quiet_since_q;
  logic quiet_strobe;

  assign quiet_strobe = ing_det_sample_valid && !seq_det_clear && !seq_x_front_en && !det_seq_trigger &&
      !seq_det_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seen_q   <= 1'b0;
      seen_block_q  <= 1'b0;
      quiet_since_q <= 1'b0;
    end else if (seq_det_take) begin
      take_seen_q   <= 1'b1;
      seen_block_q  <= block_dc_valid;
      quiet_since_q <= 1'b0;
    end else if (quiet_strobe) begin
      quiet_since_q <= 1'b1;
    end
  end

  // The ingress keeps the removed DC of the first take of a busy span, so a second take in it must
  // find the same source for the one detector flag to describe that DC
  a_take_source_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_det_take && take_seen_q && !quiet_since_q |-> block_dc_valid == seen_block_q)
  else $error("mgo_detect_chk: DC source changed between takes of one busy span");

  // A sample in a header wait leaves the DC filter at the ingress's estimate two cycles later, when the
  // packet's take handed over a block mean
  logic    hold_q1;
  logic    hold_q2;
  cplx16_t hold_dc_q1;
  cplx16_t hold_dc_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q1 <= 1'b0;
      hold_q2 <= 1'b0;
      hold_dc_q1 <= '0;
      hold_dc_q2 <= '0;
    end else begin
      hold_q1 <= ing_det_sample_valid && seq_det_hdr_wait && !seq_det_clear && seen_block_q;
      hold_q2 <= hold_q1;
      hold_dc_q1 <= ing_det_removed_dc;
      hold_dc_q2 <= hold_dc_q1;
    end
  end

  a_hold_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_q2 |-> dc_re_q == {hold_dc_q2.re, 16'h0000} && dc_im_q == {hold_dc_q2.im, 16'h0000})
  else $error("mgo_detect_chk: DC filter not held at the ingress estimate in a header wait");

  // A busy sample strobed while a gain step is busy, or the first one after it, leaves the DC filter at
  // the ingress's estimate two cycles later, when the packet's take handed over a block mean
  logic step_seen_q;
  logic step_hold_q1;
  logic step_hold_q2;
  logic step_strobe;

  assign step_strobe = ing_det_sample_valid && !seq_det_clear &&
      (seq_x_front_en || det_seq_trigger || seq_det_take) && (ing_det_gain_busy || step_seen_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q  <= 1'b0;
      step_hold_q1 <= 1'b0;
      step_hold_q2 <= 1'b0;
    end else begin
      if (ing_det_gain_busy) begin
        step_seen_q <= 1'b1;
      end else if (ing_det_sample_valid) begin
        step_seen_q <= 1'b0;
      end
      step_hold_q1 <= step_strobe && seen_block_q;
      step_hold_q2 <= step_hold_q1;
    end
  end

  a_hold_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_hold_q2 |-> dc_re_q == {hold_dc_q2.re, 16'h0000} && dc_im_q == {hold_dc_q2.im, 16'h0000})
  else $error("mgo_detect_chk: DC filter not held at the ingress estimate through a gain step");

  // Header-wait and step samples of a packet taken with the blocker's own estimate, which are not held
  c_wait_own :
  cover property (@(posedge clk) disable iff (!rst_n)
      ing_det_sample_valid && seq_det_hdr_wait && !seq_det_clear && take_seen_q && !seen_block_q);

  c_step_own :
  cover property (@(posedge clk) disable iff (!rst_n) step_strobe && take_seen_q && !seen_block_q);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {det_seq_trigger, det_x_coarse_valid}
  ))
  else $error("mgo_detect_chk: unknown control output");

endmodule
