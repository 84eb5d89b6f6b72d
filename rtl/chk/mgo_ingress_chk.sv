// Ingress checker

module mgo_ingress_chk
  import mgo_pkg::*;
(
    input logic                            clk,
    input logic                            gclk,
    input logic                            rst_n,
    input logic                            seq_ing_accept,
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tready,
    input cplx16_t                         s_axis_tdata,
    input logic                            ing_det_sample_valid,
    input cplx16_t                         ing_det_sample,
    input logic                            ing_cfg_saturated,
    input cplx17_t                         ing_derot_sample,
    input logic                            ing_ft_saturated,
    input logic                            ing_seq_gain_busy,
    input logic                            gain_valid,
    input logic                            gain_ready,
    input logic signed [GainStepWidth-1:0] gain_step,
    input logic                            seq_ing_start,
    input logic                            dc_refresh_q,
    input cplx16_t                         dc_q,
    input logic signed [ StepSumWidth-1:0] step_sum
);

  localparam int Gap = 7;
  localparam int StepSumMax = (1 << (GainStepWidth - 1)) - 1;

  logic handshake;

  assign handshake = s_axis_tvalid && s_axis_tready;

  // Cycles since the last handshake, and that handshake's sample. Every property reads only this
  // cycle and flops that the reset clears, because Verilator keeps a multi-cycle attempt alive across
  // a reset of a gated clock.
  logic    [2:0] since_handshake_q;
  logic          handshake_q;
  cplx16_t       tdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_handshake_q <= 3'(Gap);
      handshake_q       <= 1'b0;
      tdata_q           <= '0;
    end else begin
      handshake_q <= handshake;
      if (handshake) begin
        since_handshake_q <= '0;
        tdata_q           <= s_axis_tdata;
      end else if (since_handshake_q != 3'(Gap)) begin
        since_handshake_q <= since_handshake_q + 3'd1;
      end
    end
  end

  // Remember the held DC and whether it may change
  logic    dc_load_q;
  cplx16_t dc_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_load_q <= 1'b0;
      dc_seen_q <= '0;
    end else begin
      dc_load_q <= seq_ing_start || dc_refresh_q;
      dc_seen_q <= dc_q;
    end
  end

  // Form the DC-free sample and its rail flag on the same edges as the ingress
  cplx17_t dc_free_q;
  logic    railed_q;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      dc_free_q <= '0;
      railed_q  <= 1'b0;
    end else if (ing_det_sample_valid) begin
      dc_free_q.re <= WideSampleWidth'(ing_det_sample.re) - WideSampleWidth'(dc_q.re);
      dc_free_q.im <= WideSampleWidth'(ing_det_sample.im) - WideSampleWidth'(dc_q.im);
      railed_q <= ing_det_sample.re == 16'sh7fff || ing_det_sample.re == -16'sh8000 ||
          ing_det_sample.im == 16'sh7fff || ing_det_sample.im == -16'sh8000;
    end
  end

  a_dc_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ing_derot_sample == dc_free_q)
  else
    $error(
        "mgo_ingress_chk: DC-free sample (%0d, %0d) is not the exact difference (%0d, %0d)",
        ing_derot_sample.re,
        ing_derot_sample.im,
        dc_free_q.re,
        dc_free_q.im
    );

  a_rail_flag_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ing_ft_saturated == railed_q)
  else
    $error(
        "mgo_ingress_chk: saturation flag to fine timing %0d, sample railed %0d",
        ing_ft_saturated,
        railed_q
    );

  a_dc_held :
  assert property (@(posedge clk) disable iff (!rst_n) dc_q != dc_seen_q |-> dc_load_q)
  else $error("mgo_ingress_chk: held DC changed without a start or a gain step");

  a_step_sum_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_sum >= -StepSumWidth'(StepSumMax) && step_sum <= StepSumWidth'(StepSumMax))
  else $error("mgo_ingress_chk: step sum %0d outside the gain table", step_sum);

  a_rate_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tready || since_handshake_q == 3'(Gap))
  else $error("mgo_ingress_chk: tready %0d cycles after an accepted sample", since_handshake_q + 1);

  a_accept_gates_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_ing_accept |-> !s_axis_tready)
  else $error("mgo_ingress_chk: tready while not accepting");

  a_strobe_follows_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      !handshake_q || (ing_det_sample_valid && ing_det_sample == tdata_q))
  else $error("mgo_ingress_chk: raw strobe or sample does not follow the handshake");

  a_strobe_needs_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_det_sample_valid || handshake_q)
  else $error("mgo_ingress_chk: raw strobe without a handshake");

  a_saturated_on_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) ing_cfg_saturated |-> ing_det_sample_valid)
  else $error("mgo_ingress_chk: saturation pulse without a sample");

  a_request_busy :
  assert property (@(posedge clk) disable iff (!rst_n) gain_valid |-> ing_seq_gain_busy)
  else $error("mgo_ingress_chk: gain request while not busy");

  mgo_handshake_chk #(
      .Width(GainStepWidth)
  ) u_gain_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(gain_valid),
      .ready(gain_ready),
      .data (gain_step)
  );

endmodule
