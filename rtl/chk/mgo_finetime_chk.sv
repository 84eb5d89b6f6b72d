// Fine timing checker

module mgo_finetime_chk
  import mgo_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            derot_ft_sample_valid,
    input logic            seq_ft_start,
    input logic            seq_ft_stop,
    input logic            seq_ft_candidate,
    input logic            ft_seq_candidate_confirm,
    input logic            ft_seq_candidate_fail,
    input logic            ft_x_sp_peak,
    input logic            ft_seq_confirm,
    input logic            ft_seq_abort,
    input cause_e          ft_seq_abort_cause,
    input logic            ft_x_window_valid,
    input logic            ft_fft_delay_req,
    input logic            ft_x_fine_valid,
    input fft_size_e       cfg_ft_size,
    input logic            mac_run,
    input logic      [2:0] mac_slot,
    input logic            mac_restart
);

  localparam int SampleSlot = 8;

  logic [       3:0] gap_q;
  logic              confirmed_q;
  logic              window_seen_q;
  logic              fine_seen_q;
  logic              cand_active_q;
  logic [Log2NMax:0] requests_q;

  // Track the packet since the last start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q         <= 4'(SampleSlot);
      confirmed_q   <= 1'b0;
      window_seen_q <= 1'b0;
      fine_seen_q   <= 1'b0;
      cand_active_q <= 1'b0;
      requests_q    <= '0;
    end else begin
      if (derot_ft_sample_valid) begin
        gap_q <= '0;
      end else if (gap_q != 4'(SampleSlot)) begin
        gap_q <= gap_q + 4'd1;
      end
      if (seq_ft_start) begin
        confirmed_q   <= 1'b0;
        window_seen_q <= 1'b0;
        fine_seen_q   <= 1'b0;
        requests_q    <= '0;
      end else begin
        if (ft_seq_confirm) confirmed_q <= 1'b1;
        if (ft_x_window_valid) window_seen_q <= 1'b1;
        if (ft_x_fine_valid) fine_seen_q <= 1'b1;
        if (ft_fft_delay_req) requests_q <= requests_q + 1'b1;
      end
      if (seq_ft_candidate) begin
        cand_active_q <= 1'b1;
      end else if (ft_seq_candidate_confirm || ft_seq_candidate_fail || seq_ft_start || seq_ft_stop) begin
        cand_active_q <= 1'b0;
      end
    end
  end

  // Input rate and correlator slots
  a_input_rate :
  assert property (@(posedge clk) disable iff (!rst_n) derot_ft_sample_valid |-> gap_q >= 4'(SampleSlot - 1))
  else $error("mgo_finetime_chk: input strobes %0d cycles apart", gap_q + 1);

  a_slot_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) mac_restart |-> !mac_run || mac_slot == 3'd7)
  else $error("mgo_finetime_chk: new sample while the correlator slots still run");

  // Pulses
  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_confirm || ft_x_window_valid || ft_x_fine_valid || ft_seq_abort |=>
      !(ft_seq_confirm || ft_x_window_valid || ft_x_fine_valid || ft_seq_abort))
  else $error("mgo_finetime_chk: result pulse longer than one cycle");

  // Order of results within a packet
  a_confirm_once :
  assert property (@(posedge clk) disable iff (!rst_n) ft_seq_confirm |-> !confirmed_q)
  else $error("mgo_finetime_chk: second confirm");

  a_confirm_peak :
  assert property (@(posedge clk) disable iff (!rst_n) ft_seq_confirm |-> ft_x_sp_peak)
  else $error("mgo_finetime_chk: confirm without a peak");

  a_window_once :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_window_valid |-> confirmed_q && !window_seen_q)
  else $error("mgo_finetime_chk: window without a confirm, or twice");

  a_fine_after_window :
  assert property (@(posedge clk) disable iff (!rst_n) ft_x_fine_valid |-> window_seen_q && !fine_seen_q)
  else $error("mgo_finetime_chk: fine result without a window, or twice");

  a_request_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_fft_delay_req |-> window_seen_q && requests_q < ((Log2NMax + 1)'(128) << cfg_ft_size))
  else $error("mgo_finetime_chk: delay read %0d beyond N", requests_q);

  a_fine_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_x_fine_valid |-> requests_q == ((Log2NMax + 1)'(128) << cfg_ft_size))
  else $error("mgo_finetime_chk: fine result after %0d delay reads", requests_q);

  a_abort_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_abort |-> (ft_seq_abort_cause == CauseNotConfirmed && !confirmed_q) ||
      (ft_seq_abort_cause == CauseNoLts && confirmed_q && !window_seen_q))
  else $error("mgo_finetime_chk: abort cause %0d in the wrong phase", ft_seq_abort_cause);

  // Candidate answers
  a_candidate_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ft_seq_candidate_confirm || ft_seq_candidate_fail |->
      cand_active_q && !(ft_seq_candidate_confirm && ft_seq_candidate_fail))
  else $error("mgo_finetime_chk: candidate answer without a candidate");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ft_seq_confirm,
        ft_seq_abort,
        ft_x_window_valid,
        ft_x_fine_valid,
        ft_fft_delay_req,
        ft_x_sp_peak,
        ft_seq_candidate_confirm,
        ft_seq_candidate_fail
      }
  ))
  else $error("mgo_finetime_chk: control output unknown");

endmodule
