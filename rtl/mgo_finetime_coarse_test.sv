// Fine timing coarse coherence and restart test

module mgo_finetime_coarse_test
  import mgo_pkg::*;
#(
    parameter int EnergyWidth = 48,
    parameter int TurnWidth   = 20,
    parameter int MagWidth    = 20,
    parameter int ShiftWidth  = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          head_done,
    input  logic signed [  TurnWidth-1:0] head_angle,
    input  logic        [   MagWidth-1:0] head_magnitude,
    input  logic        [ ShiftWidth-1:0] head_shift,
    input  logic        [EnergyWidth-1:0] head_energy,
    input  logic        [           11:0] head_count,
    input  logic                          head_step,
    input  logic                          head_clip,
    input  logic                          total_done,
    input  logic signed [  TurnWidth-1:0] total_angle,
    input  logic        [   MagWidth-1:0] total_magnitude,
    input  logic        [ ShiftWidth-1:0] total_shift,
    input  logic        [EnergyWidth-1:0] total_energy,
    input  logic        [           15:0] total_count,
    input  logic                          total_step,
    input  logic                          total_clip,
    input  logic                          departed,
    output logic                          decide,
    output logic                          aside,
    output logic                          restart,
    output logic                          kept
);

  localparam int BoundWidth = 20;
  localparam int ScaledWidth = 24;
  localparam int GainFrac = 18;
  localparam int FWidth = ScaledWidth + 2;
  localparam int LogWidth = 13;
  localparam int CountWidth = 16;
  localparam int CodeInWidth = FWidth + 10;
  localparam int DistCodeWidth = TurnWidth;
  localparam int Iterations = 20;
  localparam int FloorTurns = 1 << (TurnWidth - 8);
  localparam int LogLimit = (1 << LogWidth) - 1;

  // 1024 log2(49 (2^20 / 2 pi)^2 / 2) less the code offsets of 2 code'(|delta|) and of the counts
  localparam int BoundOffset = 22848;

  // 1024 log2(25 / 2) plus the code offset of the segment count
  localparam int SpreadOffset = 4755;

  // Segment coherence at least 1/16 below the sum's, in 1024 log2, before the spread rule applies
  localparam int SpreadFloor = 95;

  typedef logic signed [BoundWidth-1:0] bound_t;

  // CORDIC gain times 2^18
  function automatic int cordic_gain();
    real gain;
    gain = 1.0;
    for (int step = 0; step < Iterations; step++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * step));
    end
    return int'(gain * (2.0 ** GainFrac) + 0.5);
  endfunction

  // 1024 (log2(1 + m) - m), which code() leaves out, at the lower end of each of 64 mantissa bins
  function automatic int mantissa_entry(int index);
    real low;
    real high;
    low  = 1024.0 * ($ln(1.0 + real'(index) / 64.0) / $ln(2.0) - real'(index) / 64.0);
    high = 1024.0 * ($ln(1.0 + real'(index + 1) / 64.0) / $ln(2.0) - real'(index + 1) / 64.0);
    return int'($floor((low < high) ? low : high));
  endfunction

  // 1024 log2(1 + 2^(-t/1024)) at the lower end of each bin of 64
  function automatic int sum_entry(int index);
    return int'($floor(1024.0 * $ln(1.0 + 2.0 ** (-real'(index) / 16.0)) / $ln(2.0) + 0.5));
  endfunction

  // 1024 log2(1 - 2^(-d/1024)) at the lower end of each bin of 8. Bins below the floor are never read.
  function automatic int spread_entry(int index);
    if (index * 8 <= SpreadFloor) begin
      return -16384;
    end
    return int'($floor(1024.0 * $ln(1.0 - 2.0 ** (-real'(index) / 128.0)) / $ln(2.0) + 0.5));
  endfunction

  localparam int Gain = cordic_gain();

  logic   [ 6:0] mantissa_table[ 64];
  logic   [10:0] sum_table     [128];
  bound_t        spread_table  [128];

  for (genvar index = 0; index < 64; index++) begin : g_mantissa
    assign mantissa_table[index] = 7'(mantissa_entry(index));
  end

  for (genvar index = 0; index < 128; index++) begin : g_tables
    assign sum_table[index]    = 11'(sum_entry(index));
    assign spread_table[index] = bound_t'(spread_entry(index));
  end

  function automatic logic [FtCodeWidth-1:0] with_mantissa(logic [FtCodeWidth-1:0] code);
    return code + FtCodeWidth'(mantissa_table[code[9:4]]);
  endfunction

  function automatic logic [10:0] sum_term(logic [LogWidth-7:0] index);
    return sum_table[index];
  endfunction

  // Larger of two terms, and the table index and range of their gap
  function automatic bound_t larger_term(bound_t a, logic a_finite, bound_t b, logic b_finite);
    bound_t gap;
    gap = a - b;
    if (a_finite && b_finite) begin
      return (gap < 0) ? b : a;
    end
    return a_finite ? a : b;
  endfunction

  function automatic logic [LogWidth-7:0] gap_index(bound_t gap);
    return (gap < 0) ? (LogWidth - 6)'((-gap) >>> 6) : (LogWidth - 6)'(gap >>> 6);
  endfunction

  function automatic logic gap_far(bound_t gap, logic both_finite);
    return !both_finite || gap >= bound_t'(LogLimit) || gap <= -bound_t'(LogLimit);
  endfunction

  // Bound on 2 code'(|delta|) from the larger term and the gap
  function automatic bound_t sum_bound(bound_t top, logic [LogWidth-7:0] gap, logic far);
    return top + (far ? '0 : bound_t'(sum_term(gap))) + bound_t'(BoundOffset);
  endfunction

  // A distance beyond the floor and, where a term is finite, beyond the bound
  function automatic logic beyond_bound(logic beyond_floor, logic bound_any,
                                        logic [FtCodeWidth-1:0] code, bound_t bound);
    return beyond_floor && (!bound_any || bound_t'({code, 1'b0}) > bound);
  endfunction

  // Coherence stages, shared by the head and the sum one cycle apart
  logic        [            7:1] stage_q;
  logic        [            7:1] side_total_q;
  logic        [   MagWidth-1:0] mag1_q;
  logic        [EnergyWidth-1:0] energy_shifted;
  logic        [ScaledWidth-1:0] scaled1_q;
  logic        [ CountWidth-1:0] count1_q;
  logic        [   MagWidth-1:0] mag2_q;
  logic        [     FWidth-1:0] f2_q;
  logic        [ CountWidth-1:0] count2_q;
  logic        [     FWidth-1:0] f3_q;
  logic        [     FWidth-1:0] excess3_q;
  logic                          above3_q;
  logic        [   MagWidth-1:0] mag3_q;
  logic        [ CountWidth-1:0] count3_q;
  logic        [FtCodeWidth-1:0] f_code;
  logic        [FtCodeWidth-1:0] mag_code;
  logic        [FtCodeWidth-1:0] excess_code;
  logic        [FtCodeWidth-1:0] count_code;
  logic        [FtCodeWidth-1:0] f_code4_q;
  logic        [FtCodeWidth-1:0] mag_code4_q;
  logic        [FtCodeWidth-1:0] excess_code4_q;
  logic        [FtCodeWidth-1:0] count_code4_q;
  logic                          above4_q;
  logic        [FtCodeWidth-1:0] f_code5_q;
  logic        [FtCodeWidth-1:0] mag_code5_q;
  logic        [FtCodeWidth-1:0] excess_code5_q;
  logic        [FtCodeWidth-1:0] count_code5_q;
  logic                          above5_q;
  bound_t                        loss_d;
  logic        [   LogWidth-1:0] loss6_q;
  bound_t                        ratio6_q;
  logic        [FtCodeWidth-1:0] count_code6_q;
  logic                          above6_q;

  // Results per side
  logic        [   LogWidth-1:0] head_loss_q;
  bound_t                        head_gamma_q;
  logic                          head_finite_q;
  logic        [FtCodeWidth-1:0] head_count_code_q;
  logic        [   LogWidth-1:0] total_loss_q;
  bound_t                        total_gamma_q;
  logic                          total_finite_q;
  logic        [FtCodeWidth-1:0] total_count_code_q;

  // Angle distance
  logic signed [  TurnWidth-1:0] prev_angle_q;
  logic signed [  TurnWidth-1:0] delta_q;
  logic        [  TurnWidth-1:0] distance_q;
  logic        [FtCodeWidth-1:0] distance_code;
  logic        [FtCodeWidth-1:0] distance_code_q;
  logic                          beyond_floor_q;
  logic                          head_step_q;
  logic                          head_clip_q;
  logic        [            2:0] angle_stage_q;

  // Distance of the head from the head tested before it
  logic signed [  TurnWidth-1:0] last_angle_q;
  logic signed [  TurnWidth-1:0] pair_delta_q;
  logic        [  TurnWidth-1:0] pair_distance_q;
  logic        [FtCodeWidth-1:0] pair_distance_code;
  logic        [FtCodeWidth-1:0] pair_distance_code_q;
  logic                          pair_beyond_floor_q;

  // Decision
  logic        [            4:1] decide_q;
  bound_t                        x_q;
  bound_t                        y_q;
  bound_t                        z_q;
  logic                          x_finite_q;
  logic                          y_finite_q;
  logic signed [   LogWidth+1:0] loss_gap_d;
  logic signed [   LogWidth+1:0] loss_gap_q;
  logic                          half_aside_q;
  bound_t                        top_q;
  logic        [   LogWidth-7:0] apart_q;
  logic                          apart_far_q;
  bound_t                        spread_q;
  logic                          spread_due_q;
  logic                          z_finite_q;
  bound_t                        z2_q;
  logic                          half_aside2_q;
  bound_t                        bound_q;
  logic                          bound_any_q;
  logic                          spread_aside_q;
  logic                          half_aside3_q;
  bound_t                        apart_d;
  logic                          departs;
  bound_t                        gamma_d;

  // Bound of the pair, from the head's term and the last head's
  bound_t                        last_x_q;
  logic                          last_x_finite_q;
  bound_t                        pair_top_q;
  logic        [   LogWidth-7:0] pair_apart_q;
  logic                          pair_apart_far_q;
  logic                          pair_bound_any_q;
  bound_t                        pair_bound_q;
  bound_t                        pair_apart_d;
  logic                          agrees;
  logic                          departs_unguarded;
  logic                          clip_any;

  // Load a side: the magnitude, the energy at the same shift and the product count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q      <= '0;
      side_total_q <= '0;
    end else if (clear) begin
      stage_q      <= '0;
      side_total_q <= '0;
    end else if (head_done || total_done || stage_q != '0) begin
      stage_q      <= {stage_q[6:1], head_done || total_done};
      side_total_q <= {side_total_q[6:1], total_done};
    end
  end

  assign energy_shifted = total_done ? total_energy >> total_shift : head_energy >> head_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag1_q    <= '0;
      scaled1_q <= '0;
      count1_q  <= '0;
    end else if (head_done || total_done) begin
      mag1_q <= total_done ? total_magnitude : head_magnitude;
      scaled1_q <= (energy_shifted >= EnergyWidth'(1 << ScaledWidth)) ? '1 : ScaledWidth'(energy_shifted);
      count1_q <= total_done ? total_count : CountWidth'(head_count);
    end
  end

  // F = K E on the magnitude's scale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag2_q   <= '0;
      f2_q     <= '0;
      count2_q <= '0;
    end else if (stage_q[1]) begin
      mag2_q <= mag1_q;
      f2_q     <= FWidth'(((ScaledWidth + GainFrac + 1)'(scaled1_q) * (ScaledWidth + GainFrac + 1)'(Gain)) >>
          GainFrac);
      count2_q <= count1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_q      <= '0;
      excess3_q <= '0;
      above3_q  <= 1'b0;
      mag3_q    <= '0;
      count3_q  <= '0;
    end else if (stage_q[2]) begin
      f3_q      <= f2_q;
      excess3_q <= f2_q - FWidth'(mag2_q);
      above3_q  <= f2_q > FWidth'(mag2_q);
      mag3_q    <= mag2_q;
      count3_q  <= count2_q;
    end
  end

  // Codes of 2^10 F, 2^10 m, 2^10 (F - m) and 2^10 n
  mgo_finetime_code #(
      .ValueWidth(CodeInWidth)
  ) u_f_code (
      .value({f3_q, 10'b0}),
      .code (f_code)
  );

  mgo_finetime_code #(
      .ValueWidth(CodeInWidth)
  ) u_mag_code (
      .value({(FWidth - MagWidth)'(0), mag3_q, 10'b0}),
      .code (mag_code)
  );

  mgo_finetime_code #(
      .ValueWidth(CodeInWidth)
  ) u_excess_code (
      .value({excess3_q, 10'b0}),
      .code (excess_code)
  );

  mgo_finetime_code #(
      .ValueWidth(CodeInWidth)
  ) u_count_code (
      .value({(FWidth - CountWidth)'(0), count3_q, 10'b0}),
      .code (count_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_code4_q      <= '0;
      mag_code4_q    <= '0;
      excess_code4_q <= '0;
      count_code4_q  <= '0;
      above4_q       <= 1'b0;
    end else if (stage_q[3]) begin
      f_code4_q      <= f_code;
      mag_code4_q    <= mag_code;
      excess_code4_q <= excess_code;
      count_code4_q  <= count_code;
      above4_q       <= above3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_code5_q      <= '0;
      mag_code5_q    <= '0;
      excess_code5_q <= '0;
      count_code5_q  <= '0;
      above5_q       <= 1'b0;
    end else if (stage_q[4]) begin
      f_code5_q      <= with_mantissa(f_code4_q);
      mag_code5_q    <= with_mantissa(mag_code4_q);
      excess_code5_q <= with_mantissa(excess_code4_q);
      count_code5_q  <= with_mantissa(count_code4_q);
      above5_q       <= above4_q;
    end
  end

  // u = -1024 log2 kappa, then 1024 log2(1 / kappa^2 - 1)
  assign loss_d = bound_t'(f_code5_q) - bound_t'(mag_code5_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss6_q       <= '0;
      ratio6_q      <= '0;
      count_code6_q <= '0;
      above6_q      <= 1'b0;
    end else if (stage_q[5]) begin
      loss6_q <= (loss_d < 0) ? '0 : (loss_d > bound_t'(LogLimit)) ? LogWidth'(LogLimit) : LogWidth'(loss_d);
      ratio6_q <= bound_t'(excess_code5_q) - bound_t'(f_code5_q);
      count_code6_q <= count_code5_q;
      above6_q <= above5_q;
    end
  end

  // 1024 log2(1 / kappa^2 - 1) of the side in the last stage
  assign gamma_d = ratio6_q + bound_t'({loss6_q, 1'b0}) + bound_t'(sum_term(loss6_q[LogWidth-1:6]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_loss_q        <= '0;
      head_gamma_q       <= '0;
      head_finite_q      <= 1'b0;
      head_count_code_q  <= '0;
      total_loss_q       <= '0;
      total_gamma_q      <= '0;
      total_finite_q     <= 1'b0;
      total_count_code_q <= '0;
    end else if (stage_q[6]) begin
      if (side_total_q[6]) begin
        total_loss_q       <= loss6_q;
        total_gamma_q      <= gamma_d;
        total_finite_q     <= above6_q;
        total_count_code_q <= count_code6_q;
      end else begin
        head_loss_q       <= loss6_q;
        head_gamma_q      <= gamma_d;
        head_finite_q     <= above6_q;
        head_count_code_q <= count_code6_q;
      end
    end
  end

  // Angle of the sum from its refresh, then the head's distance from it
  mgo_finetime_code #(
      .ValueWidth(DistCodeWidth)
  ) u_distance_code (
      .value(distance_q),
      .code (distance_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_stage_q <= '0;
    end else if (clear) begin
      angle_stage_q <= '0;
    end else if (head_done || angle_stage_q != '0) begin
      angle_stage_q <= {angle_stage_q[1:0], head_done};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_angle_q    <= '0;
      delta_q         <= '0;
      distance_q      <= '0;
      distance_code_q <= '0;
      beyond_floor_q  <= 1'b0;
      head_step_q     <= 1'b0;
      head_clip_q     <= 1'b0;
    end else begin
      if (total_done) begin
        prev_angle_q <= total_angle;
      end
      if (head_done) begin
        delta_q     <= head_angle - prev_angle_q;
        head_step_q <= head_step;
        head_clip_q <= head_clip;
      end
      if (angle_stage_q[0]) begin
        distance_q <= delta_q[TurnWidth-1] ? TurnWidth'(-delta_q) : TurnWidth'(delta_q);
      end
      if (angle_stage_q[1]) begin
        distance_code_q <= with_mantissa(distance_code);
        beyond_floor_q  <= distance_q > TurnWidth'(FloorTurns);
      end
    end
  end

  // The same distance against the last head tested. That head was kept at the move before this test
  // whenever departed is high, because no other head is tested in between.
  mgo_finetime_code #(
      .ValueWidth(DistCodeWidth)
  ) u_pair_distance_code (
      .value(pair_distance_q),
      .code (pair_distance_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_angle_q         <= '0;
      pair_delta_q         <= '0;
      pair_distance_q      <= '0;
      pair_distance_code_q <= '0;
      pair_beyond_floor_q  <= 1'b0;
    end else begin
      if (head_done) begin
        last_angle_q <= head_angle;
        pair_delta_q <= head_angle - last_angle_q;
      end
      if (angle_stage_q[0]) begin
        pair_distance_q <= pair_delta_q[TurnWidth-1] ? TurnWidth'(-pair_delta_q) :
            TurnWidth'(pair_delta_q);
      end
      if (angle_stage_q[1]) begin
        pair_distance_code_q <= with_mantissa(pair_distance_code);
        pair_beyond_floor_q  <= pair_distance_q > TurnWidth'(FloorTurns);
      end
    end
  end

  // Decide once the head's terms are in, one cycle after the sum's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_q <= '0;
    end else if (clear) begin
      decide_q <= '0;
    end else if ((stage_q[7] && !side_total_q[7]) || decide_q != '0) begin
      decide_q <= {decide_q[3:1], stage_q[7] && !side_total_q[7]};
    end
  end

  // Terms of each side over its count, the head's against the sum's coherence
  assign loss_gap_d = (LogWidth + 2)'(head_loss_q) - (LogWidth + 2)'(total_loss_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q          <= '0;
      y_q          <= '0;
      z_q          <= '0;
      x_finite_q   <= 1'b0;
      y_finite_q   <= 1'b0;
      loss_gap_q   <= '0;
      half_aside_q <= 1'b0;
    end else if (decide_q[1]) begin
      x_q          <= head_gamma_q - bound_t'(head_count_code_q);
      y_q          <= total_gamma_q - bound_t'(total_count_code_q);
      z_q          <= total_gamma_q - bound_t'(head_count_code_q) + bound_t'(SpreadOffset);
      x_finite_q   <= head_finite_q;
      y_finite_q   <= total_finite_q;
      loss_gap_q   <= loss_gap_d;
      half_aside_q <= loss_gap_d > (LogWidth + 2)'(1024);
    end
  end

  // Larger term and the gap between them, and the spread entry of the coherence gap
  assign apart_d = x_q - y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_q         <= '0;
      apart_q       <= '0;
      apart_far_q   <= 1'b0;
      spread_q      <= '0;
      spread_due_q  <= 1'b0;
      z_finite_q    <= 1'b0;
      z2_q          <= '0;
      half_aside2_q <= 1'b0;
      bound_any_q   <= 1'b0;
    end else if (decide_q[2]) begin
      top_q <= larger_term(x_q, x_finite_q, y_q, y_finite_q);
      apart_q <= gap_index(apart_d);
      apart_far_q <= gap_far(apart_d, x_finite_q && y_finite_q);
      spread_q <= spread_table[(loss_gap_q>=(LogWidth+2)'(1024))?7'd127 : 7'(loss_gap_q>>>3)];
      spread_due_q <= loss_gap_q > (LogWidth + 2)'(SpreadFloor);
      z_finite_q <= y_finite_q;
      z2_q <= z_q;
      half_aside2_q <= half_aside_q;
      bound_any_q <= x_finite_q || y_finite_q;
    end
  end

  // Bound on 2 code'(|delta|) and the coherence rules
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q        <= '0;
      spread_aside_q <= 1'b0;
      half_aside3_q  <= 1'b0;
    end else if (decide_q[3]) begin
      bound_q <= sum_bound(top_q, apart_q, apart_far_q);
      spread_aside_q <= spread_due_q && (!z_finite_q || (spread_q <<< 1) > z2_q);
      half_aside3_q <= half_aside2_q;
    end
  end

  // Pair bound from the head's term and the last head's, formed as the bound is from x and y. The
  // last head's term is replaced once stage 2 has read it.
  assign pair_apart_d = x_q - last_x_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_top_q       <= '0;
      pair_apart_q     <= '0;
      pair_apart_far_q <= 1'b0;
      pair_bound_any_q <= 1'b0;
    end else if (decide_q[2]) begin
      pair_top_q <= larger_term(x_q, x_finite_q, last_x_q, last_x_finite_q);
      pair_apart_q <= gap_index(pair_apart_d);
      pair_apart_far_q <= gap_far(pair_apart_d, x_finite_q && last_x_finite_q);
      pair_bound_any_q <= x_finite_q || last_x_finite_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_x_q        <= '0;
      last_x_finite_q <= 1'b0;
      pair_bound_q    <= '0;
    end else if (decide_q[3]) begin
      last_x_q <= x_q;
      last_x_finite_q <= x_finite_q;
      pair_bound_q <= sum_bound(pair_top_q, pair_apart_q, pair_apart_far_q);
    end
  end

  // A departing head restarts the sum unless a gain step lies in it or in the sum. Where a clipped
  // sample lies in it or in the sum, it is kept instead, and restarts only when the head kept at the
  // move before agrees with it.
  assign departs = beyond_bound(beyond_floor_q, bound_any_q, distance_code_q, bound_q);
  assign agrees = departed && !beyond_bound(
      pair_beyond_floor_q, pair_bound_any_q, pair_distance_code_q, pair_bound_q
  );
  assign departs_unguarded = !half_aside3_q && !spread_aside_q && departs && !head_step_q &&
      !total_step;
  assign clip_any = head_clip_q || total_clip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide  <= 1'b0;
      aside   <= 1'b0;
      restart <= 1'b0;
      kept    <= 1'b0;
    end else if (clear) begin
      decide  <= 1'b0;
      aside   <= 1'b0;
      restart <= 1'b0;
      kept    <= 1'b0;
    end else if (decide_q[4] || decide) begin
      decide <= decide_q[4];
      if (decide_q[4]) begin
        aside   <= half_aside3_q || spread_aside_q || (departs && (head_step_q || total_step));
        restart <= departs_unguarded && (!clip_any || agrees);
        kept    <= departs_unguarded && clip_any && !agrees;
      end
    end
  end

endmodule
