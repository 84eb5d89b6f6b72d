// Configuration and APB checker

module mgo_cfg_chk
  import mgo_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic    [RxWindowWidth-1:0] paddr,
    input logic    [ ApbDataWidth-1:0] pwdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic                        ready_q,
    input logic                        hit_tone,
    input logic                        tone_wait_q,
    input logic                        be_cfg_tone_rd_en,
    input logic                        tbl_read,
    input logic                        tbl_write,
    input logic                        seq_cfg_commit_ok,
    input logic                        cfg_x_commit,
    input rx_cfg_t                     cfg_x_active,
    input logic                        cfg_x_soft_reset,
    input irq_t                        irq_status_q,
    input irq_t                        irq_mask_q,
    input logic                        irq
);

  localparam int SoftHoldCycles = 16;

  logic [$clog2(SoftHoldCycles+2)-1:0] soft_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_cycles_q <= '0;
    end else if (!cfg_x_soft_reset) begin
      soft_cycles_q <= '0;
    end else begin
      soft_cycles_q <= soft_cycles_q + 1'b1;
    end
  end

  // Requester side of the APB protocol
  // PENABLE is shared by the four receiver windows, so only an access to this window is checked.
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> $past(
      psel && (!penable || !pready)
  ))
  else $error("mgo_cfg_chk: access phase without a setup phase");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("mgo_cfg_chk: request changed during wait states");

  // Completer side
  a_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready)
  else $error("mgo_cfg_chk: PSLVERR outside the completing cycle");

  a_apb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && ready_q && !pready |=> pready)
  else $error("mgo_cfg_chk: more than one wait state");

  a_apb_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && ready_q |-> (pready == !(hit_tone && !tone_wait_q)))
  else $error("mgo_cfg_chk: access timing differs from its address rule");

  // Tone table port sharing
  a_tone_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_cfg_tone_rd_en |-> !(hit_tone && (tbl_read || tbl_write)))
  else $error("mgo_cfg_chk: host and back end meet on the tone table");

  // Commit rules
  a_commit_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_x_commit |-> seq_cfg_commit_ok)
  else $error("mgo_cfg_chk: commit outside an allowed cycle");

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_x_commit |=> $stable(cfg_x_active))
  else $error("mgo_cfg_chk: active configuration changed without a commit");

  // Soft reset length
  a_soft_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cfg_x_soft_reset
  ) |-> soft_cycles_q == ($bits(
      soft_cycles_q
  ))'(SoftHoldCycles))
  else $error("mgo_cfg_chk: soft reset held for %0d cycles", soft_cycles_q);

  // Interrupt output
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_mask_q))
  else $error("mgo_cfg_chk: irq does not follow status and mask");

endmodule
