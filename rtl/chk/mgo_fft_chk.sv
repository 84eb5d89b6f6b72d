// FFT unit checker
module mgo_fft_chk
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             seq_fft_circ_start,
    input logic                             seq_fft_abort,
    input pkt_id_t                          seq_fft_abort_pkt,
    input logic                             fft_seq_overrun,
    input logic                             fft_seq_lts_done,
    input logic                             fft_seq_window_done,
    input logic                             ft_fft_delay_req,
    input logic                             fft_be_sym_valid,
    input logic                             be_fft_sym_ready,
    input sym_desc_t                        fft_be_sym,
    input logic                             be_fft_rd_valid,
    input logic       [BufIdWidth-1:0]      be_fft_rd_buffer,
    input logic                             fft_x_busy,
    input buf_owner_e [NumBuffers-1:0]      mgr_x_owner,
    input pkt_id_t    [NumBuffers-1:0]      mgr_x_pkt,
    input logic                             mgr_cap_grant,
    input logic       [BufIdWidth-1:0]      mgr_cap_grant_buffer,
    input logic                             mgr_x_delay_valid,
    input logic       [BufIdWidth-1:0]      mgr_x_engine_buffer,
    input logic                             cap_wr_valid,
    input logic       [BufIdWidth-1:0]      cap_wr_buffer,
    input logic       [           1:0]      eng_bank_ce,
    input logic       [           1:0]      eng_bank_we,
    input logic                             eng_read_issue,
    input logic                             eng_write_issue,
    input logic       [  Log2NMax-2:0]      eng_word_a,
    input logic       [  Log2NMax-2:0]      eng_word_b,
    input logic       [NumBuffers-1:0][1:0] bank_ce,
    input logic       [NumBuffers-1:0][1:0] bank_we
);

  logic    [NumBuffers-1:0] granted;
  logic    [NumBuffers-1:0] writable;
  logic    [NumBuffers-1:0] owned;
  logic    [NumBuffers-1:0] reader;
  logic    [NumBuffers-1:0] aborted_left;
  logic                     abort_q;
  logic                     eng_pair_split;
  pkt_id_t                  abort_pkt_q;

  // Classify each buffer
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      granted[b] = mgr_cap_grant && mgr_cap_grant_buffer == BufIdWidth'(b);
      writable[b] = mgr_x_owner[b] == OwnCapture || mgr_x_owner[b] == OwnXform || granted[b];
      owned[b] = mgr_x_owner[b] != OwnFree || granted[b];
      reader[b] = mgr_x_owner[b] == OwnDelay || mgr_x_owner[b] == OwnReadout;
      aborted_left[b] = abort_q && mgr_x_pkt[b] == abort_pkt_q && mgr_x_owner[b] != OwnFree
                      && mgr_x_owner[b] != OwnReadout;
    end
  end

  // Words of an engine pair must lie in different banks
  assign eng_pair_split = (^eng_word_a) != (^eng_word_b);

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

  // Remember the last abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q     <= 1'b0;
      abort_pkt_q <= '0;
    end else begin
      abort_q     <= seq_fft_abort;
      abort_pkt_q <= seq_fft_abort_pkt;
    end
  end

