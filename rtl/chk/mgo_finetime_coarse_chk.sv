// Fine timing coarse line and restart test checker
module mgo_finetime_coarse_chk #(
    parameter  int SumWidth      = 48,
    parameter  int LineDepth     = 5,
    parameter  int SegCountWidth = 12,
    localparam int EntryWidth    = 3 * SumWidth + SegCountWidth + 2
) (
    input logic                                   clk,
    // The reset clears the checker flops and disables the properties, so it is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                   clear,
    input logic        [LineDepth*EntryWidth-1:0] line,
    input logic        [           LineDepth-1:0] line_valid,
    input logic                                   fresh,
    input logic                                   sum_have,
    input logic                                   move,
    input logic                                   shifting,
    input logic                                   test_begin,
    input logic                                   test_open,
    input logic                                   verdict,
    input logic                                   verdict_aside,
    input logic                                   verdict_restart,
    input logic                                   verdict_kept,
    input logic                                   departs,
    input logic                                   moved,
    input logic                                   refresh_start,
    input logic        [                    15:0] total_count,
    input logic        [            SumWidth-1:0] total_energy,
    input logic                                   total_step,
    input logic                                   total_clip,
    input logic                                   departed,
    input logic signed [            SumWidth-1:0] total_re,
    input logic signed [            SumWidth-1:0] total_im,
    input logic                                   total_clear
);

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
    logic [SumWidth-1:0]        energy;
    logic [SegCountWidth-1:0]   count;
    logic                       step;
    logic                       clip;
  } segment_t;

  localparam int SegmentWidth = $bits(segment_t);

  if (SegmentWidth != EntryWidth) begin : g_entry_check
    $fatal(
        1, "mgo_finetime_coarse_chk: line entry of %0d bits, port of %0d", SegmentWidth, EntryWidth
    );
  end

  segment_t                 entry_of      [LineDepth];
  logic     [LineDepth-1:0] bounded;
  logic                     total_bounded;

  function automatic logic [SumWidth:0] slack(logic [15:0] count);
    return {(SumWidth + 1 - 18)'(0), {count, 2'b00}} + (SumWidth + 1)'(4);
  endfunction

  function automatic logic [SumWidth:0] magnitude(logic signed [SumWidth-1:0] value);
    return value < 0 ? -(SumWidth + 1)'(signed'(value)) : (SumWidth + 1)'(value);
  endfunction

  // Check that an energy bounds both parts of its sum, within the floor of each scaled product and square
  function automatic logic covers(logic [SumWidth-1:0] energy, logic [15:0] count,
                                  logic signed [SumWidth-1:0] re, logic signed [SumWidth-1:0] im);
    return (SumWidth + 1)'(energy) + slack(count) >= magnitude(re) &&
        (SumWidth + 1)'(energy) + slack(count) >= magnitude(im);
  endfunction

  always_comb begin
    for (int index = 0; index < LineDepth; index++) begin
      entry_of[index] = line[index*EntryWidth+:EntryWidth];
      bounded[index] = !line_valid[index] ||
          (covers(entry_of[index].energy, 16'(entry_of[index].count), entry_of[index].re,
                  entry_of[index].im) && !entry_of[index].energy[SumWidth-1]);
    end
    total_bounded = !sum_have || covers(total_energy, total_count, total_re, total_im);
  end

  a_energy_bounds_line :
  assert property (@(posedge clk) disable iff (!rst_n) !move |-> bounded == '1)
  else $error("mgo_finetime_coarse_chk: line energies %b below their parts", ~bounded);

  a_energy_bounds_total :
  assert property (@(posedge clk) disable iff (!rst_n) !move && !$past(move) |-> total_bounded)
  else $error("mgo_finetime_coarse_chk: sum energy %0d below its parts", total_energy);

  // The test takes the head after the line has settled, and its verdict is in before the next move
  a_test_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n) test_begin |-> !shifting && !move)
  else $error("mgo_finetime_coarse_chk: head tested while the line shifts");

  a_verdict_at_move :
  assert property (@(posedge clk) disable iff (!rst_n)
    move && !fresh && line_valid[0] && sum_have |-> verdict && !test_open)
  else $error("mgo_finetime_coarse_chk: head moved into the sum without a verdict");

  // A set-aside keeps the sum, its energy and the full line, and makes no refresh
  a_aside_keeps :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    move && !fresh && line_valid[0] && sum_have && verdict_aside |=>
      !moved && $stable(
      total_count
  ) && $stable(
      total_energy
  ) && line_valid == $past(
      line_valid
  ) && sum_have)
  else $error("mgo_finetime_coarse_chk: set-aside changed the sum");

  // A restart empties the sum, its energy, its flags and the line, and makes no refresh
  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    move && !fresh && line_valid[0] && sum_have && verdict_restart |->
      total_clear ##1 (!moved && !sum_have && line_valid == '0 && fresh && total_count == '0 &&
      total_energy == '0 && !total_step && !total_clip && !departed && total_re == '0 && total_im == '0))
  else $error("mgo_finetime_coarse_chk: restart left part of the sum");

  a_verdict_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    verdict |-> !(verdict_aside && verdict_restart) && !(verdict_aside && verdict_kept) &&
      !(verdict_restart && verdict_kept))
  else $error("mgo_finetime_coarse_chk: more than one verdict for the head");

  a_refresh_after_add :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_start |-> moved && sum_have)
  else $error("mgo_finetime_coarse_chk: refresh without an added segment");

  // Verdicts at the move that uses them, on the head and the flags that the test read, and last
  // cycle's values
  logic tested_move;
  logic restart_move;
  logic kept_move;
  logic head_clip;
  logic head_step;
  logic past_valid_q;
  logic past_clear_q;
  logic past_move_q;
  logic past_kept_move_q;
  logic past_restart_move_q;
  logic past_departed_q;
  logic past_total_clip_q;

  assign tested_move = move && !fresh && line_valid[0] && sum_have;
  assign restart_move = tested_move && verdict_restart;
  assign kept_move = tested_move && verdict_kept;
  assign head_clip = entry_of[0].clip;
  assign head_step = entry_of[0].step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q        <= 1'b0;
      past_clear_q        <= 1'b0;
      past_move_q         <= 1'b0;
      past_kept_move_q    <= 1'b0;
      past_restart_move_q <= 1'b0;
      past_departed_q     <= 1'b0;
      past_total_clip_q   <= 1'b0;
    end else begin
      past_valid_q        <= 1'b1;
      past_clear_q        <= clear;
      past_move_q         <= move;
      past_kept_move_q    <= kept_move;
      past_restart_move_q <= restart_move;
      past_departed_q     <= departed;
      past_total_clip_q   <= total_clip;
    end
  end

  a_restart_clipped_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_move |-> !(head_clip || total_clip) || departed)
  else $error("mgo_finetime_coarse_chk: restart on clipped samples without a kept head before it");

  a_kept_departs :
  assert property (@(posedge clk) disable iff (!rst_n)
    kept_move |-> departs && !head_step && !total_step && (head_clip || total_clip))
  else $error("mgo_finetime_coarse_chk: head kept without a clipped departure");

  a_departed_after_kept :
  assert property (@(posedge clk) disable iff (!rst_n || clear) move |=> departed == past_kept_move_q)
  else $error("mgo_finetime_coarse_chk: kept head not remembered exactly until the next move");

  a_departed_held :
  assert property (@(posedge clk) disable iff (!rst_n) !move && !clear |=> $stable(departed))
  else $error("mgo_finetime_coarse_chk: kept head memory changed between moves");

  a_departed_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !departed)
  else $error("mgo_finetime_coarse_chk: kept head memory survived a clear");

  a_clip_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) total_clip && !clear && !restart_move |=> total_clip)
  else $error("mgo_finetime_coarse_chk: sum clip flag fell without a restart or a clear");

  // The same properties in one expression each for the formal tools
  f_restart_clipped_pair :
  assert property (@(posedge clk) !rst_n || !restart_move || !(head_clip || total_clip) || departed);

  f_kept_departs :
  assert property (@(posedge clk) !rst_n || !kept_move ||
      (departs && !head_step && !total_step && (head_clip || total_clip)));

  f_verdict_exclusive :
  assert property (@(posedge clk) !rst_n || !verdict ||
      (!(verdict_aside && verdict_restart) && !(verdict_aside && verdict_kept) &&
       !(verdict_restart && verdict_kept)));

  f_departed :
  assert property (@(posedge clk) !rst_n || !past_valid_q ||
      departed == (!past_clear_q && (past_move_q ? past_kept_move_q : past_departed_q)));

  f_clip_sticky :
  assert property (@(posedge clk) !rst_n || !past_total_clip_q || total_clip || past_clear_q ||
      past_restart_move_q);

endmodule
