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

  localparam int CreditWidth = $clog2(EgressToneDepth + 1);

  logic                                          egr_eq_credit;
  logic    [   NumPktSlots-1:0]                  egr_seq_slot_free;
  logic                                          m_axis_tvalid;
  logic    [  OutDataWidth-1:0]                  m_axis_tdata;
  tuser_t                                        m_axis_tuser;
  logic                                          m_axis_tlast;
  logic                                          egr_cfg_record_valid;
  close_t                                        egr_cfg_record;
  logic    [ SymCountWidth-1:0]                  egr_cfg_symbols;
  logic    [ToneCountWidth-1:0]                  egr_cfg_tones;
  logic                                          egr_x_busy;

  logic                                          started_q = 1'b0;
  pkt_id_t                                       watch_q;
  pkt_id_t                                       watch;
  logic    [   NumPktSlots-1:0]                  open_q;
  logic    [   NumPktSlots-1:0]                  closed_q;
  logic    [   NumPktSlots-1:0]                  drained_q;
  logic    [   CreditWidth-1:0]                  credits_q;
  logic    [   NumPktSlots-1:0]                  finished_q;
  logic    [   NumPktSlots-1:0][NumPktSlots-1:0] older_q;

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

  // Sequencer and equalizer model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      closed_q  <= '0;
      drained_q <= '0;
      credits_q <= CreditWidth'(EgressToneDepth);
      finished_q <= '0;
      older_q <= '0;
    end else begin
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (seq_egr_reserve && seq_egr_reserve_pkt == pkt_id_t'(slot)) begin
          open_q[slot]    <= 1'b1;
          closed_q[slot]  <= 1'b0;
          drained_q[slot] <= 1'b0;
        end else if (seq_egr_close_valid && seq_egr_close.pkt == pkt_id_t'(slot)) begin
          open_q[slot]   <= 1'b0;
          closed_q[slot] <= 1'b1;
        end else if (closed_q[slot] && !eq_egr_pending[slot]) begin
          drained_q[slot] <= 1'b1;
        end
      end
      credits_q <= credits_q - CreditWidth'(eq_egr_valid) + CreditWidth'(egr_eq_credit);

      // A tone of a newer packet ends the tones of every older one
      for (int older = 0; older < NumPktSlots; older++) begin
        if (eq_egr_valid && older_q[older][eq_egr_tone.pkt]) begin
          finished_q[older] <= 1'b1;
        end
      end
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        if (seq_egr_reserve && seq_egr_reserve_pkt == pkt_id_t'(slot)) begin
          finished_q[slot] <= 1'b0;
          for (int other = 0; other < NumPktSlots; other++) begin
            older_q[slot][other] <= 1'b0;
            older_q[other][slot] <= other != slot && (open_q[other] || closed_q[other]);
          end
        end
      end
    end
  end

  // Reserve a free slot and close an open one. Push in packet order, only with a credit and
  // while the packet's tones are pending, and raise no pending once a closed packet has drained.
  always_comb begin
    if (rst_n) begin
      assume (!seq_egr_reserve || egr_seq_slot_free[seq_egr_reserve_pkt]);
      assume (!seq_egr_close_valid || open_q[seq_egr_close.pkt]);
      assume (!(seq_egr_reserve && seq_egr_close_valid
                && seq_egr_reserve_pkt == seq_egr_close.pkt));
      assume (!eq_egr_valid || credits_q != '0);
      assume (!eq_egr_valid || ((open_q[eq_egr_tone.pkt] || closed_q[eq_egr_tone.pkt])
                                && eq_egr_pending[eq_egr_tone.pkt]));
      assume ((drained_q & eq_egr_pending) == '0);
      assume (!eq_egr_valid || !finished_q[eq_egr_tone.pkt]);
    end
  end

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
      .m_axis_tlast       (m_axis_tlast)
  );

endmodule
