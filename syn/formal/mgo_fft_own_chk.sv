// FFT buffer ownership checker

module mgo_fft_own_chk
  import mgo_pkg::*;
  import mgo_fft_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input buf_owner_e [NumBuffers-1:0] owner_q,
    input logic                        mgr_cap_grant,
    input logic       [BufIdWidth-1:0] mgr_cap_grant_buffer,
    input logic                        cap_wr_valid,
    input logic       [BufIdWidth-1:0] cap_wr_buffer,
    input logic                        fft_be_sym_valid,
    input logic                        be_fft_sym_ready,
    input sym_desc_t                   fft_be_sym
);

  logic      [NumBuffers-1:0] legal;
  logic      [NumBuffers-1:0] presented;
  logic      [NumBuffers-1:0] presented_q;
  logic                       capture_owned;
  logic                       desc_held_q;
  sym_desc_t                  desc_q;

  // Classify each buffer
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      legal[b]     = owner_q[b] inside {OwnFree, OwnCapture, OwnDelay, OwnWait, OwnXform, OwnQueued,
                                        OwnReadout};
      presented[b] = owner_q[b] == OwnReadout;
    end
  end

  assign capture_owned = owner_q[cap_wr_buffer] == OwnCapture
                       || (mgr_cap_grant && mgr_cap_grant_buffer == cap_wr_buffer);

  // Remember what the consumer holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented_q <= '0;
      desc_held_q <= 1'b0;
      desc_q      <= '0;
    end else begin
      presented_q <= presented & {NumBuffers{!be_fft_sym_ready}};
      desc_held_q <= fft_be_sym_valid && !be_fft_sym_ready;
      desc_q      <= fft_be_sym;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumBuffers; b++) begin
        assert (legal[b]);
        assert (!presented_q[b] || presented[b]);
      end
      f_one_delay : assert (!(owner_q[0] == OwnDelay && owner_q[1] == OwnDelay));
      f_capture_owned : assert (!cap_wr_valid || capture_owned);
      f_desc_held : assert (!desc_held_q || (fft_be_sym_valid && fft_be_sym == desc_q));
    end
  end
`else
  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    a_owner_legal :
    assert property (@(posedge clk) disable iff (!rst_n) legal[b])
    else $error("mgo_fft_own_chk: buffer %0d has owner code %0d", b, owner_q[b]);

    a_presented_kept :
    assert property (@(posedge clk) disable iff (!rst_n) presented_q[b] |-> presented[b])
    else $error("mgo_fft_own_chk: buffer %0d taken from the consumer before it finished", b);
  end

  a_one_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(owner_q[0] == OwnDelay && owner_q[1] == OwnDelay))
  else $error("mgo_fft_own_chk: two buffers in delay read");

  a_capture_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cap_wr_valid |-> capture_owned)
  else $error("mgo_fft_own_chk: capture write to buffer %0d that it does not own", cap_wr_buffer);

  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_held_q |-> fft_be_sym_valid && fft_be_sym == desc_q)
  else $error("mgo_fft_own_chk: descriptor changed before ready");
`endif

endmodule
