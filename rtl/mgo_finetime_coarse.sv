// Fine timing coarse segment line and restart test

module mgo_finetime_coarse
  import mgo_pkg::*;
#(
    parameter int SumWidth  = 48,
    parameter int TurnWidth = 20
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           config_load,
    input  logic                           config_late,
    input  logic        [             8:0] lag,
    input  logic        [             3:0] sp_groups,
    input  logic        [             1:0] sp_span,
    input  logic        [            15:0] sp_threshold,
    input  logic signed [FtLevelWidth-1:0] peak_level,
    input  logic                           level_load,
    input  logic                           product_count,
    input  logic                           move_early,
    input  logic                           range_shift,
    input  logic signed [    SumWidth-1:0] seg_re,
    input  logic signed [    SumWidth-1:0] seg_im,
    input  logic                           refresh_stage,
    input  logic                           refresh_done,
    input  logic signed [   TurnWidth-1:0] refresh_angle,
    input  logic                           refresh_issue,
    output logic                           head_add,
    output logic signed [    SumWidth-1:0] head_re,
    output logic signed [    SumWidth-1:0] head_im,
    output logic                           refresh_start,
    output logic                           total_clear,
    output logic                           withhold
);

  localparam int LineDepth = 5;
  localparam int SegCountWidth = 12;
  localparam int TotalCountWidth = 16;
  localparam int CountCodeWidth = TotalCountWidth + 1 + 10;
  localparam int ThresholdCodeWidth = 22;
  localparam int KappaWidth = 13;
  localparam int IndexWidth = 7;
  localparam int BoundWidth = 20;
  localparam int AngleIterations = 20;
  localparam int VectorLimit = 18;
  localparam int FloorTurns = 1 << (TurnWidth - 8);

  // 1024 log2 of the bound terms that are fixed: 49, (2 pi / 2^20)^2, and the offsets of code()
  localparam int BoundOffset = 23872;
  localparam int LogUnity = 13312;
  localparam int NoSpread = -30000;

  typedef logic signed [BoundWidth-1:0] bound_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
    logic [SegCountWidth-1:0]   count;
  } segment_t;

  // 1024 log2(1 - 2^(-2u/1024)) at the centre of index bin i. Indices below 16 are u itself, the
  // rest take eight bins per octave of u from 16 to 8191.
  function automatic int spread_entry(int index);
    real u;
    int  octave;
    int  step;
    if (index == 0) begin
      return NoSpread;
    end else if (index < 16) begin
      u = real'(index);
    end else if (index < 88) begin
      octave = 4 + (index - 16) / 8;
      step = (index - 16) % 8;
      u = (2.0 ** octave) * (1.0 + (real'(step) + 0.5) / 8.0);
    end else begin
      return 0;
    end
    return int'($floor(1024.0 * $ln(1.0 - 2.0 ** (-2.0 * u / 1024.0)) / $ln(2.0) + 0.5));
  endfunction

  // 1024 (log2(1 + m) - m), which code() leaves out, at the lower end of each of 64 mantissa bins.
  // The smaller end is taken, so the threshold's logarithm and with it kappa are never overestimated.
  function automatic int mantissa_entry(int index);
    real low;
    real high;
    low  = 1024.0 * ($ln(1.0 + real'(index) / 64.0) / $ln(2.0) - real'(index) / 64.0);
    high = 1024.0 * ($ln(1.0 + real'(index + 1) / 64.0) / $ln(2.0) - real'(index + 1) / 64.0);
    return int'($floor((low < high) ? low : high));
  endfunction

  bound_t spread_table[2**IndexWidth];
  logic [6:0] mantissa_table[64];

  for (genvar index = 0; index < 64; index++) begin : g_mantissa
    assign mantissa_table[index] = 7'(mantissa_entry(index));
  end

  for (genvar index = 0; index < 2 ** IndexWidth; index++) begin : g_spread
    assign spread_table[index] = bound_t'(spread_entry(index));
  end

  // Configuration
  logic        [                 2:0] line_len_q;
  logic        [     FtCodeWidth-1:0] threshold_code_q;
  logic        [                 8:0] taps;
  logic        [                10:0] reach;
  logic        [                10:0] lag_wide;
  logic        [     FtCodeWidth-1:0] threshold_code;

  // Segment line and the packet sum state
  segment_t    [       LineDepth-1:0] line_q;
  logic        [       LineDepth-1:0] line_valid_q;
  logic        [   SegCountWidth-1:0] seg_count_q;
  logic        [ TotalCountWidth-1:0] total_count_q;
  logic                               fresh_q;
  logic                               moved_q;
  logic                               move_into;
  logic                               test_begin_q;
  logic                               move_q;
  logic        [       LineDepth-1:0] shift_re_q;
  logic        [       LineDepth-1:0] shift_im_q;
  logic        [       LineDepth-1:0] halve_re_q;
  logic        [       LineDepth-1:0] halve_im_q;
  logic                               fail;
  logic                               test_open;
  logic                               sum_have;

  // Bound
  logic signed [    FtLevelWidth-1:0] level_q;
  logic        [                 1:0] bound_stage_q;
  logic        [   SegCountWidth-1:0] seg_n_q;
  logic        [ TotalCountWidth-1:0] total_n_q;
  logic        [   TotalCountWidth:0] both_n_q;
  logic        [      KappaWidth-1:0] kappa_loss_q;
  logic signed [      BoundWidth-1:0] kappa_loss_d;
  logic        [      IndexWidth-1:0] spread_index;
  logic        [                 3:0] kappa_loss_msb;
  bound_t                             spread_q;
  logic        [     FtCodeWidth-1:0] seg_code;
  logic        [     FtCodeWidth-1:0] total_code;
  logic        [     FtCodeWidth-1:0] both_code;
  logic        [     FtCodeWidth-1:0] seg_code_q;
  logic        [     FtCodeWidth-1:0] total_code_q;
  bound_t                             bound_q;

  // Decision
  logic                               test_done;
  logic                               test_done_copy;
  logic        [     VectorLimit+1:0] test_magnitude;
  logic        [$clog2(SumWidth)-1:0] test_shift;
  logic                               unused_test;
  logic signed [       TurnWidth-1:0] test_angle;
  logic signed [       TurnWidth-1:0] prev_angle_q;
  logic signed [       TurnWidth-1:0] delta_q;
  logic        [       TurnWidth-1:0] distance_q;
  logic        [     FtCodeWidth-1:0] distance_code;
  logic        [     FtCodeWidth-1:0] distance_code_q;
  logic                               beyond_floor_q;
  logic        [                 2:0] decide_stage_q;
  logic                               total_clear_q;

  // Waiting segments: floor((M_sp + W_sp - 2) / L) + 1, from 1 to 5
  assign taps = 9'(sp_groups) << 3;
  assign reach = 11'(taps) + (11'd1 << sp_span) - 11'd2;
  assign lag_wide = 11'(lag);

  mgo_finetime_code #(
      .ValueWidth(ThresholdCodeWidth)
  ) u_threshold_code (
      .value({sp_threshold, 6'b000000}),
      .code (threshold_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_len_q       <= 3'd1;
      threshold_code_q <= '0;
    end else begin
      if (config_load) begin
        threshold_code_q <= threshold_code + FtCodeWidth'(mantissa_table[threshold_code[9:4]]);
      end
      if (config_late) begin
        line_len_q <= 3'd1 + 3'(reach >= lag_wide) + 3'(reach >= (lag_wide << 1)) +
            3'(reach >= (lag_wide << 1) + lag_wide) + 3'(reach >= (lag_wide << 2));
      end
    end
  end

  // Count the products of the open segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_count_q <= '0;
    end else if (clear || move_q) begin
      seg_count_q <= '0;
    end else if (product_count && seg_count_q != '1) begin
      seg_count_q <= seg_count_q + 1'b1;
    end
  end

  // Move the line at a peak. The head leaves into the sum once the line is full, and the first peak
  // of a sum drops its segment.
  assign head_add  = !fresh_q && line_valid_q[0];
  assign head_re   = line_q[0].re;
  assign head_im   = line_q[0].im;
  assign move_into = move_q && head_add;

  // Register the move and the range shift a stage ahead, in one copy per half of each line entry,
  // because a single strobe would drive every line flop. Each copy reads its own state, so synthesis
  // keeps the copies apart. The line halves one cycle after the sums, before anything reads it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_q       <= 1'b0;
      test_begin_q <= 1'b0;
      shift_re_q   <= '0;
      shift_im_q   <= '0;
      halve_re_q   <= '0;
      halve_im_q   <= '0;
    end else begin
      if (move_early || move_q) begin
        move_q <= move_early && !move_q;
      end
      if ((move_early && head_add && sum_have) || test_begin_q) begin
        test_begin_q <= move_early && head_add && sum_have && !test_begin_q;
      end
      for (int copy = 0; copy < LineDepth; copy++) begin
        if ((move_early && !fresh_q) || shift_re_q[copy]) begin
          shift_re_q[copy] <= move_early && !fresh_q && !shift_re_q[copy];
        end
        if ((move_early && !fresh_q) || shift_im_q[copy]) begin
          shift_im_q[copy] <= move_early && !fresh_q && !shift_im_q[copy];
        end
        if (range_shift || halve_re_q[copy]) begin
          halve_re_q[copy] <= range_shift && !halve_re_q[copy];
        end
        if (range_shift || halve_im_q[copy]) begin
          halve_im_q[copy] <= range_shift && !halve_im_q[copy];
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
          if (3'(entry) == line_len_q - 3'd1) begin
            line_q[entry].re    <= seg_re;
            line_q[entry].count <= seg_count_q;
          end else if (entry < LineDepth - 1) begin
            line_q[entry].re    <= line_q[entry+1].re;
            line_q[entry].count <= line_q[entry+1].count;
          end
        end else if (halve_re_q[entry]) begin
          line_q[entry].re <= line_q[entry].re >>> 1;
        end
        if (shift_im_q[entry]) begin
          if (3'(entry) == line_len_q - 3'd1) begin
            line_q[entry].im <= seg_im;
          end else if (entry < LineDepth - 1) begin
            line_q[entry].im <= line_q[entry+1].im;
          end
        end else if (halve_im_q[entry]) begin
          line_q[entry].im <= line_q[entry].im >>> 1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q  <= '0;
      fresh_q       <= 1'b1;
      sum_have      <= 1'b0;
      total_count_q <= '0;
      moved_q       <= 1'b0;
    end else if (clear || fail) begin
      line_valid_q  <= '0;
      fresh_q       <= 1'b1;
      sum_have      <= 1'b0;
      total_count_q <= '0;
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
      if (move_into) begin
        sum_have <= 1'b1;
        total_count_q <= (17'(total_count_q) + 17'(line_q[0].count) > 17'({TotalCountWidth{1'b1}})) ?
            '1 : total_count_q + TotalCountWidth'(line_q[0].count);
      end
    end
  end

  assign refresh_start = refresh_stage && moved_q;

  // Level of the peak at which the segment moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (level_load) begin
      level_q <= peak_level;
    end
  end

  // Form the bound on 2 code(|delta|) while the angles run: 1024 log2(1 / kappa) and the counts,
  // then their codes and the spread entry, then the sum
  assign kappa_loss_d = bound_t'(LogUnity) - bound_t'(threshold_code_q) - bound_t'(level_q);

  always_comb begin
    kappa_loss_msb = '0;
    for (int bit_index = 4; bit_index < KappaWidth; bit_index++) begin
      if (kappa_loss_q[bit_index]) begin
        kappa_loss_msb = 4'(bit_index);
      end
    end
    if (kappa_loss_q < KappaWidth'(16)) begin
      spread_index = IndexWidth'(kappa_loss_q);
    end else begin
      spread_index = IndexWidth'(16) + IndexWidth'({kappa_loss_msb - 4'd4, 3'b000}) +
          IndexWidth'(3'(kappa_loss_q >> (kappa_loss_msb - 4'd3)));
    end
  end

  mgo_finetime_code #(
      .ValueWidth(CountCodeWidth)
  ) u_seg_code (
      .value({5'b00000, seg_n_q, 10'b0}),
      .code (seg_code)
  );

  mgo_finetime_code #(
      .ValueWidth(CountCodeWidth)
  ) u_total_code (
      .value({1'b0, total_n_q, 10'b0}),
      .code (total_code)
  );

  mgo_finetime_code #(
      .ValueWidth(CountCodeWidth)
  ) u_both_code (
      .value({both_n_q, 10'b0}),
      .code (both_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_stage_q <= '0;
    end else if (clear) begin
      bound_stage_q <= '0;
    end else if (test_begin_q || bound_stage_q != '0) begin
      bound_stage_q <= {bound_stage_q[0], test_begin_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_n_q      <= '0;
      total_n_q    <= '0;
      both_n_q     <= '0;
      kappa_loss_q <= '0;
      spread_q     <= '0;
      seg_code_q   <= '0;
      total_code_q <= '0;
      bound_q      <= '0;
    end else begin
      if (test_begin_q) begin
        seg_n_q <= line_q[0].count;
        total_n_q <= total_count_q;
        kappa_loss_q   <= (kappa_loss_d < 0) ? '0 : (kappa_loss_d > bound_t'({KappaWidth{1'b1}})) ? '1 :
            KappaWidth'(kappa_loss_d);
      end
      if (bound_stage_q[0]) begin
        both_n_q <= (TotalCountWidth + 1)'(seg_n_q) + (TotalCountWidth + 1)'(total_n_q);
        seg_code_q <= seg_code;
        total_code_q <= total_code;
        spread_q <= spread_table[spread_index] + bound_t'({kappa_loss_q, 1'b0}) - bound_t'(1024);
      end
      if (bound_stage_q[1]) begin
        bound_q <= spread_q + bound_t'(both_code) - bound_t'(seg_code_q) - bound_t'(total_code_q) +
            bound_t'(BoundOffset);
      end
    end
  end

  // Angle of the moving segment, one cycle ahead of the refresh angle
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_angle_q <= '0;
    end else if (refresh_done) begin
      prev_angle_q <= refresh_angle;
    end
  end

  // Decide in three stages after the segment angle, so the flag is in place before the refresh word
  // reaches the output. The refresh angle finishes one cycle later.
  mgo_finetime_code #(
      .ValueWidth(TurnWidth)
  ) u_distance_code (
      .value(distance_q),
      .code (distance_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_stage_q <= '0;
    end else if (clear) begin
      decide_stage_q <= '0;
    end else if ((test_done && test_open) || decide_stage_q != '0) begin
      decide_stage_q <= {decide_stage_q[1:0], test_done && test_open};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_q         <= '0;
      distance_q      <= '0;
      distance_code_q <= '0;
      beyond_floor_q  <= 1'b0;
    end else begin
      if (test_done && test_open) begin
        delta_q <= test_angle - prev_angle_q;
      end
      if (decide_stage_q[0]) begin
        distance_q <= delta_q[TurnWidth-1] ? TurnWidth'(-delta_q) : TurnWidth'(delta_q);
      end
      if (decide_stage_q[1]) begin
        distance_code_q <= distance_code;
        beyond_floor_q  <= distance_q > TurnWidth'(FloorTurns);
      end
    end
  end

  assign fail = decide_stage_q[2] && beyond_floor_q && bound_t'({distance_code_q, 1'b0}) > bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_open     <= 1'b0;
      withhold      <= 1'b0;
      total_clear_q <= 1'b0;
    end else if (clear) begin
      test_open     <= 1'b0;
      withhold      <= 1'b0;
      total_clear_q <= 1'b0;
    end else begin
      if (test_begin_q) begin
        test_open <= 1'b1;
      end else if (decide_stage_q[2]) begin
        test_open <= 1'b0;
      end
      if (fail) begin
        withhold <= 1'b1;
      end else if (refresh_issue || test_begin_q) begin
        withhold <= 1'b0;
      end
      total_clear_q <= fail;
    end
  end

  assign total_clear = total_clear_q;
  assign unused_test = ^{test_done_copy, test_magnitude, test_shift};

endmodule
