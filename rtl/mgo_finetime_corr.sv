// Fine timing correlator

module mgo_finetime_corr
  import mgo_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic                              sample_valid,
    input  dsample_t                          sample,
    input  logic                              a_cand,
    input  logic                              b_cand,
    input  logic          [              6:0] sp_count,
    input  logic          [              6:0] lts_count,
    input  logic          [             15:0] sp_threshold,
    input  logic          [             15:0] lts_threshold,
    input  logic          [             15:0] cand_threshold,
    input  tap_t          [      NumTaps-1:0] sp_taps,
    input  tap_t          [      NumTaps-1:0] lts_taps,
    input  tap_t          [      NumTaps-1:0] cand_taps,
    input  logic          [FtEnergyWidth-1:0] cand_energy,
    input  logic                              cand_load,
    input  logic                              sp_tested,
    input  logic                              lts_tested,
    output logic                              cand_ready,
    output logic                              res_valid,
    output logic                              res_raw_valid,
    output sample_index_t                     res_index,
    output logic                              res_line,
    output logic                              sp_valid,
    output logic          [ FtPowerWidth-1:0] sp_power,
    output logic          [ FtPowerWidth-1:0] sp_limit,
    output logic signed   [ FtLevelWidth-1:0] sp_level,
    output logic                              sp_above,
    output logic                              sp_strong,
    output logic          [  FtCodeWidth-1:0] sp_code,
    output logic                              lts_valid,
    output logic          [ FtPowerWidth-1:0] lts_power,

    output logic                           lts_above,
    output logic                           lts_strong,
    output logic                           cand_valid,
    output logic                           cand_above,
    input  logic        [             1:0] sp_span_log2,
    input  logic        [             2:0] lts_span_log2,
    input  logic        [FtPowerWidth+2:0] sp_span_base,
    input  logic        [ FtSpanWidth-1:0] lts_span_base,
    output logic        [FtPowerWidth+2:0] sp_span_sum,
    output logic                           sp_span_above,
    output logic signed [FtLevelWidth-1:0] sp_span_level,
    output logic                           lts_span_above,
    output logic                           sp_test_above,
    output logic signed [FtLevelWidth-1:0] sp_test_level,
    output logic        [ FtSpanWidth-1:0] lts_span_sum,
    output logic                           lts_test_above,
    output logic        [ FtSpanWidth-1:0] lts_test_value,
    output logic                           half_scale
);

  localparam int QWidth = 12;
  localparam int QMax = 2047;
  localparam int NumLanes = 8;
  localparam int NumSlots = NumTaps / NumLanes;
  localparam int SlotWidth = $clog2(NumSlots);
  localparam int LaneWidth = $clog2(NumLanes);
  localparam int AccWidth = 22;
  localparam int ScaleSamples = 16;
  localparam int CountWidth = $clog2(ScaleSamples) + 1;
  localparam int FillWidth = $clog2(NumTaps) + 1;
  localparam int ScaleWidth = 2 * SampleWidth + $clog2(ScaleSamples);
  localparam int ShiftWidth = 4;
  localparam int ScaleTarget = 18;
  localparam int LoudShift = 2;
  localparam int MagWidth = QWidth - 1;
  localparam int SquareWidth = 2 * MagWidth;
  localparam int WindowWidth = 30;
  localparam int OperandWidth = 30;
  localparam int ProductWidth = 2 * OperandWidth;
  localparam int SplitWidth = 8;
  localparam int NumParts = (OperandWidth + SplitWidth - 1) / SplitWidth;
  localparam int PartWidth = OperandWidth + SplitWidth + 1;
  localparam int ThresholdShift = 16;
  localparam int SpanSpWidth = FtPowerWidth + 3;
  localparam int SpanSmallWidth = 13;
  localparam int ResultStage = 19;
  localparam int TapSquareWidth = 2 * TapWidth;
  localparam int ShiftCopies = NumTaps / 2;
  localparam int ClearCopies = 9;
  localparam int ClearWindowSp = 0;
  localparam int ClearWindowLts = 1;
  localparam int ClearScale = 2;
  localparam int ClearCount = 3;
  localparam int ClearEnergyRun = 4;
  localparam int ClearFetch = 5;
  localparam int ClearArrayA = 6;
  localparam int ClearArrayB = 7;
  localparam int ClearEnergySum = 8;

  typedef logic signed [QWidth-1:0] qpart_t;
  typedef logic signed [OperandWidth-1:0] operand_t;

  typedef struct packed {
    qpart_t im;
    qpart_t re;
  } qsample_t;

  // Per-sample flags carried down the pipeline
  typedef struct packed {
    sample_index_t index;
    logic          line;
    logic          scale_last;
    logic          a_cand;
    logic          b_cand;
    logic          sp_full;
    logic          lts_full;
    logic          sp_leave;
    logic          lts_leave;
  } tag_t;

  // Flags kept for the result
  typedef struct packed {
    sample_index_t index;
    logic          line;
    logic          a_cand;
    logic          b_cand;
    logic          sp_full;
    logic          lts_full;
  } result_tag_t;

  // Shared multiplier operations
  typedef enum logic [3:0] {
    OpNone,
    OpScaleRe,
    OpScaleIm,
    OpPowARe,
    OpPowAIm,
    OpPowBRe,
    OpPowBIm,
    OpThreshA,
    OpThreshB,
    OpTeSp,
    OpTeLts,
    OpTeCand
  } op_e;

  // Whole groups of eight taps, 1 to 8
  function automatic logic [3:0] group_count(logic [3:0] groups);
    if (groups == 4'd0) begin
      return 4'd1;
    end else if (groups > 4'(NumSlots)) begin
      return 4'(NumSlots);
    end
    return groups;
  endfunction

  // Round, shift and clip one part
  function automatic qpart_t reduce(logic signed [SampleWidth-1:0] value,
                                    logic [ShiftWidth-1:0] shift);
    logic signed [SampleWidth:0] rounded;
    rounded = (SampleWidth + 1)'(value);
    if (shift != '0) begin
      rounded = (rounded + ((SampleWidth + 1)'(1) <<< (shift - 1'b1))) >>> shift;
    end
    if (rounded > (SampleWidth + 1)'(QMax)) begin
      return qpart_t'(QMax);
    end else if (rounded < -(SampleWidth + 1)'(QMax)) begin
      return -qpart_t'(QMax);
    end
    return qpart_t'(rounded);
  endfunction

  // Shift that puts E16 / 4^s in [2^18, 2^20)
  function automatic logic [ShiftWidth-1:0] scale_shift(logic [ScaleWidth-1:0] energy);
    logic [ShiftWidth-1:0] shift;
    shift = '0;
    for (int bit_index = ScaleTarget; bit_index < ScaleWidth; bit_index++) begin
      if (energy[bit_index]) begin
        shift = ShiftWidth'((bit_index - ScaleTarget) / 2);
      end
    end
    return shift;
  endfunction

  // Energy of one tap
  function automatic logic [TapSquareWidth:0] tap_square(tap_t tap);
    return (TapSquareWidth + 1)'(tap.re * tap.re) + (TapSquareWidth + 1)'(tap.im * tap.im);
  endfunction

  function automatic logic [MagWidth-1:0] magnitude(qpart_t value);
    return MagWidth'(value[QWidth-1] ? -value : value);
  endfunction

  // Configuration
  logic        [             3:0] sp_groups;
  logic        [             3:0] lts_groups;
  logic        [   FillWidth-1:0] sp_length;
  logic        [   FillWidth-1:0] lts_length;

  // Strobe age, bit n set n cycles after a strobe
  logic        [   ResultStage:1] age_q;
  logic                           strobe;

  // Scale
  logic        [  CountWidth-1:0] count_q;
  logic                           line_now;
  logic        [   FillWidth-1:0] fill_q;
  logic        [   FillWidth-1:0] fill_next;
  logic        [  ScaleWidth-1:0] scale_sum_q;
  logic        [  ShiftWidth-1:0] shift_q;

  // Span stages
  logic                           span_a_ok;
  logic                           span_b_ok;
  logic        [ SpanSpWidth-1:0] span_sp_limit;
  logic        [ FtSpanWidth-1:0] span_lts_limit;
  logic        [ SpanSpWidth-1:0] span_sp_pre_q;
  logic        [ FtCodeWidth-1:0] span_sum_code;
  logic        [ FtCodeWidth-1:0] span_sum_code_q;
  logic        [ FtCodeWidth-1:0] span_limit_code;
  logic        [ FtCodeWidth-1:0] span_small_code;
  logic                           span_sp_above;
  logic signed [FtLevelWidth-1:0] span_sp_level;
  logic                           span_lts_above;
  logic        [ FtSpanWidth-1:0] span_lts_pre_q;

  // Keep the 11 leading bits of a magnitude, which is the value of its code
  function automatic logic [FtPowerWidth-1:0] leading_bits(logic [FtPowerWidth-1:0] value);
    logic [FtPowerWidth-1:0] smear;
    smear = value;
    for (int step = 1; step < FtPowerWidth; step = step * 2) begin
      smear = smear | (smear >> step);
    end
    return value & ~(smear >> 11);
  endfunction

  // Sample stage
  tag_t                                                             tag_d;
  tag_t                                                             tag_q1;
  qsample_t                                                         q_d1;
  cplx16_t                                                          x_q1;

  // Delay line, oldest at position 0
  qsample_t    [            NumTaps-1:0]                            line_q;
  qsample_t                                                         out_q;
  logic        [        ShiftCopies-1:0]                            shift_copy_q;
  qsample_t                                                         leave_sp_q;
  qsample_t                                                         leave_lts_q;

  // Slots
  logic                                                             fetch_start;
  logic        [           NumLanes-1:0]                            fetch_run_q;
  logic        [           NumLanes-1:0][SlotWidth-1:0]             fetch_slot_q;
  logic                                                             mode_a_q;
  logic                                                             mode_b_q;
  logic        [           NumLanes-1:0][          3:0]             groups_a_q;
  logic        [           NumLanes-1:0][          3:0]             groups_b_q;
  logic        [                    3:0]                            groups_b_next;
  result_tag_t                                                      tag_slot_q;
  logic        [           NumLanes-1:0][          1:0][QWidth-1:0] lane_sample;
  logic                                                             energy_tap_q;
  logic                                                             energy_sum_q;
  logic                                                             energy_last_q;
  logic        [                    1:0][LaneWidth-1:0]             energy_lane_q;
  tap_t        [           NumLanes-1:0]                            lane_tap_a;
  tap_t        [           NumLanes-1:0]                            lane_tap_b;
  logic signed [           AccWidth-1:0]                            acc_a_re;
  logic signed [           AccWidth-1:0]                            acc_a_im;
  logic signed [           AccWidth-1:0]                            acc_b_re;
  logic signed [           AccWidth-1:0]                            acc_b_im;

  // Tap energies
  logic                                                             energy_run_q;
  logic        [SlotWidth+LaneWidth-1:0]                            energy_step_q;
  logic        [SlotWidth+LaneWidth-1:0]                            energy_next;
  logic        [      FtEnergyWidth-1:0]                            energy_sp_q;
  logic        [      FtEnergyWidth-1:0]                            energy_lts_q;
  logic        [      FtEnergyWidth-1:0]                            energy_cand_q;
  logic                                                             te_sp_pending_q;
  logic                                                             te_lts_pending_q;
  logic                                                             te_cand_pending_q;
  logic        [       OperandWidth-1:0]                            te_sp_q;
  logic        [       OperandWidth-1:0]                            te_lts_q;
  logic        [       OperandWidth-1:0]                            te_cand_q;

  // Window energies
  logic        [           MagWidth-1:0]                            small_op_q;
  logic                                                             small_issue;
  logic                                                             small_valid_q;
  logic        [        SquareWidth-1:0]                            small_prod_q;
  logic        [        ClearCopies-1:0]                            clear_q;
  logic        [        WindowWidth-1:0]                            window_sp_q;
  logic        [        WindowWidth-1:0]                            window_lts_q;

  // Result stage
  result_tag_t                                                      tag_res_q;
  logic signed [           AccWidth-1:0]                            corr_a_im_q;
  logic signed [           AccWidth-1:0]                            corr_b_re_q;
  logic signed [           AccWidth-1:0]                            corr_b_im_q;
  logic        [        WindowWidth-1:0]                            window_a_q;
  logic        [        WindowWidth-1:0]                            window_b_q;
  op_e                                                              op_d;
  op_e                                                              op_q;
  op_e                                                              part_op_q;
  op_e                                                              prod_op_q;
  logic signed [           NumParts-1:0][PartWidth-1:0]             part_q;
  operand_t                                                         part_a_q;
  logic        [NumParts*SplitWidth-1:0]                            op_b_pad;
  logic                                                             part_negative_q;
  operand_t                                                         op_a_d;
  operand_t                                                         op_b_d;
  operand_t                                                         op_a_q;
  operand_t                                                         op_b_q;
  logic signed [       ProductWidth-1:0]                            prod_q;
  logic        [       FtPowerWidth-1:0]                            power_a_q;
  logic        [       FtPowerWidth-1:0]                            power_b_q;
  logic        [       FtPowerWidth-1:0]                            limit_now;
  logic                                                             above_a_q;
  logic        [       FtPowerWidth-1:0]                            limit_a_q;
  logic        [        FtCodeWidth-1:0]                            power_code_a;
  logic        [        FtCodeWidth-1:0]                            limit_code_a;
  logic                                                             strong_a_q;
  logic                                                             above_b;
  logic                                                             strong_b;

  // Take the group counts at start. The low three bits of the tap counts are ignored.
  logic        [                    5:0]                            unused_count_bits;

  assign unused_count_bits = {sp_count[2:0], lts_count[2:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_groups  <= 4'd1;
      lts_groups <= 4'd1;
    end else if (start) begin
      sp_groups  <= group_count(sp_count[6:3]);
      lts_groups <= group_count(lts_count[6:3]);
    end
  end
  // Every lane of array A has its own copy of the short-preamble group count, so that the count
  // drives few loads. A copy loads only when it differs, which keeps synthesis from merging them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_a_q <= {NumLanes{4'd1}};
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (start && groups_a_q[lane] != group_count(sp_count[6:3])) begin
          groups_a_q[lane] <= group_count(sp_count[6:3]);
        end
      end
    end
  end

  assign sp_length = FillWidth'({sp_groups, 3'b000});
  assign lts_length = FillWidth'({lts_groups, 3'b000});

  // Track strobes in flight
  assign strobe = sample_valid && !start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (start) begin
      age_q <= '0;
    end else if (strobe || age_q != '0) begin
      age_q <= {age_q[ResultStage-1:1], strobe};
    end
  end

  // Count scale samples and the line fill
  assign line_now  = count_q == CountWidth'(ScaleSamples);
  assign fill_next = (fill_q == FillWidth'(NumTaps)) ? fill_q : fill_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      fill_q  <= '0;
    end else if (clear_q[ClearCount]) begin
      count_q <= '0;
      fill_q  <= '0;
    end else if (strobe) begin
      if (line_now) begin
        fill_q <= fill_next;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_comb begin
    tag_d.index      = sample.index;
    tag_d.line       = line_now;
    tag_d.scale_last = !line_now && count_q == CountWidth'(ScaleSamples - 1);
    tag_d.a_cand     = a_cand;
    tag_d.b_cand     = b_cand;
    tag_d.sp_full    = line_now && fill_next >= sp_length;
    tag_d.lts_full   = line_now && fill_next >= lts_length;
    tag_d.sp_leave   = line_now && fill_q >= sp_length;
    tag_d.lts_leave  = line_now && fill_q >= lts_length;
  end

  // Capture and reduce the sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q1 <= '0;
      x_q1   <= '0;
    end else if (strobe) begin
      tag_q1 <= tag_d;
      x_q1   <= sample.value;
    end
  end

  // Reduce in the cycle after the strobe, and shift the line at its end
  assign q_d1.re = reduce(x_q1.re, shift_q);
  assign q_d1.im = reduce(x_q1.im, shift_q);

  // One copy of the shift enable per two positions. Each copy reads its own state, which keeps
  // synthesis from merging them, and is low whenever a strobe comes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_copy_q <= '0;
    end else begin
      for (int copy = 0; copy < ShiftCopies; copy++) begin
        if (strobe || shift_copy_q[copy]) begin
          shift_copy_q[copy] <= strobe && line_now && !shift_copy_q[copy];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      out_q  <= '0;
    end else begin
      for (int position = 0; position < NumTaps; position++) begin
        if (shift_copy_q[position/2]) begin
          line_q[position] <= (position == NumTaps - 1) ? q_d1 : line_q[position+1];
        end
      end
      if (shift_copy_q[0]) begin
        out_q <= line_q[0];
      end
    end
  end

  // Samples that left the short-preamble and LTS windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_sp_q  <= '0;
      leave_lts_q <= '0;
    end else if (age_q[2] && tag_q1.line) begin
      leave_sp_q <= (sp_groups == 4'(NumSlots)) ? out_q : line_q[NumTaps-1-NumLanes*sp_groups[2:0]];
      leave_lts_q <= (lts_groups == 4'(NumSlots)) ? out_q : line_q[NumTaps-1-NumLanes*lts_groups[2:0]];
    end
  end

  // Square |q| parts, newest sample first, then the leaving ones
  assign small_issue = tag_q1.line && (|age_q[6:1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_valid_q <= 1'b0;
    end else if (start) begin
      small_valid_q <= 1'b0;
    end else if (small_issue || small_valid_q) begin
      small_valid_q <= small_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      small_op_q   <= '0;
      small_prod_q <= '0;
    end else begin
      if (small_issue) begin
        // The stages are one-hot only after reset, and the first clock edge can come before it
        priority case (1'b1)
          age_q[1]: small_op_q <= magnitude(q_d1.re);
          age_q[2]: small_op_q <= magnitude(line_q[NumTaps-1].im);
          age_q[3]: small_op_q <= magnitude(leave_sp_q.re);
          age_q[4]: small_op_q <= magnitude(leave_sp_q.im);
          age_q[5]: small_op_q <= magnitude(leave_lts_q.re);
          default:  small_op_q <= magnitude(leave_lts_q.im);
        endcase
      end
      if (small_valid_q) begin
        small_prod_q <= small_op_q * small_op_q;
      end
    end
  end

  // Copies of the start pulse for the state that is first used several cycles later, so that the
  // start input drives few loads. Each copy reads its own state, which keeps synthesis from merging
  // them. No sample comes in the cycle after a start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else begin
      for (int copy = 0; copy < ClearCopies; copy++) begin
        if (start || clear_q[copy]) begin
          clear_q[copy] <= start && !clear_q[copy];
        end
      end
    end
  end

  // Keep the window energies as running sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_sp_q <= '0;
    end else if (clear_q[ClearWindowSp]) begin
      window_sp_q <= '0;
    end else if (tag_q1.line && (age_q[3] || age_q[4])) begin
      window_sp_q <= window_sp_q + WindowWidth'(small_prod_q);
    end else if (tag_q1.line && (age_q[5] || age_q[6]) && tag_q1.sp_leave) begin
      window_sp_q <= window_sp_q - WindowWidth'(small_prod_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lts_q <= '0;
    end else if (clear_q[ClearWindowLts]) begin
      window_lts_q <= '0;
    end else if (tag_q1.line && (age_q[3] || age_q[4])) begin
      window_lts_q <= window_lts_q + WindowWidth'(small_prod_q);
    end else if (tag_q1.line && (age_q[7] || age_q[8]) && tag_q1.lts_leave) begin
      window_lts_q <= window_lts_q - WindowWidth'(small_prod_q);
    end
  end

  assign energy_next   = energy_step_q + 1'b1;
  assign groups_b_next = b_cand ? sp_groups : lts_groups;
  assign fetch_start   = strobe && line_now;

  // Take the array assignment with the strobe, and run a tap-energy pass after a start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_a_q      <= 1'b0;
      mode_b_q      <= 1'b0;
      groups_b_q    <= {NumLanes{4'd1}};
      energy_run_q  <= 1'b0;
      energy_step_q <= '0;
    end else if (clear_q[ClearEnergyRun]) begin
      mode_a_q      <= 1'b0;
      mode_b_q      <= 1'b0;
      groups_b_q    <= {NumLanes{lts_groups}};
      energy_run_q  <= 1'b1;
      energy_step_q <= '0;
    end else begin
      if (fetch_start) begin
        mode_a_q <= a_cand;
        mode_b_q <= b_cand;
        // One copy per lane, each loaded only when it differs (see groups_a_q)
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (groups_b_q[lane] != groups_b_next) begin
            groups_b_q[lane] <= groups_b_next;
          end
        end
      end
      if (energy_run_q) begin
        energy_run_q  <= energy_step_q != '1;
        energy_step_q <= energy_next;
      end
    end
  end

  // Delay the lane of the energy pass to the fetched taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_sum_q  <= 1'b0;
      energy_tap_q  <= 1'b0;
      energy_lane_q <= '0;
      energy_last_q <= 1'b0;
    end else if (energy_run_q || energy_sum_q || energy_tap_q) begin
      energy_tap_q  <= energy_run_q;
      energy_sum_q  <= energy_tap_q;
      energy_lane_q <= {energy_lane_q[0], energy_step_q[LaneWidth-1:0]};
      energy_last_q <= energy_tap_q && !energy_run_q;
    end
  end

  // Hold the flags past the next strobe, which can overwrite the sample stage in cycle 8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_slot_q <= '0;
    end else if (age_q[3]) begin
      tag_slot_q.index    <= tag_q1.index;
      tag_slot_q.line     <= tag_q1.line;
      tag_slot_q.a_cand   <= tag_q1.a_cand;
      tag_slot_q.b_cand   <= tag_q1.b_cand;
      tag_slot_q.sp_full  <= tag_q1.sp_full;
      tag_slot_q.lts_full <= tag_q1.lts_full;
    end
  end

  // Each lane counts its own slots and fetches its samples one cycle ahead of the products. In the
  // first slot the line has not shifted yet, so the positions are read one place up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_run_q  <= '0;
      fetch_slot_q <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (clear_q[ClearFetch] || fetch_start) begin
          fetch_run_q[lane]  <= fetch_start;
          fetch_slot_q[lane] <= '0;
        end else if (fetch_run_q[lane]) begin
          fetch_run_q[lane]  <= fetch_slot_q[lane] != SlotWidth'(NumSlots - 1);
          fetch_slot_q[lane] <= fetch_slot_q[lane] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sample <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (fetch_run_q[lane]) begin
          if (fetch_slot_q[lane] == '0) begin
            lane_sample[lane][0] <= line_q[lane+1].re;
            lane_sample[lane][1] <= line_q[lane+1].im;
          end else begin
            lane_sample[lane][0] <= line_q[NumLanes*fetch_slot_q[lane]+lane].re;
            lane_sample[lane][1] <= line_q[NumLanes*fetch_slot_q[lane]+lane].im;
          end
        end
      end
    end
  end

  // Array A: short preamble or candidate
  mgo_finetime_array #(
      .QWidth  (QWidth),
      .NumLanes(NumLanes),
      .AccWidth(AccWidth)
  ) u_array_a (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (clear_q[ClearArrayA]),
      .fetch_start(fetch_start),
      .energy_load(energy_run_q),
      .energy_row (energy_step_q[SlotWidth+LaneWidth-1:LaneWidth]),
      .lane_sample(lane_sample),
      .use_cand   (mode_a_q),
      .groups     (groups_a_q),
      .main_taps  (sp_taps),
      .cand_taps  (cand_taps),
      .lane_tap   (lane_tap_a),
      .acc_re     (acc_a_re),
      .acc_im     (acc_a_im)
  );

  // Array B: long training symbol or candidate
  mgo_finetime_array #(
      .QWidth  (QWidth),
      .NumLanes(NumLanes),
      .AccWidth(AccWidth)
  ) u_array_b (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (clear_q[ClearArrayB]),
      .fetch_start(fetch_start),
      .energy_load(energy_run_q),
      .energy_row (energy_step_q[SlotWidth+LaneWidth-1:LaneWidth]),
      .lane_sample(lane_sample),
      .use_cand   (mode_b_q),
      .groups     (groups_b_q),
      .main_taps  (lts_taps),
      .cand_taps  (cand_taps),
      .lane_tap   (lane_tap_b),
      .acc_re     (acc_b_re),
      .acc_im     (acc_b_im)
  );

  // Sum the energies of the used taps, one tap of each table per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_sp_q  <= '0;
      energy_lts_q <= '0;
    end else if (clear_q[ClearEnergySum]) begin
      energy_sp_q  <= '0;
      energy_lts_q <= '0;
    end else if (energy_sum_q) begin
      energy_sp_q  <= energy_sp_q + FtEnergyWidth'(tap_square(lane_tap_a[energy_lane_q[1]]));
      energy_lts_q <= energy_lts_q + FtEnergyWidth'(tap_square(lane_tap_b[energy_lane_q[1]]));
    end
  end

  // Capture both correlations and the window energies they use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_res_q   <= '0;
      corr_a_im_q <= '0;
      corr_b_re_q <= '0;
      corr_b_im_q <= '0;
      window_a_q  <= '0;
      window_b_q  <= '0;
    end else if (age_q[11]) begin
      tag_res_q   <= tag_slot_q;
      corr_a_im_q <= acc_a_im;
      corr_b_re_q <= acc_b_re;
      corr_b_im_q <= acc_b_im;
      window_a_q  <= window_sp_q;
      window_b_q  <= tag_slot_q.b_cand ? window_sp_q : window_lts_q;
    end
  end

  // Schedule the shared multiplier. Sample operations have fixed cycles, and the threshold products
  // of the tap energies take any free cycle.
  always_comb begin
    op_d   = OpNone;
    op_a_d = '0;
    op_b_d = '0;
    if (age_q[1] && !tag_q1.line) begin
      op_d   = OpScaleRe;
      op_a_d = operand_t'(x_q1.re);
      op_b_d = operand_t'(x_q1.re);
    end else if (age_q[2] && !tag_q1.line) begin
      op_d   = OpScaleIm;
      op_a_d = operand_t'(x_q1.im);
      op_b_d = operand_t'(x_q1.im);
    end else if (age_q[11] && tag_slot_q.line) begin
      op_d   = OpPowARe;
      op_a_d = operand_t'(acc_a_re);
      op_b_d = operand_t'(acc_a_re);
    end else if (age_q[12] && tag_res_q.line) begin
      op_d   = OpPowAIm;
      op_a_d = operand_t'(corr_a_im_q);
      op_b_d = operand_t'(corr_a_im_q);
    end else if (age_q[13] && tag_res_q.line) begin
      op_d   = OpPowBRe;
      op_a_d = operand_t'(corr_b_re_q);
      op_b_d = operand_t'(corr_b_re_q);
    end else if (age_q[14] && tag_res_q.line) begin
      op_d   = OpPowBIm;
      op_a_d = operand_t'(corr_b_im_q);
      op_b_d = operand_t'(corr_b_im_q);
    end else if (age_q[15] && tag_res_q.line) begin
      op_d   = OpThreshA;
      op_a_d = operand_t'(tag_res_q.a_cand ? te_cand_q : te_sp_q);
      op_b_d = operand_t'(window_a_q);
    end else if (age_q[16] && tag_res_q.line) begin
      op_d   = OpThreshB;
      op_a_d = operand_t'(tag_res_q.b_cand ? te_cand_q : te_lts_q);
      op_b_d = operand_t'(window_b_q);
    end else if (te_sp_pending_q) begin
      op_d   = OpTeSp;
      op_a_d = operand_t'(sp_threshold);
      op_b_d = operand_t'(energy_sp_q);
    end else if (te_lts_pending_q) begin
      op_d   = OpTeLts;
      op_a_d = operand_t'(lts_threshold);
      op_b_d = operand_t'(energy_lts_q);
    end else if (te_cand_pending_q) begin
      op_d   = OpTeCand;
      op_a_d = operand_t'(cand_threshold);
      op_b_d = operand_t'(energy_cand_q);
    end
  end

  assign op_b_pad = (NumParts * SplitWidth)'(unsigned'(op_b_q));

  // Operand, partial product and product stages. The second operand is split in bytes, so that each
  // stage fits the clock; a product is ready three cycles after its operation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q      <= OpNone;
      part_op_q <= OpNone;
      prod_op_q <= OpNone;
    end else if (start) begin
      op_q      <= OpNone;
      part_op_q <= OpNone;
      prod_op_q <= OpNone;
    end else if (op_d != OpNone || op_q != OpNone || part_op_q != OpNone || prod_op_q != OpNone) begin
      op_q      <= op_d;
      part_op_q <= op_q;
      prod_op_q <= part_op_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_a_q <= '0;
      op_b_q <= '0;
      part_q <= '0;
      part_a_q <= '0;
      part_negative_q <= '0;
      prod_q <= '0;
    end else begin
      if (op_d != OpNone) begin
        op_a_q <= op_a_d;
        op_b_q <= op_b_d;
      end
      if (op_q != OpNone) begin
        // Every byte of the second operand is taken as unsigned, and its sign weight is subtracted in
        // the next stage, so that its sign bit does not fan out into the partial products.
        for (int part = 0; part < NumParts; part++) begin
          part_q[part] <=
              PartWidth'(op_a_q * $signed({1'b0, op_b_pad[SplitWidth*part+:SplitWidth]}));
        end
        part_a_q        <= op_a_q;
        part_negative_q <= op_b_q[OperandWidth-1];
      end
      if (part_op_q != OpNone) begin
        prod_q <= (ProductWidth'($signed(part_q[3])) <<< (3 * SplitWidth)) +
            (ProductWidth'($signed(part_q[2])) <<< (2 * SplitWidth)) +
            (ProductWidth'($signed(part_q[1])) <<< SplitWidth) + ProductWidth'($signed(part_q[0])) -
            (part_negative_q ? (ProductWidth'(part_a_q) <<< OperandWidth) : '0);
      end
    end
  end

  // Threshold products of the tap energies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      te_sp_pending_q   <= 1'b0;
      te_lts_pending_q  <= 1'b0;
      te_cand_pending_q <= 1'b0;
      cand_ready        <= 1'b0;
    end else begin
      if (start) begin
        te_sp_pending_q  <= 1'b0;
        te_lts_pending_q <= 1'b0;
      end else if (energy_last_q) begin
        te_sp_pending_q  <= 1'b1;
        te_lts_pending_q <= 1'b1;
      end else begin
        if (op_d == OpTeSp) begin
          te_sp_pending_q <= 1'b0;
        end
        if (op_d == OpTeLts) begin
          te_lts_pending_q <= 1'b0;
        end
      end
      if (cand_load) begin
        te_cand_pending_q <= 1'b1;
        cand_ready        <= 1'b0;
      end else begin
        if (op_d == OpTeCand) begin
          te_cand_pending_q <= 1'b0;
        end
        if (prod_op_q == OpTeCand) begin
          cand_ready <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_cand_q <= '0;
      te_sp_q <= '0;
      te_lts_q <= '0;
      te_cand_q <= '0;
    end else begin
      if (cand_load) begin
        energy_cand_q <= cand_energy;
      end
      if (prod_op_q == OpTeSp) begin
        te_sp_q <= OperandWidth'(prod_q);
      end
      if (prod_op_q == OpTeLts) begin
        te_lts_q <= OperandWidth'(prod_q);
      end
      if (prod_op_q == OpTeCand) begin
        te_cand_q <= OperandWidth'(prod_q);
      end
    end
  end

  // Sum the scale energy and fix the shift after the sixteenth sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_sum_q <= '0;
    end else if (clear_q[ClearScale]) begin
      scale_sum_q <= '0;
    end else if (prod_op_q == OpScaleRe || prod_op_q == OpScaleIm) begin
      scale_sum_q <= scale_sum_q + ScaleWidth'(prod_q);
    end
  end

  // A loud packet is derotated at half scale from the next sample on, and its line shift is one less, so
  // the line keeps the scale of the input. The flag must reach the derotator's output rounding by the
  // 17th sample, which leaves it 7 or more cycles after the 16th came in here.
  logic [ShiftWidth-1:0] scale_shift_d;
  logic loud_d;

  assign scale_shift_d = scale_shift(scale_sum_q);
  assign loud_d = scale_shift_d >= ShiftWidth'(LoudShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q    <= '0;
      half_scale <= 1'b0;
    end else if (clear_q[ClearCount]) begin
      shift_q    <= '0;
      half_scale <= 1'b0;
    end else if (age_q[6] && tag_q1.scale_last) begin
      shift_q    <= scale_shift_d - ShiftWidth'(loud_d);
      half_scale <= loud_d;
    end
  end

  // Magnitudes and threshold tests
  assign limit_now = FtPowerWidth'(prod_q >>> ThresholdShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_a_q  <= '0;
      power_b_q  <= '0;
      limit_a_q  <= '0;
      above_a_q  <= '0;
      strong_a_q <= '0;
    end else begin
      if (prod_op_q == OpPowARe || prod_op_q == OpPowAIm) begin
        power_a_q <= (prod_op_q == OpPowAIm ? power_a_q : '0) + FtPowerWidth'(prod_q);
      end
      if (prod_op_q == OpPowBRe || prod_op_q == OpPowBIm) begin
        power_b_q <= (prod_op_q == OpPowBIm ? power_b_q : '0) + FtPowerWidth'(prod_q);
      end
      if (prod_op_q == OpThreshA) begin
        limit_a_q  <= limit_now;
        above_a_q  <= power_a_q >= limit_now && power_a_q != '0;
        strong_a_q <= {1'b0, power_a_q} >= {limit_now, 1'b0} && power_a_q != '0;
      end
    end
  end

  assign above_b = power_b_q >= limit_now && power_b_q != '0;

  // Level of the short-preamble result against its threshold, in 1/1024 octaves of |c|^2
  mgo_finetime_code u_power_code (
      .value(power_a_q),
      .code (power_code_a)
  );

  mgo_finetime_code u_limit_code (
      .value(limit_a_q),
      .code (limit_code_a)
  );
  assign strong_b = {1'b0, power_b_q} >= {limit_now, 1'b0} && power_b_q != '0;

  // Span sums, formed while the result moves to the output stage: the short-preamble sum two
  // stages before it, its code one stage before it, the LTS sum one stage before it, and both tests
  // in the output stage. The test outputs carry the single result at a span of one, so that the
  // search sees registered flags only.
  assign span_a_ok = !tag_res_q.a_cand && tag_res_q.sp_full;
  assign span_b_ok = !tag_res_q.b_cand && tag_res_q.lts_full;
  assign span_sp_limit = SpanSpWidth'(limit_a_q) << sp_span_log2;
  assign span_lts_limit = FtSpanWidth'(limit_now) << lts_span_log2;

  mgo_finetime_code #(
      .ValueWidth(SpanSpWidth)
  ) u_span_sum_code (
      .value(span_sp_pre_q),
      .code (span_sum_code)
  );

  // The code of W T is the code of T plus log2 W octaves once T has 11 bits, else a short code
  mgo_finetime_code #(
      .ValueWidth(SpanSmallWidth)
  ) u_span_limit_code (
      .value(SpanSmallWidth'(limit_a_q[9:0]) << sp_span_log2),
      .code (span_small_code)
  );

  assign span_limit_code = (limit_a_q >= FtPowerWidth'(1 << 10)) ?
      limit_code_a + FtCodeWidth'({sp_span_log2, 10'd0}) : span_small_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_sp_pre_q   <= '0;
      span_sum_code_q <= '0;
      span_lts_pre_q  <= '0;
    end else begin
      if (age_q[ResultStage-2]) begin
        span_sp_pre_q <= sp_span_base + (span_a_ok ? SpanSpWidth'(leading_bits(power_a_q)) : '0);
      end
      if (age_q[ResultStage-1]) begin
        span_sum_code_q <= span_sum_code;
        span_lts_pre_q  <= lts_span_base + (span_b_ok ? FtSpanWidth'(leading_bits(power_b_q)) : '0);
      end
    end
  end

  assign span_sp_above = span_a_ok && span_sp_pre_q != '0 && span_sp_pre_q >= span_sp_limit;
  assign span_sp_level = span_a_ok ?
      FtLevelWidth'(span_sum_code_q) - FtLevelWidth'(span_limit_code) : '0;
  assign span_lts_above = span_b_ok && span_lts_pre_q != '0 && span_lts_pre_q >= span_lts_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_span_sum    <= '0;
      sp_span_above  <= 1'b0;
      sp_span_level  <= '0;
      lts_span_above <= 1'b0;
      sp_test_above  <= 1'b0;
      sp_test_level  <= '0;
      lts_span_sum   <= '0;
      lts_test_above <= 1'b0;
      lts_test_value <= '0;
    end else if (age_q[ResultStage]) begin
      sp_span_sum    <= span_sp_pre_q;
      lts_span_sum   <= span_lts_pre_q;
      sp_span_above  <= span_sp_above;
      sp_span_level  <= span_sp_level;
      lts_span_above <= span_lts_above;
      if (sp_span_log2 != '0) begin
        sp_test_above <= sp_tested && span_sp_above;
        sp_test_level <= span_sp_level;
      end else begin
        sp_test_above <= sp_tested && span_a_ok && above_a_q;
        sp_test_level <= span_a_ok ? FtLevelWidth'(power_code_a) - FtLevelWidth'(limit_code_a) : '0;
      end
      if (lts_span_log2 != '0) begin
        lts_test_above <= lts_tested && span_lts_above;
        lts_test_value <= span_lts_pre_q;
      end else begin
        lts_test_above <= lts_tested && span_b_ok && above_b;
        lts_test_value <= span_b_ok ? FtSpanWidth'(power_b_q) : '0;
      end
    end
  end

  // Results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if (start) begin
      res_valid <= 1'b0;
    end else if (age_q[ResultStage] || res_valid) begin
      res_valid <= age_q[ResultStage];
    end
  end

  // Copy of the result strobe for the raw queue of the coarse frequency, whose pop enables about 300
  // flops. The strobe itself drives almost 200 loads, which left no time for that fanout. The copy loads
  // only when it differs, which keeps synthesis from merging the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_raw_valid <= 1'b0;
    end else if (res_raw_valid != (age_q[ResultStage] && !start)) begin
      res_raw_valid <= age_q[ResultStage] && !start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_index  <= '0;
      res_line   <= 1'b0;
      sp_valid   <= 1'b0;
      sp_power   <= '0;
      sp_limit   <= '0;
      sp_level   <= '0;
      sp_above   <= 1'b0;
      sp_strong  <= 1'b0;
      sp_code    <= '0;
      lts_valid  <= 1'b0;
      lts_power  <= '0;

      lts_above  <= 1'b0;
      lts_strong <= 1'b0;
      cand_valid <= 1'b0;
      cand_above <= 1'b0;
    end else if (age_q[ResultStage]) begin
      res_index <= tag_res_q.index;
      res_line <= tag_res_q.line;
      sp_valid <= !tag_res_q.a_cand && tag_res_q.sp_full;
      sp_power <= (!tag_res_q.a_cand && tag_res_q.sp_full) ? power_a_q : '0;
      sp_limit <= (!tag_res_q.a_cand && tag_res_q.sp_full) ? limit_a_q : '0;
      sp_level   <= (!tag_res_q.a_cand && tag_res_q.sp_full) ?
          FtLevelWidth'(power_code_a) - FtLevelWidth'(limit_code_a) : '0;
      sp_above <= !tag_res_q.a_cand && tag_res_q.sp_full && above_a_q;
      sp_strong <= !tag_res_q.a_cand && tag_res_q.sp_full && strong_a_q;
      sp_code <= (!tag_res_q.a_cand && tag_res_q.sp_full) ? power_code_a : '0;
      lts_valid <= !tag_res_q.b_cand && tag_res_q.lts_full;
      lts_power <= (!tag_res_q.b_cand && tag_res_q.lts_full) ? power_b_q : '0;

      lts_above <= !tag_res_q.b_cand && tag_res_q.lts_full && above_b;
      lts_strong <= !tag_res_q.b_cand && tag_res_q.lts_full && strong_b;
      cand_valid <= (tag_res_q.a_cand || tag_res_q.b_cand) && tag_res_q.sp_full;
      cand_above <= sp_tested && tag_res_q.sp_full &&
          ((tag_res_q.a_cand && above_a_q) || (!tag_res_q.a_cand && tag_res_q.b_cand && above_b));
    end
  end

endmodule
