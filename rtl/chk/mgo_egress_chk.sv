// Egress checker

module mgo_egress_chk
  import mgo_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            eq_egr_valid,
    // Only the packet fields of a tone and a close are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input tone_t                           eq_egr_tone,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            egr_eq_credit,
    input logic                            seq_egr_reserve,
    input pkt_id_t                         seq_egr_reserve_pkt,
    input logic    [ NumPktSlots-1:0]      egr_seq_slot_free,
    input logic                            seq_egr_close_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input close_t                          seq_egr_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            m_axis_tvalid,
    input logic                            m_axis_tready,
    input logic    [OutDataWidth-1:0]      m_axis_tdata,
    input tuser_t                          m_axis_tuser,
    input logic                            m_axis_tlast,
    input logic                            fifo_push_ready,
    input logic                            fifo_pop,
    input logic    [ NumPktSlots-1:0][1:0] slot_state_q
);

  localparam logic [1:0] SlotOpen = 2'd1;
  localparam logic [1:0] SlotClosed = 2'd2;

  // First clock edge after a reset. The unit clock is gated, so an attempt started before a reset would
  // otherwise complete at the first edge after it, where disable iff has never seen the reset.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Output stream rules
  mgo_handshake_chk #(
      .Width(OutDataWidth + TuserWidth + 1)
  ) u_out_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tuser, m_axis_tlast})
  );

  a_tlast_on_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> (m_axis_tuser.end_record || m_axis_tuser.abort_record)
      && m_axis_tuser.bin == bin_t'(RecordBeats - 1))
  else $error("mgo_egress_chk: tlast outside the last record beat");

  a_record_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> !(m_axis_tuser.end_record && m_axis_tuser.abort_record))
  else $error("mgo_egress_chk: record beat marked both end and abort");

  // Credits cover the tone FIFO
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) eq_egr_valid |-> fifo_push_ready)
  else $error("mgo_egress_chk: tone pushed into a full FIFO");

  a_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) egr_eq_credit == $past(fifo_pop))
  else $error("mgo_egress_chk: credit without a pop");

  // Slot protocol
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_egr_reserve |-> egr_seq_slot_free[seq_egr_reserve_pkt])
  else $error("mgo_egress_chk: slot %0d reserved while in use", seq_egr_reserve_pkt);

  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_egr_close_valid |-> slot_state_q[seq_egr_close.pkt] == SlotOpen)
  else $error("mgo_egress_chk: slot %0d closed while not open", seq_egr_close.pkt);

  a_tone_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_egr_valid |-> slot_state_q[eq_egr_tone.pkt] == SlotOpen
      || slot_state_q[eq_egr_tone.pkt] == SlotClosed)
  else $error("mgo_egress_chk: tone of packet %0d after its record was queued", eq_egr_tone.pkt);

endmodule
