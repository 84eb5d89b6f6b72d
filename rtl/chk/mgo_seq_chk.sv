// Sequencer checker

module mgo_seq_chk
  import mgo_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input rx_state_e                                        state_q,
    input logic                                             cfg_seq_enable,
    input logic                                             det_seq_trigger,
    input logic                                             seq_det_take,
    input logic                                             seq_cfg_commit_ok,
    input logic                                             seq_ing_accept,
    input logic                                             seq_x_front_en,
    input logic                                             seq_x_capture_en,
    input logic                                             seq_ing_start,
    input logic                                             seq_ing_restore,
    input logic                                             seq_derot_start,
    input logic                                             seq_derot_coarse_load,
    input logic                                             seq_ft_start,
    input logic                                             seq_ft_stop,
    input logic                                             seq_ft_candidate,
    input logic                                             seq_fft_circ_start,
    input logic                                             seq_fft_abort,
    input pkt_id_t                                          seq_fft_abort_pkt,
    input logic                                             seq_eq_abort,
    input logic                                             seq_egr_reserve,
    input pkt_id_t                                          seq_egr_reserve_pkt,
    input logic      [  NumPktSlots-1:0]                    egr_seq_slot_free,
    input logic                                             seq_egr_close_valid,
    // Only the packet, cause and acceptance of a close are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input close_t                                           seq_egr_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [  NumPktSlots-1:0]                    pending_q,
    input logic      [  NumPktSlots-1:0]                    alive_q,
    input logic      [SymCountWidth-1:0]                    header_symbols,
    input logic      [  NumPktSlots-1:0][SymCountWidth-1:0] seq_eq_limit,
    input logic      [  NumPktSlots-1:0]                    seq_eq_limit_final,
    input logic                                             back_valid_q,
    input pkt_id_t                                          back_pkt_q,
    input logic                                             back_end,
    input logic      [  NumPktSlots-1:0]                    end_req,
    input logic      [              1:0]                    cand_q,
    input logic                                             cand_confirm,
    input logic                                             cand_fail,
    input logic                                             ft_seq_candidate_confirm,
    input logic                                             fft_seq_overrun,
    input logic                                             hdr_valid,
    input logic                                             hdr_wait,
    input logic                                             take_track,
    input logic                                             retire,
    input logic                                             front_cause_valid,
    input cause_e                                           front_cause,
    input logic      [  NumPktSlots-1:0]                    final_q,
    input pkt_id_t                                          front_pkt_q
);

  localparam int BoundWidth = $clog2(AbortBound + 2);

  logic    [NumPktSlots-1:0] reserved_q;
  logic    [ BoundWidth-1:0] abort_cycles_q;
  logic    [ BoundWidth-1:0] pending_cycles_q;
  logic                      drop_q;
  pkt_id_t                   drop_pkt_q;

  // Reserved slots seen at the egress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (seq_egr_reserve && (seq_egr_reserve_pkt == pkt_id_t'(slot))) begin
          reserved_q[slot] <= 1'b1;
        end else if (seq_egr_close_valid && (seq_egr_close.pkt == pkt_id_t'(slot))) begin
          reserved_q[slot] <= 1'b0;
        end
      end
    end
  end

  // FFT drop of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
      drop_pkt_q <= '0;
    end else begin
      drop_q <= seq_fft_abort;
      drop_pkt_q <= seq_fft_abort_pkt;
    end
  end

  // Cycles spent in abort and with a close outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_cycles_q   <= '0;
      pending_cycles_q <= '0;
    end else begin
      if (state_q != StAbort) begin
        abort_cycles_q <= '0;
      end else if (abort_cycles_q != '1) begin
        abort_cycles_q <= abort_cycles_q + 1'b1;
      end
      if (pending_q == '0) begin
        pending_cycles_q <= '0;
      end else if (pending_cycles_q != '1) begin
        pending_cycles_q <= pending_cycles_q + 1'b1;
      end
    end
  end

  // Legal states
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {StDisabled, StListen, StAcquire, StTrain, StTrack, StAbort, StSoftRst})
  else $error("mgo_seq_chk: illegal state %0d", state_q);

  // One close per reserve
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_egr_reserve |-> egr_seq_slot_free[seq_egr_reserve_pkt] && !reserved_q[seq_egr_reserve_pkt])
  else $error("mgo_seq_chk: packet %0d reserved twice", seq_egr_reserve_pkt);

  a_close_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_egr_close_valid |-> reserved_q[seq_egr_close.pkt])
  else $error("mgo_seq_chk: close of packet %0d without a reserve", seq_egr_close.pkt);

  a_pending_alive :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q & ~alive_q) == '0)
  else $error("mgo_seq_chk: close pending for a closed packet");

  // Abort bound
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_cycles_q < BoundWidth'(AbortBound))
  else $error("mgo_seq_chk: abort state held for %0d cycles", abort_cycles_q);

  a_close_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_cycles_q < BoundWidth'(AbortBound))
  else $error("mgo_seq_chk: close outstanding for %0d cycles", pending_cycles_q);

  a_abort_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_eq_abort |-> seq_egr_close_valid && (seq_egr_close.cause != CauseEnd))
  else $error("mgo_seq_chk: equalizer abort without its abort record");

  // An end record needs the accepted length, which the egress also uses to end a packet whose last
  // symbol completed before its abort
  a_end_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_egr_close_valid && (seq_egr_close.cause == CauseEnd) |-> seq_egr_close.accepted)
  else $error("mgo_seq_chk: end record of packet %0d with no accepted length", seq_egr_close.pkt);

  a_fft_drop_with_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_egr_close_valid == drop_q) && (!drop_q || (seq_egr_close.pkt == drop_pkt_q)))
  else $error("mgo_seq_chk: closing record without the FFT drop of its packet a cycle before");

  // Waiting packet
  a_back_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    back_valid_q |-> seq_eq_limit_final[back_pkt_q] &&
      (seq_eq_limit[back_pkt_q] == header_symbols))
  else $error("mgo_seq_chk: waiting packet %0d without its final header limit", back_pkt_q);

  a_back_no_end :
  assert property (@(posedge clk) disable iff (!rst_n) (back_valid_q && !back_end) |-> !end_req[back_pkt_q])
  else $error("mgo_seq_chk: waiting packet %0d ended without a result", back_pkt_q);

  // Triggers
  a_take_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) seq_det_take |-> $past(det_seq_trigger))
  else $error("mgo_seq_chk: take without a trigger");

  a_take_state :
  assert property (@(posedge clk) disable iff (!rst_n) seq_det_take |-> ($past(
      state_q
  ) inside {StListen, StAcquire, StTrain, StTrack}))
  else $error("mgo_seq_chk: take in state %0d", $past(state_q));

  // Preemption candidate. A take in TRACK needs a candidate that confirms or a front overrun.
  a_track_take_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_track |-> (cand_q != 2'd0) && (ft_seq_candidate_confirm || fft_seq_overrun))
  else $error("mgo_seq_chk: take in TRACK without a candidate answer or overrun");

  a_track_cand_take :
  assert property (@(posedge clk) disable iff (!rst_n) seq_det_take && ($past(
      state_q
  ) == StTrack) |-> $past(
      hdr_wait
  ))
  else $error("mgo_seq_chk: candidate taken in TRACK outside the header wait");

  a_track_preempt :
  assert property (@(posedge clk) disable iff (!rst_n)
    front_cause_valid && (front_cause == CausePreempted) && (state_q == StTrack) |->
      ft_seq_candidate_confirm && (final_q[front_pkt_q] || hdr_valid))
  else $error("mgo_seq_chk: PREEMPTED in TRACK without a confirmation after the result");

  // Answers in the cycle of seq_ft_candidate belong to a dropped candidate
  a_answer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ft_candidate |-> !cand_confirm && !cand_fail)
  else $error("mgo_seq_chk: candidate answer taken in its own pulse cycle");

  // A pending candidate outlives its packet's end and holds the front end until it answers
  a_cand_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    retire && (cand_q != 2'd0) && !cand_confirm && !cand_fail |=>
      (state_q == StListen) && (cand_q != 2'd0))
  else $error("mgo_seq_chk: candidate dropped at its packet's end");

  a_cand_linger :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == StListen) && (cand_q != 2'd0) |-> seq_x_front_en && !seq_cfg_commit_ok)
  else $error("mgo_seq_chk: front gate closed or commit allowed with a candidate pending");

  a_cand_linger_take :
  assert property (@(posedge clk) disable iff (!rst_n) seq_det_take |-> !$past(
      (state_q == StListen) && (cand_q != 2'd0)
  ))
  else $error("mgo_seq_chk: trigger taken with a candidate pending in LISTEN");

  // Gates open for every command
  a_front_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_ing_start || seq_ing_restore || seq_derot_start || seq_derot_coarse_load || seq_ft_start ||
     seq_ft_stop || seq_ft_candidate) |-> seq_x_front_en)
  else $error("mgo_seq_chk: front-end command with its gate closed");

  a_capture_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_fft_circ_start || seq_fft_abort) |-> seq_x_capture_en)
  else $error("mgo_seq_chk: FFT command with its gate closed");

  a_start_together :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_ft_start == seq_derot_start) && (seq_ing_start == seq_derot_start))
  else $error("mgo_seq_chk: start pulses split");

  // Commit and input
  a_commit_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cfg_commit_ok |-> (state_q inside {StListen, StDisabled}) && (alive_q == '0))
  else $error("mgo_seq_chk: commit allowed in state %0d", state_q);

  a_accept_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ing_accept |-> cfg_seq_enable && !(state_q inside {StDisabled, StSoftRst}))
  else $error("mgo_seq_chk: input accepted while disabled or in soft reset");

  // Invariants as immediate assertions for the formal flow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_abort_bound : assert (abort_cycles_q < BoundWidth'(AbortBound));
      f_close_bound : assert (pending_cycles_q < BoundWidth'(AbortBound));
      f_pending_alive : assert ((pending_q & ~alive_q) == '0);
      f_reserve_free : assert (!seq_egr_reserve || !reserved_q[seq_egr_reserve_pkt]);
      f_close_reserved : assert (!seq_egr_close_valid || reserved_q[seq_egr_close.pkt]);
    end
  end

endmodule