`ifdef FORMAL
  // Ownership invariants as immediate assertions for the formal tools
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumBuffers; b++) begin
        for (int k = 0; k < 2; k++) begin
          assert (!(bank_ce[b][k] && bank_we[b][k]) || (writable[b] && !reader[b]));
          assert (!bank_ce[b][k] || owned[b]);
        end
      end
      assert (!(mgr_x_owner[0] == OwnXform && mgr_x_owner[1] == OwnXform));
      assert (!(mgr_x_owner[0] == OwnReadout && mgr_x_owner[1] == OwnReadout));
      assert (!(|eng_bank_ce) || mgr_x_owner[mgr_x_engine_buffer] == OwnXform);
      assert (!eng_read_issue || eng_pair_split);
      assert (!(eng_read_issue && eng_write_issue));
      assert (!(|aborted_left));
    end
  end
`else
  // Ownership of every bank access
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar k = 0; k < 2; k++) begin : g_bank
      a_write_owned :
      assert property (@(posedge clk) disable iff (!rst_n) bank_ce[b][k] && bank_we[b][k] |-> writable[b])
      else $error("mgo_fft_chk: buffer %0d written while owned by %s", b, mgr_x_owner[b].name());

      a_write_not_read :
      assert property (@(posedge clk) disable iff (!rst_n) bank_ce[b][k] && bank_we[b][k] |-> !reader[b])
      else $error("mgo_fft_chk: buffer %0d written while a reader owns it", b);

      a_access_owned :
      assert property (@(posedge clk) disable iff (!rst_n) bank_ce[b][k] |-> owned[b])
      else $error("mgo_fft_chk: free buffer %0d enabled", b);

      a_idle_no_enable :
      assert property (@(posedge clk) disable iff (!rst_n) !fft_x_busy && !mgr_cap_grant |-> !bank_ce[b][k])
      else $error("mgo_fft_chk: bank enabled with no work");
    end
  end

  // At most one buffer in each exclusive role
  a_one_xform :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {mgr_x_owner[1] == OwnXform, mgr_x_owner[0] == OwnXform}
  ) <= 1)
  else $error("mgo_fft_chk: two buffers in transform");

  a_one_readout :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {mgr_x_owner[1] == OwnReadout, mgr_x_owner[0] == OwnReadout}
  ) <= 1)
  else $error("mgo_fft_chk: two buffers in readout");

  a_one_delay :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {mgr_x_owner[1] == OwnDelay, mgr_x_owner[0] == OwnDelay}
  ) <= 1)
  else $error("mgo_fft_chk: two buffers in delay read");

  // Requesters use only what they own
  a_capture_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_wr_valid |-> mgr_x_owner[cap_wr_buffer] == OwnCapture || granted[cap_wr_buffer])
  else $error("mgo_fft_chk: capture write to a buffer it does not own");

  a_engine_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|eng_bank_ce) |-> mgr_x_owner[mgr_x_engine_buffer] == OwnXform)
  else $error("mgo_fft_chk: engine access outside transform");

  a_delay_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ft_fft_delay_req |-> mgr_x_delay_valid)
  else $error("mgo_fft_chk: delay read with no LTS1 buffer");

  a_readout_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      be_fft_rd_valid |-> fft_be_sym_valid && be_fft_rd_buffer == fft_be_sym.buffer)
  else $error("mgo_fft_chk: readout of a buffer that is not presented");

  // Check the engine bank schedule
  a_engine_both_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_bank_ce inside {2'b00, 2'b11} && eng_bank_we inside {2'b00, 2'b11})
  else $error("mgo_fft_chk: engine access to one bank only");

  a_engine_pair_split :
  assert property (@(posedge clk) disable iff (!rst_n) eng_read_issue |-> eng_pair_split)
  else $error("mgo_fft_chk: engine word pair in one bank");

  a_engine_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_read_issue && eng_write_issue))
  else $error("mgo_fft_chk: engine read and write in one cycle");

  a_engine_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) eng_read_issue |=> !eng_read_issue)
  else $error("mgo_fft_chk: engine reads in consecutive cycles");

  // Descriptor handshake
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
      fft_be_sym_valid && !be_fft_sym_ready |=> fft_be_sym_valid && $stable(
      fft_be_sym
  ))
  else $error("mgo_fft_chk: descriptor withdrawn or changed before ready");

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) be_fft_sym_ready |-> fft_be_sym_valid)
  else $error("mgo_fft_chk: symbol ready without a descriptor");

  // Abort frees the packet's buffers by the next cycle, well inside the 16-cycle bound
  a_abort_frees :
  assert property (@(posedge clk) disable iff (!rst_n) !(|aborted_left))
  else $error("mgo_fft_chk: abort of packet %0d left buffers", abort_pkt_q);

  // One-cycle pulses
  a_overrun_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fft_seq_overrun |=> !fft_seq_overrun)
  else $error("mgo_fft_chk: overrun wider than one cycle");

  a_lts_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fft_seq_lts_done |=> !fft_seq_lts_done)
  else $error("mgo_fft_chk: LTS done wider than one cycle");

  a_window_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) fft_seq_window_done |=> !fft_seq_window_done)
  else $error("mgo_fft_chk: window done wider than one cycle");

  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_fft_circ_start, seq_fft_abort}
  ))
  else $error("mgo_fft_chk: control input unknown");

`endif

endmodule
