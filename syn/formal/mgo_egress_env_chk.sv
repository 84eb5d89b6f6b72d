// Egress neighbour rules and state invariants

module mgo_egress_env_chk
  import mgo_pkg::*;
#(
    parameter int Depth = EgressToneDepth
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                eq_egr_valid,
    // Only the packet field of a tone is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input tone_t                                               eq_egr_tone,
    input close_t                                              seq_egr_close,
    input tuser_t                                              m_axis_tuser,
    input tone_t                                               fifo_tone,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                egr_eq_credit,
    input logic    [      NumPktSlots-1:0]                     eq_egr_pending,
    input logic                                                seq_egr_reserve,
    input pkt_id_t                                             seq_egr_reserve_pkt,
    input logic    [      NumPktSlots-1:0]                     egr_seq_slot_free,
    input logic                                                seq_egr_close_valid,
    input logic                                                m_axis_tvalid,
    input logic    [     OutDataWidth-1:0]                     m_axis_tdata,
    input logic                                                m_axis_tlast,
    input logic    [      NumPktSlots-1:0][               1:0] slot_state_q,
    input logic    [      NumPktSlots-1:0][ToneCountWidth-1:0] slot_tones_q,
    input logic    [      NumPktSlots-1:0][ SymCountWidth-1:0] slot_symbols_q,
    input pkt_id_t [      NumPktSlots-1:0]                     order_q,
    input logic    [$clog2(NumPktSlots):0]                     reserve_ptr_q,
    input logic    [$clog2(NumPktSlots):0]                     queue_ptr_q,
    input logic    [$clog2(NumPktSlots):0]                     send_ptr_q,
    input logic                                                record_active_q,
    input logic    [  RecordBeatWidth-1:0]                     record_beat_q,
    input logic                                                fifo_pop,
    input logic    [    $bits(tone_t)-1:0]                     fifo_mem           [Depth],
    input logic    [    $clog2(Depth)-1:0]                     fifo_wr_ptr,
    input logic    [    $clog2(Depth)-1:0]                     fifo_rd_ptr,
    input logic    [  $clog2(Depth+1)-1:0]                     fifo_count
);

  localparam int SlotIndexWidth = $clog2(NumPktSlots);
  localparam int OrderPtrWidth = SlotIndexWidth + 1;
  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);
  localparam int CreditWidth = $clog2(Depth + 1);
  localparam logic [1:0] SlotFree = 2'd0;
  localparam logic [1:0] SlotOpen = 2'd1;
  localparam logic [1:0] SlotClosed = 2'd2;
  localparam logic [1:0] SlotQueued = 2'd3;

  typedef logic [OrderPtrWidth-1:0] order_ptr_t;
  typedef logic [SlotIndexWidth:0] rank_t;

  // Model of the sequencer and equalizer as the egress sees them
  logic [NumPktSlots-1:0]                  open_q;
  logic [NumPktSlots-1:0]                  closed_q;
  logic [NumPktSlots-1:0]                  drained_q;
  logic [CreditWidth-1:0]                  credits_q;
  logic [NumPktSlots-1:0]                  finished_q;
  logic [NumPktSlots-1:0][NumPktSlots-1:0] older_q;
  logic [NumPktSlots-1:0][ CountWidth-1:0] held_q;
  logic [NumPktSlots-1:0][ CountWidth-1:0] start_q;
  logic [NumPktSlots-1:0][ CountWidth-1:0] end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= '0;
      closed_q   <= '0;
      drained_q  <= '0;
      credits_q  <= CreditWidth'(Depth);
      finished_q <= '0;
      older_q    <= '0;
      held_q     <= '0;
      start_q    <= '0;
      end_q      <= '0;
    end else begin
      // Follow the block of each packet in the FIFO, counted from its head. A pop moves every
      // block forward by one entry, and a push opens a block behind the last one or grows it.
      for (int slot = 0; slot < NumPktSlots; slot++) begin
        logic tone_in;
        logic tone_out;
        tone_in  = eq_egr_valid && eq_egr_tone.pkt == pkt_id_t'(slot);
        tone_out = fifo_pop && fifo_tone.pkt == pkt_id_t'(slot);
        held_q[slot] <= held_q[slot] - CountWidth'(tone_out) + CountWidth'(tone_in);
        if (tone_in && held_q[slot] == '0) begin
          start_q[slot] <= fifo_count - CountWidth'(fifo_pop);
          end_q[slot]   <= fifo_count - CountWidth'(fifo_pop) + CountWidth'(1);
        end else begin
          if (fifo_pop && start_q[slot] != '0) begin
            start_q[slot] <= start_q[slot] - CountWidth'(1);
          end
          end_q[slot] <= end_q[slot] - CountWidth'(fifo_pop) + CountWidth'(tone_in);
        end
      end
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

  // Neighbour rules. A reserve takes a free slot and a close ends an open one. A tone is pushed
  // with a credit, for a reserved packet whose tones are pending, in packet order, and no pending
  // rises again once a closed packet has drained.
  logic rule_reserve_free;
  logic rule_close_open;
  logic rule_not_both;
  logic rule_credit;
  logic rule_push_pending;
  logic rule_drained;
  logic rule_push_order;

  assign rule_reserve_free = !seq_egr_reserve || egr_seq_slot_free[seq_egr_reserve_pkt];
  assign rule_close_open = !seq_egr_close_valid || open_q[seq_egr_close.pkt];
  assign rule_not_both = !(seq_egr_reserve && seq_egr_close_valid
      && seq_egr_reserve_pkt == seq_egr_close.pkt);
  assign rule_credit = !eq_egr_valid || credits_q != '0;
  assign rule_push_pending = !eq_egr_valid || ((open_q[eq_egr_tone.pkt] || closed_q[eq_egr_tone.pkt])
      && eq_egr_pending[eq_egr_tone.pkt]);
  assign rule_drained = (drained_q & eq_egr_pending) == '0;
  assign rule_push_order = !eq_egr_valid || !finished_q[eq_egr_tone.pkt];

  // Reserved packets in reserve order, oldest first
  order_ptr_t                   fill;
  order_ptr_t                   queued;
  pkt_id_t    [NumPktSlots-1:0] ring_pkt;
  logic       [NumPktSlots-1:0] in_ring;
  rank_t      [NumPktSlots-1:0] rank;
  logic       [NumPktSlots-1:0] busy;

  assign fill   = reserve_ptr_q - send_ptr_q;
  assign queued = queue_ptr_q - send_ptr_q;

  always_comb begin
    for (int i = 0; i < NumPktSlots; i++) begin
      ring_pkt[i] = order_q[SlotIndexWidth'(send_ptr_q[SlotIndexWidth-1:0]+SlotIndexWidth'(i))];
      in_ring[i]  = order_ptr_t'(i) < fill;
    end
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      busy[slot] = slot_state_q[slot] != SlotFree;
      rank[slot] = rank_t'(NumPktSlots);
      for (int i = NumPktSlots - 1; i >= 0; i--) begin
        if (in_ring[i] && ring_pkt[i] == pkt_id_t'(slot)) begin
          rank[slot] = rank_t'(i);
        end
      end
    end
  end

  // Ring against the slot states
  logic inv_ring_fill;
  logic inv_ring_states;
  logic inv_ring_distinct;
  logic inv_ring_busy;

  always_comb begin
    inv_ring_fill = fill <= order_ptr_t'(NumPktSlots) && queued <= fill;
    inv_ring_states = 1'b1;
    inv_ring_distinct = 1'b1;
    for (int i = 0; i < NumPktSlots; i++) begin
      if (in_ring[i]) begin
        if (order_ptr_t'(i) < queued) begin
          inv_ring_states &= slot_state_q[ring_pkt[i]] == SlotQueued;
        end else begin
          inv_ring_states &= slot_state_q[ring_pkt[i]] == SlotOpen
              || slot_state_q[ring_pkt[i]] == SlotClosed;
        end
        for (int j = i + 1; j < NumPktSlots; j++) begin
          if (in_ring[j]) begin
            inv_ring_distinct &= ring_pkt[i] != ring_pkt[j];
          end
        end
      end
    end
    inv_ring_busy = 1'b1;
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      inv_ring_busy &= busy[slot] == (rank[slot] != rank_t'(NumPktSlots));
    end
  end

  // Model against the slot states
  logic inv_model;

  always_comb begin
    inv_model = 1'b1;
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      inv_model &= open_q[slot] == (slot_state_q[slot] == SlotOpen);
      if (slot_state_q[slot] == SlotClosed) begin
        inv_model &= closed_q[slot];
      end
      if (slot_state_q[slot] == SlotQueued) begin
        inv_model &= closed_q[slot] && drained_q[slot];
      end
      if (slot_state_q[slot] == SlotFree && closed_q[slot]) begin
        inv_model &= drained_q[slot];
      end
      for (int other = 0; other < NumPktSlots; other++) begin
        if (other != slot && busy[slot] && busy[other]) begin
          inv_model &= older_q[slot][other] == (rank[slot] < rank[other]);
        end
      end
    end
  end

  // Credits and FIFO pointers
  logic inv_credits;
  logic inv_fifo_count;
  logic inv_fifo_head;

  assign inv_credits = CreditWidth'(credits_q + CreditWidth'(fifo_count)
      + CreditWidth'(egr_eq_credit)) == CreditWidth'(Depth) && credits_q <= CreditWidth'(Depth);
  assign inv_fifo_count = fifo_count <= CountWidth'(Depth)
      && PtrWidth'(fifo_count) == PtrWidth'(fifo_wr_ptr - fifo_rd_ptr);

  // The head is held in the RAM's read register, apart from the array.
  assign inv_fifo_head = fifo_count == '0 || fifo_tone == tone_t'(fifo_mem[fifo_rd_ptr]);

  // Tones waiting in the FIFO and the output register. The tones of each packet lie in one block,
  // and the blocks follow each other in packet age from the FIFO head. Every held entry is checked
  // against the block of its own packet alone, and the blocks against each other, so that the
  // induction step stays local to an entry or a pair of packets.
  tone_t   [Depth-1:0]                 entry;
  pkt_id_t [Depth-1:0]                 entry_pkt;
  logic    [Depth-1:0][CountWidth-1:0] entry_place;
  logic    [Depth-1:0]                 entry_valid;
  logic    [Depth-1:0]                 entry_ok;
  logic                                out_tone;
  logic                                out_record;
  logic                                inv_tone_order;
  logic                                inv_tone_block;
  logic                                inv_tone_entry;

  assign out_record = m_axis_tvalid && (m_axis_tuser.end_record || m_axis_tuser.abort_record);
  assign out_tone   = m_axis_tvalid && !out_record;

  always_comb begin
    inv_tone_order = 1'b1;
    inv_tone_block = 1'b1;
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      if (held_q[slot] != '0) begin
        // Place the block inside the filled part, the block of a packet still pushing at its end
        inv_tone_block &= busy[slot]
            && (CountWidth + 1)'(end_q[slot]) == (CountWidth + 1)'(start_q[slot])
            + (CountWidth + 1)'(held_q[slot]) && end_q[slot] <= fifo_count;
        if (!finished_q[slot]) begin
          inv_tone_block &= end_q[slot] == fifo_count;
        end

        // Keep the block behind the block of every older packet
        for (int other = 0; other < NumPktSlots; other++) begin
          if (other != slot && held_q[other] != '0 && older_q[other][slot]) begin
            inv_tone_block &= end_q[other] <= start_q[slot];
          end
        end

        // A packet older than one with tones held has finished its tones
        for (int other = 0; other < NumPktSlots; other++) begin
          if (other != slot && busy[other] && older_q[other][slot]) begin
            inv_tone_order &= finished_q[other];
          end
        end
        if (out_tone && m_axis_tuser.pkt != pkt_id_t'(slot)) begin
          inv_tone_order &= older_q[m_axis_tuser.pkt][slot];
        end
      end
    end
    if (fifo_count != '0) begin
      inv_tone_block &= held_q[fifo_tone.pkt] != '0 && start_q[fifo_tone.pkt] == '0;
    end
    if (out_tone) begin
      inv_tone_order &= busy[m_axis_tuser.pkt] && fill != '0 && m_axis_tuser.pkt == ring_pkt[0];
      for (int other = 0; other < NumPktSlots; other++) begin
        if (other != int'(m_axis_tuser.pkt) && busy[other] && older_q[other][m_axis_tuser.pkt]) begin
          inv_tone_order &= finished_q[other];
        end
      end
    end

    // Check each held entry against the block of its packet
    for (int k = 0; k < Depth; k++) begin
      entry[k] = tone_t'(fifo_mem[k]);
      entry_pkt[k] = entry[k].pkt;
      entry_place[k] = CountWidth'(PtrWidth'(PtrWidth'(k) - fifo_rd_ptr));
      entry_valid[k] = entry_place[k] < fifo_count;
      entry_ok[k] = !entry_valid[k] || (held_q[entry_pkt[k]] != '0
          && entry_place[k] >= start_q[entry_pkt[k]] && entry_place[k] < end_q[entry_pkt[k]]);
    end
    inv_tone_entry = &entry_ok;
  end

  // Record beats come from the oldest packet, after its last tone
  logic inv_record;

  always_comb begin
    inv_record = 1'b1;
    if (!record_active_q) begin
      inv_record &= record_beat_q == '0 && !out_record && !m_axis_tlast;
    end else begin
      inv_record &= record_beat_q != '0 && record_beat_q <= RecordBeatWidth'(RecordBeats);
      inv_record &= fill != '0 && queued != '0 && out_record;
      inv_record &= m_axis_tuser.pkt == ring_pkt[0];
      inv_record &= m_axis_tuser.bin == bin_t'(record_beat_q) - bin_t'(1);
      inv_record &= m_axis_tlast == (record_beat_q == RecordBeatWidth'(RecordBeats));
      if (record_beat_q == RecordBeatWidth'(1)) begin
        inv_record &= m_axis_tdata == OutDataWidth'({slot_symbols_q[ring_pkt[0]],
                                                     slot_tones_q[ring_pkt[0]]});
      end
      inv_record &= held_q[ring_pkt[0]] == '0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assume (rule_reserve_free);
      assume (rule_close_open);
      assume (rule_not_both);
      assume (rule_credit);
      assume (rule_push_pending);
      assume (rule_drained);
      assume (rule_push_order);
    end
  end

  always_comb begin
    if (rst_n) begin
      f_ring_fill : assert (inv_ring_fill);
      f_ring_states : assert (inv_ring_states);
      f_ring_distinct : assert (inv_ring_distinct);
      f_ring_busy : assert (inv_ring_busy);
      f_model : assert (inv_model);
      f_credits : assert (inv_credits);
      f_fifo_count : assert (inv_fifo_count);
      f_fifo_head : assert (inv_fifo_head);
      f_tone_order : assert (inv_tone_order);
      f_tone_block : assert (inv_tone_block);
      f_record : assert (inv_record);
    end
  end

  // One assertion per entry, so that the solver proves the entries one at a time
  for (genvar k = 0; k < Depth; k++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        f_tone_entry : assert (entry_ok[k]);
      end
    end
  end
`else
  a_rule_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n) rule_reserve_free)
  else
    $error("mgo_egress_env_chk: packet %0d reserved while its slot is in use", seq_egr_reserve_pkt);

  a_rule_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) rule_close_open && rule_not_both)
  else $error("mgo_egress_env_chk: packet %0d closed while not open", seq_egr_close.pkt);

  a_rule_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rule_credit)
  else $error("mgo_egress_env_chk: tone pushed without a credit");

  a_rule_push_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rule_push_pending)
  else $error("mgo_egress_env_chk: tone of packet %0d pushed while not pending", eq_egr_tone.pkt);

  a_rule_drained :
  assert property (@(posedge clk) disable iff (!rst_n) rule_drained)
  else $error("mgo_egress_env_chk: pending raised for a drained packet");

  a_rule_push_order :
  assert property (@(posedge clk) disable iff (!rst_n) rule_push_order)
  else
    $error("mgo_egress_env_chk: tone of packet %0d after a newer packet's tone", eq_egr_tone.pkt);

  a_ring_fill :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ring_fill)
  else $error("mgo_egress_env_chk: reserve order holds %0d packets, %0d queued", fill, queued);

  a_ring_states :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ring_states)
  else $error("mgo_egress_env_chk: reserve order disagrees with the slot states");

  a_ring_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ring_distinct)
  else $error("mgo_egress_env_chk: packet listed twice in the reserve order");

  a_ring_busy :
  assert property (@(posedge clk) disable iff (!rst_n) inv_ring_busy)
  else $error("mgo_egress_env_chk: slot in use outside the reserve order");

  a_model :
  assert property (@(posedge clk) disable iff (!rst_n) inv_model)
  else $error("mgo_egress_env_chk: slot states disagree with the reserves, closes and pushes seen");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) inv_credits)
  else $error("mgo_egress_env_chk: %0d credits and %0d tones held", credits_q, fifo_count);

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n) inv_fifo_count)
  else $error("mgo_egress_env_chk: FIFO count %0d disagrees with its pointers", fifo_count);

  a_fifo_head :
  assert property (@(posedge clk) disable iff (!rst_n) inv_fifo_head)
  else $error("mgo_egress_env_chk: FIFO head differs from the entry at its read pointer");

  a_tone_order :
  assert property (@(posedge clk) disable iff (!rst_n) inv_tone_order)
  else $error("mgo_egress_env_chk: held tones out of packet order");

  a_tone_block :
  assert property (@(posedge clk) disable iff (!rst_n) inv_tone_block)
  else $error("mgo_egress_env_chk: blocks of held tones out of place or out of packet order");

  a_tone_entry :
  assert property (@(posedge clk) disable iff (!rst_n) inv_tone_entry)
  else $error("mgo_egress_env_chk: held tone outside the block of its packet");

  a_record :
  assert property (@(posedge clk) disable iff (!rst_n) inv_record)
  else $error("mgo_egress_env_chk: record beat state disagrees with the oldest packet");
`endif

endmodule
