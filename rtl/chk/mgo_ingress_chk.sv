// Ingress checker
module mgo_ingress_chk
  import mgo_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            seq_ing_accept,
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tready,
    input cplx16_t                         s_axis_tdata,
    input logic                            ing_det_sample_valid,
    input cplx16_t                         ing_det_sample,
    input logic                            ing_cfg_saturated,
    input logic                            ing_seq_gain_busy,
    input logic                            gain_valid,
    input logic                            gain_ready,
    input logic signed [GainStepWidth-1:0] gain_step
);

  localparam int Gap = 7;

  logic handshake;

  assign handshake = s_axis_tvalid && s_axis_tready;

  a_rate_limit :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |=> !s_axis_tready [* Gap])
  else $error("mgo_ingress_chk: tready within %0d cycles of an accepted sample", Gap);

  a_accept_gates_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_ing_accept |-> !s_axis_tready)
  else $error("mgo_ingress_chk: tready while not accepting");

  a_strobe_follows_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake |=> ing_det_sample_valid && ing_det_sample == $past(
      s_axis_tdata
  ))
  else $error("mgo_ingress_chk: raw strobe or sample does not follow the handshake");

  a_strobe_needs_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ing_det_sample_valid |-> $past(handshake))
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
