// Sequencer close and abort checker

module mgo_seq_flow_chk
  import mgo_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input rx_state_e                                           state_q,
    input logic                                                front_active,
    input logic                                                front_cause_valid,
    input logic                                                host_abort,
    input logic                                                new_front,
    input logic      [  NumPktSlots-1:0]                       alive_q,
    input logic      [  NumPktSlots-1:0]                       pending_q,
    input logic                                                slot_we,
    input logic      [  NumPktSlots-1:0][   SymCountWidth-1:0] limit_q,
    input logic      [  NumPktSlots-1:0]                       final_q,
    input meas_t     [  NumPktSlots-1:0]                       meas_q,
    input logic      [  NumPktSlots-1:0][SampleCountWidth-1:0] window_q,
    input logic                                                limit_valid_q,
    input logic      [SymCountWidth-1:0]                       window_limit_q,
    input logic                                                seq_egr_reserve,
    input pkt_id_t                                             seq_egr_reserve_pkt,
    input logic                                                seq_egr_close_valid,
    // Only the packet and cause of a close are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input close_t                                              seq_egr_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                seq_fft_abort,
    input pkt_id_t                                             seq_fft_abort_pkt,
    input logic                                                seq_eq_abort,
    input pkt_id_t                                             seq_eq_abort_pkt,
    input logic      [              1:0]                       cand_q,
    input logic                                                seq_ft_candidate,
    input logic                                                ft_seq_candidate_fail,
    input logic                                                fft_seq_overrun,
    input logic                                                capture_q,
    input logic                                                hdr_valid,
    input logic                                                hdr_wait,
    input logic                                                hdr_expired,
    input logic                                                stall_expired,
    input logic                                                back_valid_q,
    input logic                                                promote,
    input logic                                                take_track,
    input logic                                                drain_start,
    input logic                                                seq_ing_restore,
    input logic                                                seq_ft_stop
);

  localparam int BoundWidth = $clog2(AbortBound + 2);

  typedef struct packed {
    logic [NumPktSlots-1:0][SymCountWidth-1:0]    limit;
    logic [NumPktSlots-1:0]                       final_flag;
    meas_t [NumPktSlots-1:0]                      meas;
    logic [NumPktSlots-1:0][SampleCountWidth-1:0] window;
    logic                                         limit_valid;
    logic [SymCountWidth-1:0]                     window_limit;
  } gated_t;

  logic    [NumPktSlots-1:0] reserved_q;
  logic                      abort_seen;
  logic                      settled;
  logic                      counting_q;
  logic    [ BoundWidth-1:0] abort_cycles_q;
  gated_t                    gated;
  gated_t                    gated_q;
  logic                      hold_q;
  logic                      drop_q;
  pkt_id_t                   drop_pkt_q;
  logic                      cand_fail_seen;
  logic                      wait_overrun;

  // Abort causes and the states that end the wait
  assign abort_seen = front_cause_valid || (host_abort && (front_active || (|alive_q)));
  assign settled = state_q inside {StListen, StDisabled, StSoftRst} || new_front;

  // Count cycles from an abort cause until listen or a new acquire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q     <= 1'b0;
      abort_cycles_q <= '0;
    end else if (counting_q && !settled) begin
      if (abort_cycles_q != '1) begin
        abort_cycles_q <= abort_cycles_q + BoundWidth'(1);
      end
    end else if (abort_seen && !new_front) begin
      counting_q     <= 1'b1;
      abort_cycles_q <= BoundWidth'(1);
    end else begin
      counting_q     <= 1'b0;
      abort_cycles_q <= '0;
    end
  end

  // Candidate failure outside the pulse cycle, and an overrun of the front packet in the header wait
  // with no other cause in that cycle
  assign cand_fail_seen = ft_seq_candidate_fail && (cand_q == 2'd3) && !seq_ft_candidate;
  assign wait_overrun = hdr_wait && !back_valid_q && !hdr_valid && !host_abort && (cand_q != 2'd0) &&
      !cand_fail_seen && fft_seq_overrun && capture_q && !hdr_expired && !stall_expired;

  // Reserved slots seen at the egress port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (seq_egr_reserve && seq_egr_reserve_pkt == pkt_id_t'(slot)) begin
          reserved_q[slot] <= 1'b1;
        end else if (seq_egr_close_valid && seq_egr_close.pkt == pkt_id_t'(slot)) begin
          reserved_q[slot] <= 1'b0;
        end
      end
    end
  end

  // FFT drop of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q     <= 1'b0;
      drop_pkt_q <= '0;
    end else begin
      drop_q     <= seq_fft_abort;
      drop_pkt_q <= seq_fft_abort_pkt;
    end
  end

  // Copy the flops behind the slot clock gate
  assign gated.limit        = limit_q;
  assign gated.final_flag   = final_q;
  assign gated.meas         = meas_q;
  assign gated.window       = window_q;
  assign gated.limit_valid  = limit_valid_q;
  assign gated.window_limit = window_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q  <= 1'b0;
      gated_q <= '0;
    end else begin
      hold_q  <= !slot_we;
      gated_q <= gated;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_abort_bound : assert (abort_cycles_q <= BoundWidth'(AbortBound));
      f_reserve_once : assert (!seq_egr_reserve || !reserved_q[seq_egr_reserve_pkt]);
      f_close_once : assert (!seq_egr_close_valid || reserved_q[seq_egr_close.pkt]);
      f_abort_record :
      assert (!seq_eq_abort || (seq_egr_close_valid && seq_egr_close.cause != CauseEnd
          && seq_eq_abort_pkt == seq_egr_close.pkt));
      f_drop_record :
      assert (seq_egr_close_valid == drop_q && (!drop_q || seq_egr_close.pkt == drop_pkt_q));
      f_pending_alive : assert ((pending_q & ~alive_q) == '0);
      f_gate_hold : assert (!hold_q || gated == gated_q);
      f_fail_first : assert (!(promote && cand_fail_seen));
      f_overrun_take : assert (!wait_overrun || (new_front && !front_cause_valid));
      f_overrun_no_drain : assert (!(take_track && fft_seq_overrun && capture_q && drain_start));
      f_release_no_cand : assert (!(seq_ing_restore || seq_ft_stop) || (cand_q == 2'd0));
    end
  end
`else
  a_abort_bound :
  assert property (@(posedge clk) disable iff (!rst_n) abort_cycles_q <= BoundWidth'(AbortBound))
  else $error("mgo_seq_flow_chk: no return to listen %0d cycles after an abort", abort_cycles_q);

  a_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_egr_reserve |-> !reserved_q[seq_egr_reserve_pkt])
  else $error("mgo_seq_flow_chk: packet %0d reserved twice", seq_egr_reserve_pkt);

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_egr_close_valid |-> reserved_q[seq_egr_close.pkt])
  else $error("mgo_seq_flow_chk: packet %0d closed without a reserve", seq_egr_close.pkt);

  a_abort_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_eq_abort |-> seq_egr_close_valid && seq_egr_close.cause != CauseEnd
      && seq_eq_abort_pkt == seq_egr_close.pkt)
  else $error("mgo_seq_flow_chk: equalizer abort without its own abort record");

  a_drop_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_egr_close_valid == drop_q && (!drop_q || seq_egr_close.pkt == drop_pkt_q))
  else $error("mgo_seq_flow_chk: closing record without the FFT drop of its packet a cycle before");

  a_pending_alive :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q & ~alive_q) == '0)
  else $error("mgo_seq_flow_chk: close pending for a packet that is not alive");

  a_gate_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> gated == gated_q)
  else $error("mgo_seq_flow_chk: slot register changed with its clock gate closed");

  a_fail_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(promote && cand_fail_seen))
  else $error("mgo_seq_flow_chk: failed candidate started on a front abort in its fail cycle");

  a_overrun_take :
  assert property (@(posedge clk) disable iff (!rst_n) wait_overrun |-> new_front && !front_cause_valid)
  else
    $error("mgo_seq_flow_chk: overrun in the header wait with a candidate pending took no packet");

  a_overrun_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(take_track && fft_seq_overrun && capture_q && drain_start))
  else $error("mgo_seq_flow_chk: window drain started by a take on an overrun");

  a_release_no_cand :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_ing_restore || seq_ft_stop) |-> cand_q == 2'd0)
  else $error("mgo_seq_flow_chk: front end ended with a candidate pending");
`endif

endmodule
