// Equalizer checker

module mgo_eq_chk
  import mgo_pkg::*;
#(
    parameter int CreditWidth = $clog2(EgressToneDepth + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        eq_fft_sym_ready,
    input logic                        eq_seq_symbol_done,
    input logic                        eq_egr_valid,
    // Only the packet and last-tone fields of a tone are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input tone_t                       eq_egr_tone,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NumPktSlots-1:0] eq_egr_pending,
    input logic                        eq_pilot_valid,
    input logic                        eq_fft_rd_valid,
    input logic                        s0_spend,
    input logic                        s1_data,
    input logic                        s1_tone,
    input logic      [CreditWidth-1:0] credit_q,
    input logic      [CreditWidth-1:0] inflight_q,
    input logic                        desc_aborted,
    input logic                        eq_store_rd_en,
    // Only the gain mantissa of a store word is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input est_word_t                   store_eq_rdata
    /* verilator lint_on UNUSEDSIGNAL */
);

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

  // Store word read in the previous cycle
  logic store_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_read_q <= 1'b0;
    end else begin
      store_read_q <= eq_store_rd_en;
    end
  end

  // Data bins of the current descriptor, and those left without their FFT read
  logic pass_data_q;
  logic pass_cut_q;
  logic last_push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_data_q <= 1'b0;
      pass_cut_q  <= 1'b0;
      last_push_q <= 1'b0;
    end else begin
      if (eq_fft_sym_ready) begin
        pass_data_q <= 1'b0;
        pass_cut_q  <= 1'b0;
      end else if (s1_data) begin
        pass_data_q <= 1'b1;
        pass_cut_q  <= pass_cut_q || !eq_fft_rd_valid;
      end
      if (eq_egr_valid) begin
        last_push_q <= eq_egr_tone.last_tone;
      end
    end
  end

  // Credits and tones in flight
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CreditWidth'(EgressToneDepth))
  else $error("mgo_eq_chk: credit count %0d above the egress depth", credit_q);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= CreditWidth'(EgressToneDepth))
  else $error("mgo_eq_chk: %0d tones in flight", inflight_q);

  a_spend_covered :
  assert property (@(posedge clk) disable iff (!rst_n) s0_spend |-> credit_q != '0)
  else $error("mgo_eq_chk: tone issued without a credit");

  a_push_pending :
  assert property (@(posedge clk) disable iff (!rst_n) eq_egr_valid |-> eq_egr_pending[eq_egr_tone.pkt])
  else $error("mgo_eq_chk: pushed tone of packet %0d not marked pending", eq_egr_tone.pkt);

  a_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) s1_tone |=> eq_egr_pending != '0)
  else $error("mgo_eq_chk: issued tone not marked pending");

  // Abort stops issue
  a_no_issue_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) desc_aborted |-> !s1_tone)
  else $error("mgo_eq_chk: tone issued for an aborted packet");

  // Pop and symbol done
  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) eq_fft_sym_ready |=> !eq_fft_sym_ready)
  else $error("mgo_eq_chk: descriptor ready held for two cycles");

  a_done_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n) eq_seq_symbol_done |-> eq_fft_sym_ready)
  else $error("mgo_eq_chk: symbol done without a pop");

  a_pop_drained :
  assert property (@(posedge clk) disable iff (!rst_n) eq_fft_sym_ready |-> inflight_q == '0)
  else $error("mgo_eq_chk: descriptor popped with tones in flight");

  // A gain mantissa of 512 or more keeps a saturated P' at |Z| of 32 or more, far beyond the output range.
  // A pass whose every data bin was read is complete, whenever an abort came
  a_complete_done :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    eq_fft_sym_ready && pass_data_q && !pass_cut_q |-> eq_seq_symbol_done)
  else $error("mgo_eq_chk: pass with every data tone issued popped without symbol done");

  a_complete_last_tone :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    eq_fft_sym_ready && pass_data_q && !pass_cut_q |-> last_push_q)
  else $error("mgo_eq_chk: pass with every data tone issued ended without last_tone");

  a_cut_no_done :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q) eq_seq_symbol_done |-> !pass_cut_q)
  else $error("mgo_eq_chk: symbol done for a pass that left a data tone unread");

  a_cut_no_last_tone :
  assert property (@(posedge clk) disable iff (!rst_n || !run_q)
    eq_egr_valid && eq_egr_tone.last_tone |-> !pass_cut_q)
  else $error("mgo_eq_chk: last_tone on a pass that left a data tone unread");

  a_gain_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_read_q |-> store_eq_rdata.gain_mant == '0 || store_eq_rdata.gain_mant >= 11'd512)
  else $error("mgo_eq_chk: gain mantissa %0d read from the store", store_eq_rdata.gain_mant);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {eq_fft_sym_ready, eq_seq_symbol_done, eq_egr_valid, eq_pilot_valid, eq_fft_rd_valid}
  ))
  else $error("mgo_eq_chk: control output unknown");

endmodule
