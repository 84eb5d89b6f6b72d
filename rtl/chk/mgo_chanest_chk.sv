// Channel estimator checker

module mgo_chanest_chk
  import mgo_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input fft_size_e cfg_ce_size,
    input logic      fft_ce_sym_valid,
    input logic      ce_fft_sym_ready,
    // Only the kind of the descriptor is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_desc_t fft_ce_sym,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      ce_fft_rd_valid,
    input bin_t      ce_fft_rd_bin,
    input logic      ce_cfg_tone_rd_en,
    input logic      ce_store_wr_en,
    input logic      ce_eq_lts_valid,
    input logic      ce_x_busy
);

  // Every property looks at one clock edge only, with the previous cycle held in flops on the
  // unit's reset. The unit clock is gated, so a property that spans edges could start before a
  // reset and end after it.
  logic [BinWidth:0] writes_q;
  logic              report_q;
  logic              read_q;
  logic              write_q;

  // Count store writes of the current pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (ce_fft_sym_ready) begin
      writes_q <= '0;
    end else if (ce_store_wr_en) begin
      writes_q <= writes_q + 1'b1;
    end
  end

  // Report, read and write of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
      read_q   <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      report_q <= ce_eq_lts_valid;
      read_q   <= ce_fft_rd_valid;
      write_q  <= ce_store_wr_en;
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ce_fft_sym_ready,
        ce_fft_rd_valid,
        ce_cfg_tone_rd_en,
        ce_store_wr_en,
        ce_eq_lts_valid,
        ce_x_busy
      }
  ))
  else $error("mgo_chanest_chk: unknown control output");

  // Release and report
  a_release_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ce_fft_sym_ready |-> fft_ce_sym_valid)
  else $error("mgo_chanest_chk: descriptor released while none is presented");

  a_report_then_release :
  assert property (@(posedge clk) disable iff (!rst_n) report_q |-> ce_fft_sym_ready)
  else $error("mgo_chanest_chk: release does not follow the report");

  a_release_after_report :
  assert property (@(posedge clk) disable iff (!rst_n) ce_fft_sym_ready |-> report_q)
  else $error("mgo_chanest_chk: release without a report");

  a_store_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce_eq_lts_valid |-> !ce_store_wr_en && writes_q == (BinWidth + 1)'(128 << cfg_ce_size))
  else $error("mgo_chanest_chk: report before every bin was written");

  // Ownership and the read and write rates
  a_lts_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    fft_ce_sym_valid && ce_x_busy |-> fft_ce_sym.kind == SymLts)
  else $error("mgo_chanest_chk: data descriptor routed to the estimator");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce_fft_rd_valid |-> ce_x_busy && fft_ce_sym_valid && ce_cfg_tone_rd_en)
  else $error("mgo_chanest_chk: buffer read without ownership");

  a_bin_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ce_fft_rd_valid |-> (BinWidth + 1)'(ce_fft_rd_bin) < (BinWidth + 1)'(128 << cfg_ce_size))
  else $error("mgo_chanest_chk: bin outside the transform");

  a_read_every_other :
  assert property (@(posedge clk) disable iff (!rst_n) ce_fft_rd_valid |-> !read_q)
  else $error("mgo_chanest_chk: reads in consecutive cycles");

  a_write_every_other :
  assert property (@(posedge clk) disable iff (!rst_n) ce_store_wr_en |-> !write_q)
  else $error("mgo_chanest_chk: store writes in consecutive cycles");

  a_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ce_store_wr_en |-> ce_x_busy)
  else $error("mgo_chanest_chk: store written while idle");

endmodule
