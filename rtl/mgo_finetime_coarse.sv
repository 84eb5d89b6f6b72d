// Fine timing coarse segment line and restart test

module mgo_finetime_coarse
  import mgo_pkg::*;
#(
    parameter int SumWidth   = 48,
    parameter int TurnWidth  = 20,
    parameter int MagWidth   = 20,
    parameter int ShiftWidth = 6
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic                         config_late,
    input  logic        [           8:0] lag,
    input  logic        [           3:0] sp_groups,
    input  logic        [           1:0] sp_span,
    input  logic                         product_count,
    input  logic                         product_step,
    input  logic                         product_clip,
    input  logic                         move_early,
    input  logic                         range_shift,
    input  logic signed [  SumWidth-1:0] seg_re,
    input  logic signed [  SumWidth-1:0] seg_im,
    input  logic        [  SumWidth-1:0] seg_energy,
    input  logic                         refresh_stage,
    input  logic                         refresh_done,
    input  logic signed [ TurnWidth-1:0] refresh_angle,
    input  logic        [  MagWidth-1:0] refresh_magnitude,
    input  logic        [ShiftWidth-1:0] refresh_shift,
    output logic                         head_add,
    output logic signed [  SumWidth-1:0] head_re,
    output logic signed [  SumWidth-1:0] head_im,
    output logic                         refresh_start,
    output logic                         total_clear,
    output logic                         energy_limit
);

  localparam int LineDepth = 5;
  localparam int SegCountWidth = 12;
  localparam int TotalCountWidth = 16;
  localparam int AngleIterations = 20;
  localparam int VectorLimit = 18;
  localparam int EnergyLimit = 46;

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
    logic [SumWidth-1:0]        energy;
    logic [SegCountWidth-1:0]   count;
    logic                       step;
    logic                       clip;
  } segment_t;

  // Configuration
  logic        [                 2:0] line_len_q;
  logic        [                 2:0] line_len_d;
  logic        [                 8:0] taps;
  logic        [                10:0] reach;
  logic        [                10:0] lag_wide;
  logic        [       LineDepth-1:0] tail_d;
  logic        [       LineDepth-1:0] tail_re_q;
  logic        [       LineDepth-1:0] tail_im_q;
  logic        [       LineDepth-1:0] tail_energy_q;

  // Segment line and the packet sum state
  segment_t    [       LineDepth-1:0] line_q;
  logic        [       LineDepth-1:0] line_valid_q;
  logic        [   SegCountWidth-1:0] seg_count_q;
  logic                               seg_step_q;
  logic                               seg_clip_q;
  logic        [ TotalCountWidth-1:0] total_count_q;
  logic        [        SumWidth-1:0] total_energy_q;
  logic                               total_step_q;
  logic                               total_clip_q;
  logic                               departed_q;
  logic                               fresh_q;
  logic                               moved_q;
  logic                               move_into;
  logic                               move_q;
  logic                               sum_have;
  logic        [       LineDepth-1:0] shift_re_q;
  logic        [       LineDepth-1:0] shift_im_q;
  logic        [       LineDepth-1:0] shift_energy_q;
  logic        [       LineDepth-1:0] halve_re_q;
  logic        [       LineDepth-1:0] halve_im_q;
  logic        [       LineDepth-1:0] halve_energy_q;
  logic                               halve_total_q;
  logic                               total_clear_q;

  // Test of the head against the sum
  logic                               tested;
  logic                               test_begin_q;
  logic                               test_open;
  logic                               verdict_q;
  logic                               verdict_aside;
  logic                               verdict_restart;
  logic                               verdict_kept;
  logic                               decide;
  logic                               test_aside;
  logic                               test_restart;
  logic                               test_kept;
  logic                               restart_due;
  logic        [        SumWidth-1:0] head_energy_q;
  logic        [        SumWidth-1:0] total_energy_snap_q;
  logic        [ TotalCountWidth-1:0] total_count_snap_q;
  logic                               test_done;
  logic                               test_done_copy;
  logic        [     VectorLimit+1:0] test_magnitude;
  logic        [$clog2(SumWidth)-1:0] test_shift;
  logic signed [       TurnWidth-1:0] test_angle;
  logic                               unused_test;

  // Waiting segments: floor((M_sp + W_sp - 2) / L) + 1, from 1 to 5
  assign taps = 9'(sp_groups) << 3;
  assign reach = 11'(taps) + (11'd1 << sp_span) - 11'd2;
  assign lag_wide = 11'(lag);
  assign line_len_d = 3'd1 + 3'(reach >= lag_wide) + 3'(reach >= (lag_wide << 1)) +
      3'(reach >= (lag_wide << 1) + lag_wide) + 3'(reach >= (lag_wide << 2));

  always_comb begin
    for (int entry = 0; entry < LineDepth; entry++) begin
      tail_d[entry] = 3'(entry) == line_len_d - 3'd1;
    end
  end

  // Decode the tail place into one copy per part of each entry, because a single select would drive
  // every line flop. A copy loads only when it differs, which keeps synthesis from merging them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_len_q    <= 3'd1;
      tail_re_q     <= 5'd1;
      tail_im_q     <= 5'd1;
      tail_energy_q <= 5'd1;
    end else if (config_late) begin
      line_len_q <= line_len_d;
      for (int entry = 0; entry < LineDepth; entry++) begin
        if (tail_re_q[entry] != tail_d[entry]) begin
          tail_re_q[entry] <= tail_d[entry];
        end
        if (tail_im_q[entry] != tail_d[entry]) begin
          tail_im_q[entry] <= tail_d[entry];
        end
        if (tail_energy_q[entry] != tail_d[entry]) begin
          tail_energy_q[entry] <= tail_d[entry];
        end
      end
    end
  end

  // Count the products of the open segment and note a gain step or a clipped sample among them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_count_q <= '0;
      seg_step_q  <= 1'b0;
      seg_clip_q  <= 1'b0;
    end else if (clear || move_q) begin
      seg_count_q <= '0;
      seg_step_q  <= 1'b0;
      seg_clip_q  <= 1'b0;
    end else if (product_count) begin
      if (seg_count_q != '1) begin
        seg_count_q <= seg_count_q + 1'b1;
      end
      if (product_step) begin
        seg_step_q <= 1'b1;
      end
      if (product_clip) begin
        seg_clip_q <= 1'b1;
      end
    end
  end

  // The head leaves into the sum unless its test set it aside or restarts the sum. The first peak of
  // a sum drops its segment.
  assign verdict_aside = verdict_q && test_aside;
  assign verdict_restart = verdict_q && test_restart;
  assign verdict_kept = verdict_q && test_kept;
  assign head_add = !fresh_q && line_valid_q[0] && !(sum_have && (verdict_aside || verdict_restart));
  assign head_re = line_q[0].re;
  assign head_im = line_q[0].im;
  assign move_into = move_q && head_add;
  assign restart_due = !fresh_q && line_valid_q[0] && sum_have && verdict_restart;

  // Register the move and the range shift a stage ahead, in one copy per part of each line entry,
  // because a single strobe would drive every line flop. Each copy reads its own state, so synthesis
  // keeps the copies apart. The line halves one cycle after the sums, before anything reads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_q         <= 1'b0;
      total_clear_q  <= 1'b0;
      halve_total_q  <= 1'b0;
      shift_re_q     <= '0;
      shift_im_q     <= '0;
      shift_energy_q <= '0;
      halve_re_q     <= '0;
      halve_im_q     <= '0;
      halve_energy_q <= '0;
    end else begin
      if (move_early || move_q) begin
        move_q <= move_early && !move_q;
      end
      if ((move_early && restart_due) || total_clear_q) begin
        total_clear_q <= move_early && restart_due && !total_clear_q;
      end
      if (range_shift || halve_total_q) begin
        halve_total_q <= range_shift && !halve_total_q;
      end
      for (int copy = 0; copy < LineDepth; copy++) begin
        if ((move_early && !fresh_q) || shift_re_q[copy]) begin
          shift_re_q[copy] <= move_early && !fresh_q && !shift_re_q[copy];
        end
        if ((move_early && !fresh_q) || shift_im_q[copy]) begin
          shift_im_q[copy] <= move_early && !fresh_q && !shift_im_q[copy];
        end
        if ((move_early && !fresh_q) || shift_energy_q[copy]) begin
          shift_energy_q[copy] <= move_early && !fresh_q && !shift_energy_q[copy];
        end
        if (range_shift || halve_re_q[copy]) begin
          halve_re_q[copy] <= range_shift && !halve_re_q[copy];
        end
        if (range_shift || halve_im_q[copy]) begin
          halve_im_q[copy] <= range_shift && !halve_im_q[copy];
        end
        if (range_shift || halve_energy_q[copy]) begin
          halve_energy_q[copy] <= range_shift && !halve_energy_q[copy];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int entry = 0; entry < LineDepth; entry++) begin
        if (shift_re_q[entry]) begin
          if (tail_re_q[entry]) begin
            line_q[entry].re    <= seg_re;
            line_q[entry].count <= seg_count_q;
            line_q[entry].step  <= seg_step_q;
            line_q[entry].clip  <= seg_clip_q;
          end else if (entry < LineDepth - 1) begin
            line_q[entry].re    <= line_q[entry+1].re;
            line_q[entry].count <= line_q[entry+1].count;
            line_q[entry].step  <= line_q[entry+1].step;
            line_q[entry].clip  <= line_q[entry+1].clip;
          end
        end else if (halve_re_q[entry]) begin
          line_q[entry].re <= line_q[entry].re >>> 1;
        end
        if (shift_im_q[entry]) begin
          if (tail_im_q[entry]) begin
            line_q[entry].im <= seg_im;
          end else if (entry < LineDepth - 1) begin
            line_q[entry].im <= line_q[entry+1].im;
          end
        end else if (halve_im_q[entry]) begin
          line_q[entry].im <= line_q[entry].im >>> 1;
        end
        if (shift_energy_q[entry]) begin
          if (tail_energy_q[entry]) begin
            line_q[entry].energy <= seg_energy;
          end else if (entry < LineDepth - 1) begin
            line_q[entry].energy <= line_q[entry+1].energy;
          end
        end else if (halve_energy_q[entry]) begin
          line_q[entry].energy <= line_q[entry].energy >> 1;
        end
      end
    end
  end

  // Move the line at a peak. A restart empties it and the sum, and the next peak's segment is dropped.
  // A kept head is remembered until the next move, where the test of the head after it has read it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q  <= '0;
      fresh_q       <= 1'b1;
      sum_have      <= 1'b0;
      total_count_q <= '0;
      total_step_q  <= 1'b0;
      total_clip_q  <= 1'b0;
      departed_q    <= 1'b0;
      moved_q       <= 1'b0;
    end else if (clear || (move_q && restart_due)) begin
      line_valid_q  <= '0;
      fresh_q       <= 1'b1;
      sum_have      <= 1'b0;
      total_count_q <= '0;
      total_step_q  <= 1'b0;
      total_clip_q  <= 1'b0;
      departed_q    <= 1'b0;
      moved_q       <= 1'b0;
    end else begin
      if (move_q) begin
        moved_q <= move_into;
      end
      if (move_q && fresh_q) begin
        fresh_q <= 1'b0;
      end else if (move_q) begin
        for (int entry = 0; entry < LineDepth; entry++) begin
          if (3'(entry) == line_len_q - 3'd1) begin
            line_valid_q[entry] <= 1'b1;
          end else if (entry < LineDepth - 1) begin
            line_valid_q[entry] <= line_valid_q[entry+1];
          end else begin
            line_valid_q[entry] <= 1'b0;
          end
        end
      end
      if (move_q && !fresh_q && line_valid_q[0] && line_q[0].step) begin
        total_step_q <= 1'b1;
      end
      if (move_q && !fresh_q && line_valid_q[0] && line_q[0].clip) begin
        total_clip_q <= 1'b1;
      end
      if (move_q) begin
        departed_q <= !fresh_q && line_valid_q[0] && sum_have && verdict_kept;
      end
      if (move_into) begin
        sum_have <= 1'b1;
        total_count_q <= (17'(total_count_q) + 17'(line_q[0].count) > 17'({TotalCountWidth{1'b1}})) ?
            '1 : total_count_q + TotalCountWidth'(line_q[0].count);
      end
    end
  end

  // Energy of the sum, halved with the line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_energy_q <= '0;
    end else if (clear || (move_q && restart_due)) begin
      total_energy_q <= '0;
    end else if (move_into) begin
      total_energy_q <= total_energy_q + line_q[0].energy;
    end else if (halve_total_q) begin
      total_energy_q <= total_energy_q >> 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_limit <= 1'b0;
    end else if (energy_limit != (total_energy_q[SumWidth-1:EnergyLimit] != '0)) begin
      energy_limit <= total_energy_q[SumWidth-1:EnergyLimit] != '0;
    end
  end

  assign refresh_start = refresh_stage && moved_q;
  assign total_clear = total_clear_q;

  // Test the new head once the move has settled, while the refresh of the same peak runs. Both take
  // the energy in the cycle in which their CORDIC takes the sum.
  assign tested = refresh_stage && !fresh_q && line_valid_q[0] && sum_have;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_begin_q <= 1'b0;
    end else if (clear) begin
      test_begin_q <= 1'b0;
    end else if (tested || test_begin_q) begin
      test_begin_q <= tested && !test_begin_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_energy_q       <= '0;
      total_energy_snap_q <= '0;
      total_count_snap_q  <= '0;
    end else begin
      if (test_begin_q) begin
        head_energy_q <= line_q[0].energy;
      end
      if (refresh_start) begin
        total_energy_snap_q <= total_energy_q;
        total_count_snap_q  <= total_count_q;
      end
    end
  end

  mgo_finetime_angle #(
      .InWidth    (SumWidth),
      .VectorLimit(VectorLimit),
      .AngleWidth (TurnWidth),
      .Iterations (AngleIterations)
  ) u_angle_test (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (test_begin_q),
      .in_re    (line_q[0].re),
      .in_im    (line_q[0].im),
      .done     (test_done),
      .done_copy(test_done_copy),
      .angle    (test_angle),
      .magnitude(test_magnitude),
      .shift    (test_shift)
  );

  mgo_finetime_coarse_test #(
      .EnergyWidth(SumWidth),
      .TurnWidth  (TurnWidth),
      .MagWidth   (MagWidth),
      .ShiftWidth (ShiftWidth)
  ) u_test (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .head_done      (test_done && test_open),
      .head_angle     (test_angle),
      .head_magnitude (test_magnitude),
      .head_shift     (test_shift),
      .head_energy    (head_energy_q),
      .head_count     (line_q[0].count),
      .head_step      (line_q[0].step),
      .head_clip      (line_q[0].clip),
      .total_done     (refresh_done),
      .total_angle    (refresh_angle),
      .total_magnitude(refresh_magnitude),
      .total_shift    (refresh_shift),
      .total_energy   (total_energy_snap_q),
      .total_count    (total_count_snap_q),
      .total_step     (total_step_q),
      .total_clip     (total_clip_q),
      .departed       (departed_q),
      .decide         (decide),
      .aside          (test_aside),
      .restart        (test_restart),
      .kept           (test_kept)
  );

  // Hold the verdict from the test until the move that uses it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_open <= 1'b0;
      verdict_q <= 1'b0;
    end else if (clear) begin
      test_open <= 1'b0;
      verdict_q <= 1'b0;
    end else begin
      if (test_begin_q) begin
        test_open <= 1'b1;
      end else if (decide) begin
        test_open <= 1'b0;
      end
      if (decide) begin
        verdict_q <= 1'b1;
      end else if (move_q) begin
        verdict_q <= 1'b0;
      end
    end
  end

  assign unused_test = ^{test_done_copy};

endmodule
