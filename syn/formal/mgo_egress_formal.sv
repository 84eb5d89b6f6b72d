// Egress formal top

module mgo_egress_formal
  import mgo_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input pkt_id_t                        watch_free,
    input logic                           eq_egr_valid,
    input tone_t                          eq_egr_tone,
    input logic    [     NumPktSlots-1:0] eq_egr_pending,
    input logic                           seq_egr_reserve,
    input pkt_id_t                        seq_egr_reserve_pkt,
    input logic                           seq_egr_close_valid,
    input close_t                         seq_egr_close,
    input logic    [SampleCountWidth-1:0] seq_egr_close_window,
    input logic                           m_axis_tready
);

  logic                         egr_eq_credit;
  logic    [   NumPktSlots-1:0] egr_seq_slot_free;
  logic                         m_axis_tvalid;
  logic    [  OutDataWidth-1:0] m_axis_tdata;
  tuser_t                       m_axis_tuser;
  logic                         m_axis_tlast;
  logic                         egr_cfg_record_valid;
  close_t                       egr_cfg_record;
  logic    [ SymCountWidth-1:0] egr_cfg_symbols;
  logic    [ToneCountWidth-1:0] egr_cfg_tones;
  logic                         egr_x_busy;

  logic                         started_q = 1'b0;
  pkt_id_t                      watch_q;
  pkt_id_t                      watch;

  // Reset in the first cycle only
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q == rst_n);
  end

  // Watch one packet id, picked freely at reset
  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_q <= watch_free;
    end
  end

  assign watch = started_q ? watch_q : watch_free;

  mgo_egress u_egress (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eq_egr_valid        (eq_egr_valid),
      .eq_egr_tone         (eq_egr_tone),
      .egr_eq_credit       (egr_eq_credit),
      .eq_egr_pending      (eq_egr_pending),
      .seq_egr_reserve     (seq_egr_reserve),
      .seq_egr_reserve_pkt (seq_egr_reserve_pkt),
      .egr_seq_slot_free   (egr_seq_slot_free),
      .seq_egr_close_valid (seq_egr_close_valid),
      .seq_egr_close       (seq_egr_close),
      .seq_egr_close_window(seq_egr_close_window),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tuser        (m_axis_tuser),
      .m_axis_tlast        (m_axis_tlast),
      .egr_cfg_record_valid(egr_cfg_record_valid),
      .egr_cfg_record      (egr_cfg_record),
      .egr_cfg_symbols     (egr_cfg_symbols),
      .egr_cfg_tones       (egr_cfg_tones),
      .egr_x_busy          (egr_x_busy)
  );

  // Neighbour rules and state invariants
  mgo_egress_env_chk u_env_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .eq_egr_valid       (eq_egr_valid),
      .eq_egr_tone        (eq_egr_tone),
      .seq_egr_close      (seq_egr_close),
      .m_axis_tuser       (m_axis_tuser),
      .egr_eq_credit      (egr_eq_credit),
      .eq_egr_pending     (eq_egr_pending),
      .seq_egr_reserve    (seq_egr_reserve),
      .seq_egr_reserve_pkt(seq_egr_reserve_pkt),
      .egr_seq_slot_free  (egr_seq_slot_free),
      .seq_egr_close_valid(seq_egr_close_valid),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tlast       (m_axis_tlast),
      .slot_state_q       (u_egress.slot_state_q),
      .slot_tones_q       (u_egress.slot_tones_q),
      .slot_symbols_q     (u_egress.slot_symbols_q),
      .order_q            (u_egress.order_q),
      .reserve_ptr_q      (u_egress.reserve_ptr_q),
      .queue_ptr_q        (u_egress.queue_ptr_q),
      .send_ptr_q         (u_egress.send_ptr_q),
      .record_active_q    (u_egress.record_active_q),
      .record_beat_q      (u_egress.record_beat_q),
      .fifo_pop           (u_egress.fifo_pop),
      .fifo_tone          (u_egress.fifo_tone),
      .fifo_mem           (u_egress.u_tones.u_ram.mem_q),
      .fifo_wr_ptr        (u_egress.u_tones.wr_ptr_q),
      .fifo_rd_ptr        (u_egress.u_tones.rd_ptr_q),
      .fifo_count         (u_egress.u_tones.count)
  );

  // Scoreboard of the watched packet
  mgo_egress_order_chk u_order_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .watch              (watch),
      .eq_egr_valid       (eq_egr_valid),
      .eq_egr_tone        (eq_egr_tone),
      .seq_egr_close      (seq_egr_close),
      .seq_egr_reserve    (seq_egr_reserve),
      .seq_egr_reserve_pkt(seq_egr_reserve_pkt),
      .seq_egr_close_valid(seq_egr_close_valid),
      .egr_seq_slot_free  (egr_seq_slot_free),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .slot_state_q       (u_egress.slot_state_q),
      .slot_tones_q       (u_egress.slot_tones_q),
      .slot_symbols_q     (u_egress.slot_symbols_q),
      .order_q            (u_egress.order_q),
      .reserve_ptr_q      (u_egress.reserve_ptr_q),
      .send_ptr_q         (u_egress.send_ptr_q),
      .record_active_q    (u_egress.record_active_q),
      .held_q             (u_env_chk.held_q)
  );

endmodule
