// Detector DC estimate checker

module mgo_detect_dc_chk
  import mgo_pkg::*;
#(
    parameter int BlockLog2 = 9
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sample_valid,
    input logic                    busy,
    input logic                    take,
    input logic                    gain_busy,
    input logic                    step_hold_q,
    input logic                    step_en,
    input logic                    step_hold,
    input logic                    quiet,
    input logic                    reload,
    input logic                    reload_fresh,
    input logic                    taken_block,
    input logic                    estimate_valid,
    input logic                    fresh_ready,
    input logic                    window_open_q,
    input logic                    fresh_valid_q,
    input logic                    fresh_latch,
    input logic                    fresh_ok,
    input logic    [BlockLog2-1:0] count_q,
    input logic    [BlockLog2+1:0] window_length,
    input cplx16_t                 fresh_q
);

  // Remember the fresh mean and whether a latch may have changed it
  cplx16_t fresh_seen_q;
  logic    latch_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_seen_q <= '0;
      latch_seen_q <= 1'b0;
    end else begin
      fresh_seen_q <= fresh_q;
      latch_seen_q <= fresh_latch && fresh_ok;
    end
  end

  a_fresh_reload_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload && reload_fresh |-> window_open_q && fresh_valid_q)
  else $error("mgo_detect_dc_chk: reload from a fresh mean that is not stored in an open window");

  // No block store falls inside an open reload window, so a stored fresh mean implies a valid block
  // estimate at every take, and the held source agrees with the reload source
  a_fresh_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take && fresh_ready |-> estimate_valid)
  else $error("mgo_detect_dc_chk: take with a fresh mean stored but no block estimate");

  a_reload_taken_block :
  assert property (@(posedge clk) disable iff (!rst_n) reload |-> taken_block)
  else $error("mgo_detect_dc_chk: reload after a take of the blocker's own estimate");

  // Remember the take flag and whether a take may have changed it
  logic taken_seen_q;
  logic take_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_seen_q <= 1'b0;
      take_seen_q  <= 1'b0;
    end else begin
      taken_seen_q <= taken_block;
      take_seen_q  <= take;
    end
  end

  a_taken_block_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) taken_block != taken_seen_q |-> take_seen_q)
  else $error("mgo_detect_dc_chk: block take flag changed without a take");

  a_fresh_changes_at_latch :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q != fresh_seen_q |-> latch_seen_q)
  else $error("mgo_detect_dc_chk: fresh mean changed outside its latch");

  a_fresh_latch_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_latch |-> window_open_q && quiet)
  else $error("mgo_detect_dc_chk: fresh mean latched outside an open window");

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && window_open_q |-> (BlockLog2 + 2)'(count_q) < window_length)
  else $error("mgo_detect_dc_chk: reload window open past %0d quiet samples", window_length);

  // The step flag records a busy cycle since the last strobe, whether or not a strobe saw it
  logic step_seen_q;
  logic busy_strobe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_seen_q   <= 1'b0;
      busy_strobe_q <= 1'b0;
    end else begin
      if (gain_busy) begin
        step_seen_q <= 1'b1;
      end else if (sample_valid) begin
        step_seen_q <= 1'b0;
      end
      if (sample_valid) begin
        busy_strobe_q <= gain_busy;
      end
    end
  end

  a_step_flag :
  assert property (@(posedge clk) disable iff (!rst_n) step_hold_q == step_seen_q)
  else $error("mgo_detect_dc_chk: gain step flag %0b, expected %0b", step_hold_q, step_seen_q);

  a_step_gate_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !gain_busy && !step_hold_q |-> !step_en)
  else $error("mgo_detect_dc_chk: gain step gate open with no step");

  a_step_hold_busy :
  assert property (@(posedge clk) disable iff (!rst_n) step_hold |-> busy)
  else $error("mgo_detect_dc_chk: quiet sample held through a gain step");

  // Holds after the busy time, the second with no strobe inside it (AGC_TIME.SETTLE 0 at a slow rate)
  c_step_hold_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample_valid && busy && !gain_busy && step_hold_q);

  c_step_hold_unstrobed :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample_valid && busy && !gain_busy && step_hold_q && !busy_strobe_q);

  a_window_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {window_open_q, fresh_valid_q, reload_fresh}
  ))
  else $error("mgo_detect_dc_chk: unknown reload window state");

endmodule
