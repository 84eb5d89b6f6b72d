// FFT buffer manager
module mgo_fft_bufmgr
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cap_mgr_claim,
    input  pkt_id_t                        cap_mgr_pkt,
    input  fft_size_e                      cap_mgr_size,
    output logic                           mgr_cap_grant,
    output logic       [   BufIdWidth-1:0] mgr_cap_grant_buffer,
    input  logic                           cap_mgr_circ_done,
    input  logic                           cap_mgr_window_done,
    input  sym_kind_e                      cap_mgr_kind,
    input  logic       [SymCountWidth-1:0] cap_mgr_number,
    input  logic       [     MagWidth-1:0] cap_mgr_max,
    input  logic                           cap_mgr_release,
    input  logic       [   BufIdWidth-1:0] cap_mgr_buffer,
    input  logic                           ft_fft_delay_req,
    input  logic                           seq_fft_abort,
    input  pkt_id_t                        seq_fft_abort_pkt,
    output logic                           ctl_eng_start,
    output fft_size_e                      ctl_eng_size,
    output logic       [     MagWidth-1:0] ctl_eng_input_max,
    output logic                           ctl_eng_kill,
    input  logic                           eng_ctl_busy,
    input  logic                           eng_ctl_done,
    input  fft_exp_t                       eng_ctl_exponent,
    output logic       [   BufIdWidth-1:0] mgr_x_engine_buffer,
    output logic                           mgr_x_delay_valid,
    output logic       [   BufIdWidth-1:0] mgr_x_delay_buffer,
    output fft_size_e                      mgr_x_delay_size,
    output fft_size_e                      mgr_x_read_size,
    output logic                           fft_be_sym_valid,
    input  logic                           be_fft_sym_ready,
    output sym_desc_t                      fft_be_sym,
    output buf_owner_e [   NumBuffers-1:0] mgr_x_owner,
    output logic                           mgr_x_busy
);

  // Per-buffer descriptor and bookkeeping
  typedef struct packed {
    pkt_id_t                  pkt;
    fft_size_e                size;
    sym_kind_e                kind;
    logic [SymCountWidth-1:0] number;
    fft_exp_t                 exponent;
    logic [MagWidth-1:0]      input_max;
  } buf_info_t;

  buf_owner_e [NumBuffers-1:0] owner_q;
  buf_owner_e [NumBuffers-1:0] owner_d;
  buf_info_t  [NumBuffers-1:0] info_q;
  logic       [BufIdWidth-1:0] older_q;
  logic       [BufIdWidth-1:0] engine_buffer_q;
  logic       [    BinWidth:0] delay_count_q;
  logic       [NumBuffers-1:0] is_free;
  logic       [NumBuffers-1:0] is_wait;
  logic       [NumBuffers-1:0] is_queued;
  logic       [NumBuffers-1:0] is_readout;
  logic       [NumBuffers-1:0] is_delay;
  logic       [NumBuffers-1:0] in_flight;
  logic       [NumBuffers-1:0] aborted;
  logic       [BufIdWidth-1:0] start_buffer;
  logic       [BufIdWidth-1:0] present_buffer;
  logic       [BufIdWidth-1:0] readout_buffer;
  logic       [BufIdWidth-1:0] delay_buffer;
  logic                        present;
  logic                        delay_last;
  logic                        popped;

  // Classify owners
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      is_free[b] = owner_q[b] == OwnFree;
      is_wait[b] = owner_q[b] == OwnWait;
      is_queued[b] = owner_q[b] == OwnQueued;
      is_readout[b] = owner_q[b] == OwnReadout;
      is_delay[b] = owner_q[b] == OwnDelay;
      in_flight[b] = owner_q[b] == OwnWait || owner_q[b] == OwnXform || owner_q[b] == OwnQueued;
      aborted[b]    = seq_fft_abort && info_q[b].pkt == seq_fft_abort_pkt && !is_free[b]
                    && !is_readout[b];
    end
  end

  // Pick the lowest free buffer, the older of two waiting ones
  assign mgr_cap_grant = cap_mgr_claim && (|is_free);
  assign mgr_cap_grant_buffer = is_free[0] ? 1'b0 : 1'b1;
  assign start_buffer = (&is_wait) ? older_q : (is_wait[0] ? 1'b0 : 1'b1);
  assign present_buffer = (&is_queued) ? older_q : (is_queued[0] ? 1'b0 : 1'b1);
  assign readout_buffer = is_readout[0] ? 1'b0 : 1'b1;
  assign delay_buffer = is_delay[0] ? 1'b0 : 1'b1;

  // Start the engine on a waiting buffer
  assign ctl_eng_start = (|is_wait) && !eng_ctl_busy && !eng_ctl_done && !aborted[start_buffer];
  assign ctl_eng_size = info_q[start_buffer].size;
  assign ctl_eng_input_max = info_q[start_buffer].input_max;
  assign ctl_eng_kill = owner_q[engine_buffer_q] == OwnXform && aborted[engine_buffer_q];
  assign mgr_x_engine_buffer = engine_buffer_q;

  // Present the oldest transformed buffer
  assign present = !(|is_readout) && (|is_queued) && !aborted[present_buffer];
  assign fft_be_sym_valid = |is_readout;
  assign popped = fft_be_sym_valid && be_fft_sym_ready;

  always_comb begin
    fft_be_sym          = '0;
    fft_be_sym.pkt      = info_q[readout_buffer].pkt;
    fft_be_sym.kind     = info_q[readout_buffer].kind;
    fft_be_sym.number   = info_q[readout_buffer].number;
    fft_be_sym.exponent = info_q[readout_buffer].exponent;
    fft_be_sym.buffer   = readout_buffer;
  end

  assign mgr_x_read_size = info_q[readout_buffer].size;

  // Free LTS1 after the last delay read
  assign mgr_x_delay_valid = |is_delay;
  assign mgr_x_delay_buffer = delay_buffer;
  assign mgr_x_delay_size = info_q[delay_buffer].size;
  assign delay_last = ft_fft_delay_req && mgr_x_delay_valid
                    && delay_count_q == (BinWidth + 1)'((NMax >> (3 - int'(mgr_x_delay_size))) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_count_q <= '0;
    end else if (!mgr_x_delay_valid) begin
      delay_count_q <= '0;
    end else if (ft_fft_delay_req) begin
      delay_count_q <= delay_count_q + (BinWidth + 1)'(1);
    end
  end

  // Move owners
  always_comb begin
    owner_d = owner_q;
    for (int b = 0; b < NumBuffers; b++) begin
      unique case (owner_q[b])
        OwnFree: begin
          if (mgr_cap_grant && mgr_cap_grant_buffer == BufIdWidth'(b)) begin
            owner_d[b] = OwnCapture;
          end
        end
        OwnCapture: begin
          if (cap_mgr_buffer == BufIdWidth'(b)) begin
            if (cap_mgr_release) begin
              owner_d[b] = OwnFree;
            end else if (cap_mgr_circ_done) begin
              owner_d[b] = OwnDelay;
            end else if (cap_mgr_window_done) begin
              owner_d[b] = OwnWait;
            end
          end
        end
        OwnDelay: begin
          if (delay_last) begin
            owner_d[b] = OwnFree;
          end
        end
        OwnWait: begin
          if (ctl_eng_start && start_buffer == BufIdWidth'(b)) begin
            owner_d[b] = OwnXform;
          end
        end
        OwnXform: begin
          if (eng_ctl_done) begin
            owner_d[b] = OwnQueued;
          end
        end
        OwnQueued: begin
          if (present && present_buffer == BufIdWidth'(b)) begin
            owner_d[b] = OwnReadout;
          end
        end
        OwnReadout: begin
          if (popped) begin
            owner_d[b] = OwnFree;
          end
        end
        default: owner_d[b] = OwnFree;
      endcase
      if (aborted[b]) begin
        owner_d[b] = OwnFree;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= {NumBuffers{OwnFree}};
    end else begin
      owner_q <= owner_d;
    end
  end

  // Record descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q          <= '0;
      older_q         <= '0;
      engine_buffer_q <= '0;
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (mgr_cap_grant && mgr_cap_grant_buffer == BufIdWidth'(b)) begin
          info_q[b].pkt  <= cap_mgr_pkt;
          info_q[b].size <= cap_mgr_size;
        end
        if (cap_mgr_window_done && cap_mgr_buffer == BufIdWidth'(b)) begin
          info_q[b].kind      <= cap_mgr_kind;
          info_q[b].number    <= cap_mgr_number;
          info_q[b].input_max <= cap_mgr_max;
        end
        if (eng_ctl_done && engine_buffer_q == BufIdWidth'(b)) begin
          info_q[b].exponent <= eng_ctl_exponent;
        end
      end
      if (ctl_eng_start) begin
        engine_buffer_q <= start_buffer;
      end

      // The other buffer is older when it is already further along
      if (cap_mgr_window_done) begin
        older_q <= in_flight[~cap_mgr_buffer] ? ~cap_mgr_buffer : cap_mgr_buffer;
      end
    end
  end

  assign mgr_x_owner = owner_q;
  assign mgr_x_busy  = !(&is_free);

endmodule
