// Egress per-packet scoreboard

module mgo_egress_order_chk
  import mgo_pkg::*;
(
    input logic                                                           clk,
    input logic                                                           rst_n,
    input pkt_id_t                                                        watch,
    input logic                                                           eq_egr_valid,
    // Only the packet and last-tone fields are scored.
    /* verilator lint_off UNUSEDSIGNAL */
    input tone_t                                                          eq_egr_tone,
    input close_t                                                         seq_egr_close,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                           seq_egr_reserve,
    input pkt_id_t                                                        seq_egr_reserve_pkt,
    input logic                                                           seq_egr_close_valid,
    input logic    [      NumPktSlots-1:0]                                egr_seq_slot_free,
    input logic                                                           m_axis_tvalid,
    input logic                                                           m_axis_tready,
    input logic    [     OutDataWidth-1:0]                                m_axis_tdata,
    // The tone flags of an output beat are not scored.
    /* verilator lint_off UNUSEDSIGNAL */
    input tuser_t                                                         m_axis_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                           m_axis_tlast,
    input logic    [      NumPktSlots-1:0][                          1:0] slot_state_q,
    input logic    [      NumPktSlots-1:0][           ToneCountWidth-1:0] slot_tones_q,
    input logic    [      NumPktSlots-1:0][            SymCountWidth-1:0] slot_symbols_q,
    input pkt_id_t [      NumPktSlots-1:0]                                order_q,
    input logic    [$clog2(NumPktSlots):0]                                reserve_ptr_q,
    input logic    [$clog2(NumPktSlots):0]                                send_ptr_q,
    input logic                                                           record_active_q,
    input logic    [      NumPktSlots-1:0][$clog2(EgressToneDepth+1)-1:0] held_q
);

  localparam int SlotIndexWidth = $clog2(NumPktSlots);
  localparam logic [1:0] SlotFree = 2'd0;
  localparam logic [1:0] SlotClosed = 2'd2;
  localparam logic [1:0] SlotQueued = 2'd3;

  logic                         reserve_hit;
  logic                         close_hit;
  logic                         push_hit;
  logic                         record_beat;
  logic                         tone_any;
  logic                         tone_beat;
  logic                         taken;
  logic    [ToneCountWidth-1:0] in_tones_q;
  logic    [ SymCountWidth-1:0] in_symbols_q;
  logic    [ToneCountWidth-1:0] out_tones_q;
  logic                         owed_q;
  logic                         sent_q;
  pkt_id_t [   NumPktSlots-1:0] order_q_chk;
  logic    [     NumPktSlots:0] order_fill_q;
  logic                         record_done;
  pkt_id_t                      oldest;
  logic                         head_ok;
  logic                         counts_ok;

  // Decode the watched packet
  assign reserve_hit = seq_egr_reserve && seq_egr_reserve_pkt == watch;
  assign close_hit   = seq_egr_close_valid && seq_egr_close.pkt == watch;
  assign push_hit    = eq_egr_valid && eq_egr_tone.pkt == watch;
  assign record_beat = m_axis_tvalid && (m_axis_tuser.end_record || m_axis_tuser.abort_record);
  assign tone_any    = m_axis_tvalid && !record_beat;
  assign tone_beat   = tone_any && m_axis_tuser.pkt == watch;
  assign taken       = m_axis_tvalid && m_axis_tready;
  assign record_done = record_beat && taken && m_axis_tlast;
  assign oldest      = order_q_chk[0];

  // Count what enters and leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tones_q   <= '0;
      in_symbols_q <= '0;
      out_tones_q  <= '0;
    end else if (reserve_hit) begin
      in_tones_q   <= '0;
      in_symbols_q <= '0;
      out_tones_q  <= '0;
    end else begin
      if (push_hit) begin
        in_tones_q   <= in_tones_q + ToneCountWidth'(1);
        in_symbols_q <= in_symbols_q + SymCountWidth'(eq_egr_tone.last_tone);
      end
      if (tone_beat && taken) begin
        out_tones_q <= out_tones_q + ToneCountWidth'(1);
      end
    end
  end

  // Record owed after the close, sent once its first beat shows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      sent_q <= 1'b0;
    end else begin
      if (close_hit) begin
        owed_q <= 1'b1;
      end else if (record_beat && taken && m_axis_tlast && m_axis_tuser.pkt == watch) begin
        owed_q <= 1'b0;
      end
      if (reserve_hit) begin
        sent_q <= 1'b0;
      end else if (record_beat && m_axis_tuser.pkt == watch) begin
        sent_q <= 1'b1;
      end
    end
  end

  // Keep reserved packets in reserve order, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q_chk  <= '0;
      order_fill_q <= '0;
    end else begin
      if (record_done) begin
        for (int i = 0; i < NumPktSlots - 1; i++) begin
          order_q_chk[i] <= order_q_chk[i+1];
        end
      end
      for (int i = 0; i < NumPktSlots; i++) begin
        if (seq_egr_reserve && order_fill_q == (NumPktSlots + 1)'(i + (record_done ? 1 : 0))) begin
          order_q_chk[i] <= seq_egr_reserve_pkt;
        end
      end
      order_fill_q <= order_fill_q + (NumPktSlots + 1)'(seq_egr_reserve)
          - (NumPktSlots + 1)'(record_done);
    end
  end

  // Check the first record beat against the scoreboard
  assign head_ok = !(record_beat && m_axis_tuser.pkt == watch && m_axis_tuser.bin == '0);
  assign counts_ok = m_axis_tdata[ToneCountWidth-1:0] == in_tones_q
      && m_axis_tdata[ToneCountWidth+:SymCountWidth] == in_symbols_q && out_tones_q == in_tones_q;

  // Tones of the packet still held, in the FIFO and the output register
  logic [ToneCountWidth-1:0] held_tones;
  logic [SlotIndexWidth:0] fill;
  logic inv_counts;
  logic inv_owed;
  logic inv_sent;
  logic inv_order;

  assign fill = reserve_ptr_q - send_ptr_q;
  assign held_tones = ToneCountWidth'(held_q[watch]) + ToneCountWidth'(tone_beat);

  // Scoreboard against the egress state
  assign inv_counts = in_tones_q == slot_tones_q[watch] && in_symbols_q == slot_symbols_q[watch]
      && in_tones_q == out_tones_q + held_tones;
  assign inv_owed = owed_q == (slot_state_q[watch] == SlotClosed || slot_state_q[watch] == SlotQueued);
  assign inv_sent = !sent_q || slot_state_q[watch] == SlotFree || (slot_state_q[watch] == SlotQueued
      && record_active_q && fill != '0 && order_q[send_ptr_q[SlotIndexWidth-1:0]] == watch);

  always_comb begin
    inv_order = order_fill_q == (NumPktSlots + 1)'(fill);
    for (int i = 0; i < NumPktSlots; i++) begin
      if ((SlotIndexWidth + 1)'(i) < fill) begin
        inv_order &= order_q_chk[i] == order_q[SlotIndexWidth'(send_ptr_q[SlotIndexWidth-1:0]
            + SlotIndexWidth'(i))];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      f_counts : assert (inv_counts);
      f_owed : assert (inv_owed);
      f_sent : assert (inv_sent);
      f_order : assert (inv_order);
      f_record_counts : assert (head_ok || counts_ok);
      f_record_owed : assert (!(record_beat && m_axis_tuser.pkt == watch) || owed_q);
      f_tone_before_record : assert (!(tone_beat && sent_q));
      f_record_order : assert (!record_beat || (order_fill_q != '0 && m_axis_tuser.pkt == oldest));
      f_slot_after_record : assert (!(egr_seq_slot_free[watch] && owed_q));
      f_tone_oldest : assert (!tone_any || (order_fill_q != '0 && m_axis_tuser.pkt == oldest));
    end
  end
`else
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) inv_counts)
  else $error("mgo_egress_order_chk: packet %0d counts disagree with the egress", watch);

  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n) inv_owed)
  else $error("mgo_egress_order_chk: packet %0d record owed disagrees with its slot", watch);

  a_sent :
  assert property (@(posedge clk) disable iff (!rst_n) inv_sent)
  else $error("mgo_egress_order_chk: packet %0d record shown outside its send", watch);

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) inv_order)
  else $error("mgo_egress_order_chk: reserve order disagrees with the egress");

  a_record_counts :
  assert property (@(posedge clk) disable iff (!rst_n) head_ok || counts_ok)
  else
    $error(
        "mgo_egress_order_chk: packet %0d record counts %0d tones, %0d went in, %0d came out",
        watch,
        m_axis_tdata[ToneCountWidth-1:0],
        in_tones_q,
        out_tones_q
    );

  a_record_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat && m_axis_tuser.pkt == watch |-> owed_q)
  else $error("mgo_egress_order_chk: record of packet %0d without a close", watch);

  a_tone_before_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(tone_beat && sent_q))
  else $error("mgo_egress_order_chk: tone of packet %0d after its record", watch);

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_beat |-> order_fill_q != '0 && m_axis_tuser.pkt == oldest)
  else
    $error(
        "mgo_egress_order_chk: record of packet %0d, oldest reserved is %0d",
        m_axis_tuser.pkt,
        oldest
    );

  a_slot_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(egr_seq_slot_free[watch] && owed_q))
  else $error("mgo_egress_order_chk: slot %0d freed before its record left", watch);

  a_tone_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      tone_any |-> order_fill_q != '0 && m_axis_tuser.pkt == oldest)
  else
    $error(
        "mgo_egress_order_chk: tone of packet %0d before the record of packet %0d",
        m_axis_tuser.pkt,
        oldest
    );
`endif

endmodule
