// Egress FIFO and output stream

module mgo_egress
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           eq_egr_valid,
    input  tone_t                          eq_egr_tone,
    output logic                           egr_eq_credit,
    input  logic    [     NumPktSlots-1:0] eq_egr_pending,
    input  logic                           seq_egr_reserve,
    input  pkt_id_t                        seq_egr_reserve_pkt,
    output logic    [     NumPktSlots-1:0] egr_seq_slot_free,
    input  logic                           seq_egr_close_valid,
    input  close_t                         seq_egr_close,
    input  logic    [SampleCountWidth-1:0] seq_egr_close_window,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,
    output logic    [    OutDataWidth-1:0] m_axis_tdata,
    output tuser_t                         m_axis_tuser,
    output logic                           m_axis_tlast,
    output logic                           egr_cfg_record_valid,
    output close_t                         egr_cfg_record,
    output logic    [   SymCountWidth-1:0] egr_cfg_symbols,
    output logic    [  ToneCountWidth-1:0] egr_cfg_tones,
    output logic                           egr_x_busy
);

  localparam int SlotIndexWidth = $clog2(NumPktSlots);
  localparam int OrderPtrWidth = SlotIndexWidth + 1;
  localparam int CountWidth = $clog2(EgressToneDepth + 1);

  typedef enum logic [1:0] {
    SlotFree   = 2'd0,
    SlotOpen   = 2'd1,
    SlotClosed = 2'd2,
    SlotQueued = 2'd3
  } slot_state_e;

  typedef logic [OrderPtrWidth-1:0] order_ptr_t;

  // Record slots
  slot_state_e [    NumPktSlots-1:0]                       slot_state_q;
  close_t      [    NumPktSlots-1:0]                       slot_close_q;
  logic        [    NumPktSlots-1:0][SampleCountWidth-1:0] slot_window_q;
  logic        [    NumPktSlots-1:0][  ToneCountWidth-1:0] slot_tones_q;
  logic        [    NumPktSlots-1:0][   SymCountWidth-1:0] slot_symbols_q;
  logic        [    NumPktSlots-1:0]                       slot_end;

  // Reservation order
  pkt_id_t     [    NumPktSlots-1:0]                       order_q;
  order_ptr_t                                              reserve_ptr_q;
  order_ptr_t                                              queue_ptr_q;
  order_ptr_t                                              send_ptr_q;
  pkt_id_t                                                 queue_pkt;
  pkt_id_t                                                 send_pkt;
  logic                                                    record_queue;
  logic                                                    record_start;
  logic                                                    record_active_q;
  logic        [RecordBeatWidth-1:0]                       record_beat_q;
  logic                                                    record_last_taken;
  logic                                                    head_other_pkt;
  logic                                                    record_pending;

  // Tone FIFO
  logic                                                    fifo_push_ready;
  logic                                                    fifo_pop_valid;
  logic                                                    fifo_pop;
  tone_t                                                   fifo_tone;
  logic        [     CountWidth-1:0]                       fifo_count;

  // Output
  logic                                                    out_load;
  logic        [RecordBeatWidth-1:0]                       beat_index;
  // The packet id of a record comes from the order list.
  /* verilator lint_off UNUSEDSIGNAL */
  close_t                                                  record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   OutDataWidth-1:0]                       beat_data;
  tuser_t                                                  beat_user;

  // The push side is covered by the credits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                    unused_fifo;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fifo = ^{fifo_push_ready, fifo_count};

  mgo_fifo #(
      .Width($bits(tone_t)),
      .Depth(EgressToneDepth)
  ) u_tones (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(eq_egr_valid),
      .push_ready(fifo_push_ready),
      .push_data (eq_egr_tone),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_tone),
      .count     (fifo_count)
  );

  // Credit per tone leaving the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_eq_credit <= 1'b0;
    end else if (egr_eq_credit || fifo_pop) begin
      egr_eq_credit <= fifo_pop;
    end
  end

  // Queue records in reservation order. A record leaves once its packet's tones have left, and
  // tones of a newer packet wait behind it, because the equalizer may push them before the older
  // packet's record has been queued.
  assign queue_pkt = order_q[queue_ptr_q[SlotIndexWidth-1:0]];
  assign send_pkt = order_q[send_ptr_q[SlotIndexWidth-1:0]];
  assign record_queue = queue_ptr_q != reserve_ptr_q && slot_state_q[queue_pkt] == SlotClosed
      && !eq_egr_pending[queue_pkt];
  assign record_pending = send_ptr_q != reserve_ptr_q;
  assign head_other_pkt = fifo_pop_valid && record_pending && fifo_tone.pkt != send_pkt;
  assign record_start = !record_active_q && send_ptr_q != queue_ptr_q
      && (!fifo_pop_valid || fifo_tone.pkt != send_pkt);
  assign record_last_taken = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_ptr_q <= '0;
    end else if (seq_egr_reserve) begin
      reserve_ptr_q <= reserve_ptr_q + order_ptr_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
    end else if (seq_egr_reserve) begin
      order_q[reserve_ptr_q[SlotIndexWidth-1:0]] <= seq_egr_reserve_pkt;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ptr_q <= '0;
    end else if (record_queue) begin
      queue_ptr_q <= queue_ptr_q + order_ptr_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_ptr_q <= '0;
    end else if (record_last_taken) begin
      send_ptr_q <= send_ptr_q + order_ptr_t'(1);
    end
  end

  // Slot state and counts
  for (genvar slot = 0; slot < NumPktSlots; slot++) begin : g_slot
    logic reserve_hit;
    logic close_hit;
    logic queue_hit;
    logic free_hit;
    logic tone_hit;

    assign reserve_hit = seq_egr_reserve && seq_egr_reserve_pkt == pkt_id_t'(slot);
    assign close_hit = seq_egr_close_valid && seq_egr_close.pkt == pkt_id_t'(slot);
    assign queue_hit = record_queue && queue_pkt == pkt_id_t'(slot);
    assign free_hit = record_last_taken && send_pkt == pkt_id_t'(slot);
    assign tone_hit = eq_egr_valid && eq_egr_tone.pkt == pkt_id_t'(slot);

    // Every symbol of the accepted length has left with its last tone. An abort that came after the
    // last one was issued closed the packet with its own cause, and the record becomes an end record.
    assign slot_end[slot] = slot_close_q[slot].accepted
        && slot_symbols_q[slot] == slot_close_q[slot].length;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[slot] <= SlotFree;
      end else if (reserve_hit) begin
        slot_state_q[slot] <= SlotOpen;
      end else if (close_hit) begin
        slot_state_q[slot] <= SlotClosed;
      end else if (queue_hit) begin
        slot_state_q[slot] <= SlotQueued;
      end else if (free_hit) begin
        slot_state_q[slot] <= SlotFree;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_close_q[slot]  <= '0;
        slot_window_q[slot] <= '0;
      end else begin
        if (close_hit) begin
          slot_close_q[slot]  <= seq_egr_close;
          slot_window_q[slot] <= seq_egr_close_window;
        end else if (queue_hit && slot_end[slot]) begin
          slot_close_q[slot].cause <= CauseEnd;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_tones_q[slot]   <= '0;
        slot_symbols_q[slot] <= '0;
      end else if (reserve_hit) begin
        slot_tones_q[slot]   <= '0;
        slot_symbols_q[slot] <= '0;
      end else if (tone_hit) begin
        slot_tones_q[slot]   <= slot_tones_q[slot] + ToneCountWidth'(1);
        slot_symbols_q[slot] <= slot_symbols_q[slot] + SymCountWidth'(eq_egr_tone.last_tone);
      end
    end

    assign egr_seq_slot_free[slot] = slot_state_q[slot] == SlotFree;
  end

  // Record to the status registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cfg_record_valid <= 1'b0;
    end else if (egr_cfg_record_valid || record_queue) begin
      egr_cfg_record_valid <= record_queue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_cfg_record  <= '0;
      egr_cfg_symbols <= '0;
      egr_cfg_tones   <= '0;
    end else if (record_queue) begin
      egr_cfg_record  <= slot_close_q[queue_pkt];
      egr_cfg_symbols <= slot_symbols_q[queue_pkt];
      egr_cfg_tones   <= slot_tones_q[queue_pkt];
      if (slot_end[queue_pkt]) begin
        egr_cfg_record.cause <= CauseEnd;
      end
    end
  end

  // Record beats
  assign beat_index = record_start ? '0 : record_beat_q;
  assign record = slot_close_q[send_pkt];

  always_comb begin
    beat_data = '0;
    unique case (beat_index)
      3'd0: beat_data = {slot_symbols_q[send_pkt], slot_tones_q[send_pkt]};
      3'd1: beat_data = {12'd0, record.cause, record.meas.coarse_freq};
      3'd2: beat_data = {(OutDataWidth - FreqWidth)'(0), record.meas.fine_freq};
      3'd3: beat_data = {(OutDataWidth - PowerWidth)'(0), record.meas.power};
      3'd4: beat_data = {(OutDataWidth - NoiseWidth)'(0), record.meas.noise};
      default: beat_data = {(OutDataWidth - SampleCountWidth)'(0), slot_window_q[send_pkt]};
    endcase
    beat_user              = '0;
    beat_user.pkt          = send_pkt;
    beat_user.end_record   = record.cause == CauseEnd;
    beat_user.abort_record = record.cause != CauseEnd;
    beat_user.bin          = bin_t'(beat_index);
  end

  // Output register
  assign out_load = !m_axis_tvalid || m_axis_tready;
  assign fifo_pop = out_load && !record_active_q && !record_start && fifo_pop_valid
      && !head_other_pkt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_active_q <= 1'b0;
      record_beat_q   <= '0;
    end else if (out_load && record_start) begin
      record_active_q <= 1'b1;
      record_beat_q   <= RecordBeatWidth'(1);
    end else if (out_load && record_active_q) begin
      if (record_beat_q == RecordBeatWidth'(RecordBeats)) begin
        record_active_q <= 1'b0;
        record_beat_q   <= '0;
      end else begin
        record_beat_q <= record_beat_q + RecordBeatWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tuser  <= '0;
      m_axis_tlast  <= 1'b0;
    end else if (out_load) begin
      if (record_start || (record_active_q && record_beat_q != RecordBeatWidth'(RecordBeats))) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata  <= beat_data;
        m_axis_tuser  <= beat_user;
        m_axis_tlast  <= !record_start && record_beat_q == RecordBeatWidth'(RecordBeats - 1);
      end else if (fifo_pop) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata <= {fifo_tone.reliability, fifo_tone.value.im, fifo_tone.value.re};
        m_axis_tuser <= '0;
        m_axis_tuser.pkt <= fifo_tone.pkt;
        m_axis_tuser.first_symbol <= fifo_tone.first_symbol;
        m_axis_tuser.header <= fifo_tone.header;
        m_axis_tuser.last_tone <= fifo_tone.last_tone;
        m_axis_tuser.first_tone <= fifo_tone.first_tone;
        m_axis_tuser.bin <= fifo_tone.bin;
        m_axis_tlast <= 1'b0;
      end else begin
        m_axis_tvalid <= 1'b0;
        m_axis_tlast  <= 1'b0;
      end
    end
  end

  // Busy while anything is stored or about to leave
  always_comb begin
    egr_x_busy = m_axis_tvalid || fifo_pop_valid || record_active_q || egr_eq_credit
        || egr_cfg_record_valid;
    for (int slot = 0; slot < NumPktSlots; slot++) begin
      if (slot_state_q[slot] == SlotClosed || slot_state_q[slot] == SlotQueued) begin
        egr_x_busy = 1'b1;
      end
    end
  end

endmodule
