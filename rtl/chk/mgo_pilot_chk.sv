// Pilot tracking checker

module mgo_pilot_chk
  import mgo_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    eq_pilot_valid,
    input logic    eq_pilot_last,
    input logic    pilot_eq_result_valid,
    input logic    pilot_eq_again,
    input logic    pilot_derot_track_valid,
    input pkt_id_t pilot_derot_track_pkt,
    input logic    pilot_fft_adjust_valid,
    input pkt_id_t pilot_fft_adjust_pkt,
    input logic    pilot_x_busy
);

  logic pass_open_q;
  logic loop_open_q;

  // Track passes awaiting a result and final results awaiting a loop update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q <= 1'b0;
      loop_open_q <= 1'b0;
    end else begin
      if (eq_pilot_valid && eq_pilot_last) begin
        pass_open_q <= 1'b1;
      end else if (pilot_eq_result_valid) begin
        pass_open_q <= 1'b0;
      end
      if (pilot_eq_result_valid && !pilot_eq_again) begin
        loop_open_q <= 1'b1;
      end else if (pilot_derot_track_valid) begin
        loop_open_q <= 1'b0;
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pilot_eq_result_valid, pilot_derot_track_valid, pilot_fft_adjust_valid, pilot_x_busy}
  ))
  else $error("mgo_pilot_chk: unknown control output");

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_eq_result_valid |=> !pilot_eq_result_valid)
  else $error("mgo_pilot_chk: result longer than one cycle");

  a_result_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_eq_result_valid |-> pass_open_q)
  else $error("mgo_pilot_chk: result without a completed pass");

  a_track_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_derot_track_valid |-> loop_open_q)
  else $error("mgo_pilot_chk: loop update without a final result");

  a_adjust_with_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_fft_adjust_valid |-> pilot_derot_track_valid &&
        pilot_fft_adjust_pkt == pilot_derot_track_pkt)
  else $error("mgo_pilot_chk: window adjust apart from its tracking update");

  a_busy_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_eq_result_valid || pilot_derot_track_valid |-> pilot_x_busy)
  else $error("mgo_pilot_chk: output while the clock may be gated");

endmodule
