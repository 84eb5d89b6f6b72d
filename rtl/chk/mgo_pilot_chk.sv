// Pilot tracking checker

module mgo_pilot_chk
  import mgo_pkg::*;
  import mgo_pilot_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      eq_pilot_valid,
    input logic      eq_pilot_last,
    input logic      pilot_eq_result_valid,
    input logic      pilot_eq_again,
    input logic      pilot_derot_track_valid,
    input pkt_id_t   pilot_derot_track_pkt,
    input logic      pilot_fft_adjust_valid,
    input pkt_id_t   pilot_fft_adjust_pkt,
    input logic      pilot_x_busy,
    input logic      new_pass,
    input logic      pass_second_q,
    input pkt_id_t   pass_pkt_q,
    input logic      pilot_valid_q1,
    input logic      pilot_loop_reset,
    input logic      pilot_loop_timing,
    input logic      est_norm,
    input logic      est_theta0,
    input logic      acc_live,
    // Only the tags of a rotator output are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input rot_item_t rot_out_item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      div_valid,
    input logic      loop_mul_want,
    input logic      loop_carrier,
    input logic      loop_slope_fire,
    input logic      loop_idle,
    input logic      loop_held
);

  localparam int CountWidth = 8;

  // Every property reads only this cycle and flops that the reset clears, because Verilator keeps a
  // multi-cycle attempt alive across a reset of a gated clock.
  logic                     result_q;
  logic                     pass_done_q;
  logic                     final_open_q;
  pkt_id_t                  final_pkt_q;
  logic    [CountWidth-1:0] pilots_in_q;
  logic    [CountWidth-1:0] pilots_summed_q;

  // Follow passes, results and loop updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q     <= 1'b0;
      pass_done_q  <= 1'b0;
      final_open_q <= 1'b0;
      final_pkt_q  <= '0;
    end else begin
      result_q <= pilot_eq_result_valid;
      if (new_pass) begin
        pass_done_q <= eq_pilot_last;
      end else if (eq_pilot_valid && eq_pilot_last) begin
        pass_done_q <= 1'b1;
      end else if (pilot_eq_result_valid) begin
        pass_done_q <= 1'b0;
      end
      if (pilot_loop_reset || pilot_derot_track_valid) begin
        final_open_q <= 1'b0;
      end else if (pilot_eq_result_valid && !pilot_eq_again) begin
        final_open_q <= 1'b1;
        final_pkt_q  <= pass_pkt_q;
      end
    end
  end

  // Count the pilots of the current pass in and out of the rotator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_in_q     <= '0;
      pilots_summed_q <= '0;
    end else if (new_pass) begin
      pilots_in_q     <= CountWidth'(1);
      pilots_summed_q <= '0;
    end else begin
      if (eq_pilot_valid) begin
        pilots_in_q <= pilots_in_q + CountWidth'(1);
      end
      if (acc_live) begin
        pilots_summed_q <= pilots_summed_q + CountWidth'(1);
      end
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pilot_eq_result_valid, pilot_derot_track_valid, pilot_fft_adjust_valid, pilot_x_busy}
  ))
  else $error("mgo_pilot_chk: unknown control output");

  // Results
  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !(pilot_eq_result_valid && result_q))
  else $error("mgo_pilot_chk: result longer than one cycle");

  a_result_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_eq_result_valid |-> pass_done_q)
  else $error("mgo_pilot_chk: result without a completed pass");

  a_result_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_eq_result_valid |-> pilot_eq_again == !pass_second_q)
  else $error("mgo_pilot_chk: result does not match the pass");

  // Every pilot of a pass is summed once, and only pilots of that pass
  a_summed_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) acc_live |-> pilots_summed_q < pilots_in_q)
  else $error("mgo_pilot_chk: %0d pilots summed of %0d", pilots_summed_q + 1'b1, pilots_in_q);

  a_summed_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_live && rot_out_item.tag.last |-> pilots_summed_q + CountWidth'(1) == pilots_in_q)
  else
    $error(
        "mgo_pilot_chk: pass closed with %0d of %0d pilots summed",
        pilots_summed_q + 1'b1,
        pilots_in_q
    );

  // Shared resources
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) est_norm |-> !pilot_valid_q1)
  else $error("mgo_pilot_chk: a pilot and a sum met at the rotator entry");

  a_multiplier_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_mul_want && pilot_valid_q1 |-> loop_carrier)
  else $error("mgo_pilot_chk: a pilot met a slope or timing product");

  a_slope_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) loop_slope_fire |-> div_valid)
  else $error("mgo_pilot_chk: slope multiplied without a valid inverse spread");

  // Loop sequence
  a_timing_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_loop_timing && !new_pass |-> loop_idle)
  else $error("mgo_pilot_chk: timing steps started over other steps");

  a_timing_held :
  assert property (@(posedge clk) disable iff (!rst_n) est_theta0 |-> loop_held)
  else $error("mgo_pilot_chk: second pass completed without a held timing update");

  a_final_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_eq_result_valid && !pilot_eq_again |-> !final_open_q)
  else $error("mgo_pilot_chk: final result before the previous loop update");

  a_track_after_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_derot_track_valid |-> final_open_q && pilot_derot_track_pkt == final_pkt_q)
  else $error("mgo_pilot_chk: loop update without a final result of its packet");

  a_adjust_with_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_fft_adjust_valid |-> pilot_derot_track_valid &&
        pilot_fft_adjust_pkt == pilot_derot_track_pkt)
  else $error("mgo_pilot_chk: window adjust apart from its tracking update");

  a_busy_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
    pilot_eq_result_valid || pilot_derot_track_valid || pilot_fft_adjust_valid |-> pilot_x_busy)
  else $error("mgo_pilot_chk: output while the clock may be gated");

endmodule
