// Fine timing coarse and fine frequency

module mgo_finetime_freq
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           stop,
    input  logic          [           7:0] lag,
    input  logic          [           3:0] sp_groups,
    input  logic          [           1:0] sp_span,
    input  fft_size_e                      size,
    input  logic                           raw_valid,
    input  cplx17_t                        raw_sample,
    input  logic                           raw_saturated,
    input  logic                           coarse_run,
    input  logic                           res_valid,
    input  logic                           res_peak,
    input  logic                           res_unsettled,
    input  logic                           window_valid,
    input  sample_index_t                  window_start,
    input  logic                           half_scale,
    input  logic                           sample_valid,
    input  dsample_t                       sample,
    output logic                           ft_fft_delay_req,
    output bin_t                           ft_fft_delay_addr,
    input  logic                           fft_ft_delay_valid,
    input  cplx16_t                        fft_ft_delay_data,
    output logic                           coarse_valid,
    output freq_t                          coarse_freq,
    output logic                           fine_valid,
    output freq_t                          fine_freq,
    output logic          [NoiseWidth-1:0] noise,
    output logic          [           3:0] raw_count
);

  localparam int MinPoints = 128;
  localparam int LagMin = 16;
  localparam int LagMax = 128;
  localparam int SlotWidth = $clog2(LagMax);
  localparam int RamDepth = LagMax / 2;
  localparam int RamAddrWidth = $clog2(RamDepth);
  localparam int RamWidth = 2 * $bits(cplx16_t);
  localparam int TopWidth = WideSampleWidth - SampleWidth;
  localparam int TopRamWidth = 4 * TopWidth;
  localparam int RawDepth = 8;
  localparam int RawWidth = $bits(cplx17_t) + 1;
  localparam int ClipAgeWidth = 8;
  localparam int MultWidth = 18;
  localparam int ProductWidth = 2 * MultWidth;
  localparam int SumWidth = 48;
  localparam int SumLimit = 46;
  localparam int DiffWidth = $bits(cplx17_t) / 2 + 1;
  localparam int SquareWidth = 2 * DiffWidth;
  localparam int ProdShiftWidth = 6;
  localparam int CoarseStages = 11;
  localparam int FineOps = 8;
  localparam int VectorLimit = 18;
  localparam int VectorAngleWidth = 20;
  localparam int MagWidth = VectorLimit + 2;
  localparam int Iterations = 20;
  localparam int ShiftWidth = $clog2(SumWidth);
  localparam int RecipShift = 20;
  localparam int RecipWidth = RecipShift - $clog2(LagMin) + 1;
  localparam int CoarseDrop = 6;
  localparam int GainShift = 17;
  localparam int MagSplit = 10;
  localparam int GainSumWidth = MagWidth + GainShift + 1;
  localparam int NoiseFullWidth = SumWidth + 4;

  typedef logic signed [MultWidth-1:0] operand_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [SumWidth-1:0] energy_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  // Accumulators, shared by the coarse sums before the window and the fine sums after it
  typedef enum logic [1:0] {
    SumSegRe   = 2'd0,
    SumSegIm   = 2'd1,
    SumTotalRe = 2'd2,
    SumTotalIm = 2'd3
  } sum_e;

  localparam sum_e SumCrossRe = SumSegRe;
  localparam sum_e SumCrossIm = SumSegIm;
  localparam sum_e SumPower1 = SumTotalRe;
  localparam sum_e SumPower2 = SumTotalIm;

  typedef enum logic [1:0] {
    MiscNone,
    MiscRecip,
    MiscGainHigh,
    MiscGainLow
  } misc_e;

  typedef struct packed {
    logic  valid;
    sum_e  target;
    logic  negate;
    logic  scaled;
    misc_e misc;
  } op_tag_t;

  // 2^20 / L, so that the angle in turns times 2^18 gives turns times 2^32 after a shift by 6
  function automatic logic [RecipWidth-1:0] lag_recip(int value);
    int clamped;
    clamped = value < LagMin ? LagMin : value > LagMax ? LagMax : value;
    return RecipWidth'(((1 << RecipShift) + clamped / 2) / clamped);
  endfunction

  // 2^17 divided by the gain of the CORDIC
  function automatic int inverse_gain();
    real gain;
    gain = 1.0;
    for (int step = 0; step < Iterations; step++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * step));
    end
    return int'((2.0 ** GainShift) / gain + 0.5);
  endfunction

  localparam int InverseGain = inverse_gain();

  function automatic logic at_limit(sum_t value);
    return value >= (sum_t'(1) <<< SumLimit) || value <= -(sum_t'(1) <<< SumLimit);
  endfunction

  // Reciprocal table over every lag value
  logic [RecipWidth-1:0] recip_table[256];

  for (genvar index = 0; index < 256; index++) begin : g_recip
    assign recip_table[index] = lag_recip(index);
  end

  // Configuration at start
  logic          [         SlotWidth:0] lag_q;
  logic          [      RecipWidth-1:0] recip_q;
  logic          [                 1:0] start_late_q;
  fft_size_e                            size_q;
  fft_size_e                            size_fine_q;
  fft_size_e                            size_noise_q;
  logic          [          Log2NMax:0] size_n;

  // Raw samples waiting for their result
  logic                                 raw_push;
  logic                                 raw_pop;
  logic                                 raw_flush;
  logic                                 raw_have;
  cplx17_t                              raw_head;
  logic                                 raw_head_saturated;
  logic          [    ClipAgeWidth-1:0] clip_age_q;
  logic          [                 3:0] clear_q;

  // Raw delay line
  logic          [       SlotWidth-1:0] slot_q;
  logic                                 lap_q;
  logic                                 ram_ce;
  logic                                 ram_we;
  logic          [    RamAddrWidth-1:0] ram_addr;
  logic          [    RamAddrWidth-1:0] ram_addr_q;
  logic          [        RamWidth-1:0] ram_wmask;
  logic          [        RamWidth-1:0] ram_rdata;
  logic          [     TopRamWidth-1:0] top_wmask;
  logic          [     TopRamWidth-1:0] top_wdata;
  logic          [     TopRamWidth-1:0] top_rdata;
  logic          [      RamWidth/2-1:0] low_wdata;

  // Coarse product stages
  logic          [      CoarseStages:1] coarse_age_q;
  cplx17_t                              new_q;
  cplx17_t                              old_q;
  logic                                 half_q;
  logic                                 lap_use_q;
  logic                                 peak_q;
  logic                                 peak_late_q;
  logic                                 unsettled_q;
  logic                                 clipped_q;
  logic                                 move_re;
  logic                                 move_im;
  logic          [  ProdShiftWidth-1:0] prod_shift_q;

  // Fine product stages
  logic                                 fine_armed_q;
  sample_index_t                        fine_start_q;
  sample_index_t                        offset_d;
  logic                                 lts2_sample;
  logic                                 last_d;
  cplx16_t                              lts2_q;
  logic                                 req_last_q;
  logic          [    FftReadLatency:1] read_last_q;
  logic          [           FineOps:1] fine_age_q;
  cplx16_t                              lts1_q;
  cplx16_t                              lts2_hold_q;
  logic                                 fine_last_q;

  // Shared multiplier and accumulator
  op_tag_t                              op_d;
  operand_t                             op_a_d;
  operand_t                             op_b_d;
  op_tag_t                              op_q;
  operand_t                             op_a_q;
  operand_t                             op_b_q;
  op_tag_t                              prod_tag_q;
  logic signed   [    ProductWidth-1:0] prod_q;
  logic                                 add_valid_q;
  sum_e                                 add_target_q;
  logic                                 add_negate_q;
  sum_t                                 addend_q;
  sum_t          [                 3:0] sum_q;
  sum_t          [                 3:0] sum_d;
  logic          [                 3:0] sum_we;
  logic                                 range_shift;
  logic                                 range_taken;

  // Segment energy from the squared differences of the two samples of each product
  diff_t                                square_in_q;
  diff_t                                diff_im_q;
  logic          [                 1:0] square_stage_q;
  logic          [     SquareWidth-1:0] square_q;
  logic          [     SquareWidth-1:0] square_scaled_q;
  energy_t                              diff_sum_q;
  energy_t                              seg_energy_q;
  sum_t                                 seg_energy_d;
  logic                                 energy_high_q;
  logic                                 energy_limit;

  // Segment line and restart test
  logic                                 head_add;
  sum_t                                 head_re;
  sum_t                                 head_im;
  logic                                 refresh_start;
  logic                                 refresh_issue;
  logic                                 total_clear;

  // Angles and results
  logic                                 angle_start;
  logic                                 angle_fine_q;
  logic                                 angle_done;
  logic                                 angle_done_copy;
  logic                                 noise_high_q;
  logic signed   [VectorAngleWidth-1:0] angle;
  logic          [        MagWidth-1:0] magnitude;
  logic          [      ShiftWidth-1:0] norm_shift;
  logic          [      ShiftWidth-1:0] noise_shift_q;
  misc_e                                misc_pending_q;
  logic signed   [       MultWidth-1:0] angle18_q;
  logic          [        MagWidth-1:0] mag_q;
  logic          [                 2:0] noise_stage_q;
  logic          [    GainSumWidth-1:0] gain_sum_q;
  logic          [          MagWidth:0] cross_mag;
  logic          [  NoiseFullWidth-1:0] cross_scaled_q;
  logic signed   [  NoiseFullWidth-1:0] noise_full_q;
  logic          [  NoiseFullWidth-1:0] noise_full_d;
  logic          [  NoiseFullWidth-1:0] noise_scaled;

  assign size_n = (Log2NMax + 1)'(MinPoints) << size_q;

  // Latch the period, the size and the reciprocal in the two cycles after the start, through copies
  // of the start pulse. The first raw sample is popped 45 cycles after the start at the earliest.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_late_q <= '0;
    end else if (start || start_late_q != '0) begin
      start_late_q <= {start_late_q[0], start && !start_late_q[0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q  <= (SlotWidth + 1)'(LagMin);
      size_q <= Fft128;
    end else if (start_late_q[0]) begin
      lag_q <= (lag < 8'(LagMin)) ? (SlotWidth + 1)'(LagMin) :
          (lag > 8'(LagMax)) ? (SlotWidth + 1)'(LagMax) : (SlotWidth + 1)'(lag);
      size_q <= size;
    end
  end

  // The fine word and the noise each take their own copy of the size. A copy loads only when it
  // differs, which keeps synthesis from merging the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q      <= lag_recip(LagMin);
      size_fine_q  <= Fft128;
      size_noise_q <= Fft128;
    end else if (start_late_q[1]) begin
      recip_q <= recip_table[lag_q];
      if (size_fine_q != size_q) begin
        size_fine_q <= size_q;
      end
      if (size_noise_q != size_q) begin
        size_noise_q <= size_q;
      end
    end
  end

  // Queue raw samples until the result of the same sample. The queue never fills, because a result
  // follows its raw sample by 45 cycles.
  assign raw_flush = start || stop || window_valid;
  assign raw_push  = raw_valid && coarse_run && !raw_flush;
  assign raw_pop   = res_valid && coarse_run && raw_have && !raw_flush;
  assign raw_have  = raw_count != '0;

  mgo_finetime_queue #(
      .Width(RawWidth),
      .Depth(RawDepth)
  ) u_raw_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (raw_push),
      .pop         (raw_pop),
      .flush       (raw_flush),
      .push_data   ({raw_saturated, raw_sample}),
      .follow_count('0),
      .count       (raw_count),
      .head        ({raw_head_saturated, raw_head})
  );

  // Samples since the last one with a part at a rail, saturating. The product of sample k is clipped
  // when one of the samples k - L to k is, which an age of at most L after its pop gives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_age_q <= '1;
    end else if (start) begin
      clip_age_q <= '1;
    end else if (raw_pop) begin
      if (raw_head_saturated) begin
        clip_age_q <= '0;
      end else if (clip_age_q != '1) begin
        clip_age_q <= clip_age_q + 1'b1;
      end
    end
  end

  // Copies of the start pulse for the wide sums, which are first used many cycles later. Each copy
  // reads its own state, so synthesis keeps the copies apart.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= '0;
    end else begin
      for (int copy = 0; copy < 4; copy++) begin
        if (start || window_valid || clear_q[copy]) begin
          clear_q[copy] <= (start || window_valid) && !clear_q[copy];
        end
      end
    end
  end

  // Slot k mod L of the raw line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      lap_q  <= 1'b0;
    end else if (start_late_q[0]) begin
      slot_q <= '0;
      lap_q  <= 1'b0;
    end else if (raw_pop) begin
      if ({1'b0, slot_q} == lag_q - 1'b1) begin
        slot_q <= '0;
        lap_q  <= 1'b1;
      end else begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // Read r[k - L], then write r[k] over it
  assign ram_ce = raw_pop || coarse_age_q[1];
  assign ram_we = coarse_age_q[1];
  assign ram_addr = coarse_age_q[1] ? ram_addr_q : slot_q[SlotWidth-1:1];
  assign ram_wmask = half_q ? {{RamWidth / 2{1'b1}}, {RamWidth / 2{1'b0}}} :
      {{RamWidth / 2{1'b0}}, {RamWidth / 2{1'b1}}};

  // Bits 15:0 of every part in the macro, bit 16 in a small flop array at the same address
  assign low_wdata = {new_q.im[SampleWidth-1:0], new_q.re[SampleWidth-1:0]};
  assign top_wdata = {2{new_q.im[SampleWidth+:TopWidth], new_q.re[SampleWidth+:TopWidth]}};
  assign top_wmask = half_q ? {{TopRamWidth / 2{1'b1}}, {TopRamWidth / 2{1'b0}}} :
      {{TopRamWidth / 2{1'b0}}, {TopRamWidth / 2{1'b1}}};

  mgo_sram_sp #(
      .Depth(RamDepth),
      .Width(RamWidth)
  ) u_raw_line (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask(ram_wmask),
      .wdata({low_wdata, low_wdata}),
      .rdata(ram_rdata)
  );

  mgo_sram_sp #(
      .Depth(RamDepth),
      .Width(TopRamWidth)
  ) u_raw_line_top (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wmask(top_wmask),
      .wdata(top_wdata),
      .rdata(top_rdata)
  );

  // Coarse stages after each popped sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_age_q <= '0;
    end else if (raw_flush) begin
      coarse_age_q <= '0;
    end else if (raw_pop || coarse_age_q != '0) begin
      coarse_age_q <= {coarse_age_q[CoarseStages-1:1], raw_pop};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q <= '0;
      half_q <= '0;
      ram_addr_q <= '0;
      lap_use_q <= '0;
      peak_q <= '0;
      unsettled_q <= '0;
      clipped_q <= '0;
    end else if (raw_pop) begin
      new_q       <= raw_head;
      half_q      <= slot_q[0];
      ram_addr_q  <= slot_q[SlotWidth-1:1];
      lap_use_q   <= lap_q;
      peak_q      <= res_peak;
      unsettled_q <= res_unsettled;
      clipped_q   <= raw_head_saturated || clip_age_q < ClipAgeWidth'(lag_q);
    end
  end

  // Leave the old sample without a reset. In the first lap it reads words not yet written, and the
  // products ignore it there because their valid is the lap flag.
  always_ff @(posedge clk) begin
    if (coarse_age_q[1]) begin
      if (half_q) begin
        old_q.re <= {top_rdata[2*TopWidth+:TopWidth], ram_rdata[RamWidth/2+:SampleWidth]};
        old_q.im <= {
          top_rdata[3*TopWidth+:TopWidth], ram_rdata[RamWidth/2+SampleWidth+:SampleWidth]
        };
      end else begin
        old_q.re <= {top_rdata[0+:TopWidth], ram_rdata[0+:SampleWidth]};
        old_q.im <= {top_rdata[TopWidth+:TopWidth], ram_rdata[SampleWidth+:SampleWidth]};
      end
    end
  end

  // The next sample can be popped in stage 8, so the peak flag moves on before then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_late_q <= 1'b0;
    end else if (coarse_age_q[7]) begin
      peak_late_q <= peak_q;
    end
  end

  // Square the difference of each part of the product's two samples, scale it as the products, and
  // sum it over the segment. The squarer reads one register that takes the real part, then the
  // imaginary part, so no select stands before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_in_q <= '0;
      diff_im_q   <= '0;
    end else if (coarse_age_q[2]) begin
      square_in_q <= diff_t'(new_q.re) - diff_t'(old_q.re);
      diff_im_q   <= diff_t'(new_q.im) - diff_t'(old_q.im);
    end else if (coarse_age_q[3]) begin
      square_in_q <= diff_im_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_stage_q <= '0;
    end else if (raw_flush) begin
      square_stage_q <= '0;
    end else if (coarse_age_q[4] || coarse_age_q[5] || square_stage_q != '0) begin
      square_stage_q <= {coarse_age_q[5] && lap_use_q, coarse_age_q[4] && lap_use_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_q        <= '0;
      square_scaled_q <= '0;
    end else begin
      if (coarse_age_q[3] || coarse_age_q[4]) begin
        square_q <= SquareWidth'(square_in_q * square_in_q);
      end
      if (coarse_age_q[4] || coarse_age_q[5]) begin
        square_scaled_q <= square_q >> prod_shift_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_sum_q <= '0;
    end else if (clear_q[0] || move_im) begin
      diff_sum_q <= '0;
    end else if (square_stage_q != '0) begin
      diff_sum_q <= diff_sum_q + energy_t'(square_scaled_q);
    end else if (range_taken) begin
      diff_sum_q <= diff_sum_q >> 1;
    end
  end

  // Energy of the closing segment, Re S + F / 2, and the top bits that ask for a range shift
  assign seg_energy_d = sum_q[SumSegRe] + sum_t'(diff_sum_q >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_energy_q <= '0;
    end else if (move_re) begin
      seg_energy_q <= seg_energy_d < 0 ? '0 : energy_t'(seg_energy_d);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_high_q <= 1'b0;
    end else if (energy_high_q != (diff_sum_q[SumWidth-1:SumLimit] != '0)) begin
      energy_high_q <= diff_sum_q[SumWidth-1:SumLimit] != '0;
    end
  end

  // Fine: LTS2 samples request their LTS1 partners one cycle after the strobe
  assign offset_d = sample.index - fine_start_q;
  assign lts2_sample = sample_valid && fine_armed_q && offset_d >= sample_index_t'(size_n) &&
      offset_d < (sample_index_t'(size_n) << 1);
  assign last_d = offset_d == (sample_index_t'(size_n) << 1) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_armed_q     <= 1'b0;
      ft_fft_delay_req <= 1'b0;
      read_last_q      <= '0;
    end else begin
      if (start || stop) begin
        fine_armed_q <= 1'b0;
      end else if (window_valid) begin
        fine_armed_q <= 1'b1;
      end else if (lts2_sample && last_d) begin
        fine_armed_q <= 1'b0;
      end
      if (lts2_sample || ft_fft_delay_req || read_last_q != '0) begin
        ft_fft_delay_req <= lts2_sample && !start && !stop;
        read_last_q      <= {read_last_q[FftReadLatency-1:1], ft_fft_delay_req && req_last_q};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_start_q <= '0;
      ft_fft_delay_addr <= '0;
      lts2_q <= '0;
      req_last_q <= '0;
    end else begin
      if (window_valid) begin
        fine_start_q <= window_start;
      end
      if (lts2_sample) begin
        ft_fft_delay_addr <= bin_t'(sample.index) & bin_t'(size_n - 1'b1);
        lts2_q            <= sample.value;
        req_last_q        <= last_d;
      end
    end
  end

  // Fine stages after each returned LTS1 sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_age_q <= '0;
    end else if (start || stop) begin
      fine_age_q <= '0;
    end else if (fft_ft_delay_valid || fine_age_q != '0) begin
      fine_age_q <= {fine_age_q[FineOps-1:1], fft_ft_delay_valid};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lts1_q <= '0;
      lts2_hold_q <= '0;
      fine_last_q <= '0;
    end else begin
      if (fft_ft_delay_valid) begin
        lts1_q      <= fft_ft_delay_data;
        lts2_hold_q <= lts2_q;
        fine_last_q <= read_last_q[FftReadLatency];
      end
    end
  end

  // Schedule the shared multiplier: sample products first, single operations in free cycles
  always_comb begin
    op_d        = '0;
    op_d.target = SumSegRe;
    op_d.misc   = MiscNone;
    op_a_d      = '0;
    op_b_d      = '0;
    if (coarse_age_q[2] || coarse_age_q[3] || coarse_age_q[4] || coarse_age_q[5]) begin
      op_d.valid  = lap_use_q;
      op_d.scaled = 1'b1;

      // The stages are one-hot only after reset, so the earliest one wins before it
      priority case (1'b1)
        coarse_age_q[2]: begin
          op_a_d = operand_t'(new_q.re);
          op_b_d = operand_t'(old_q.re);
        end
        coarse_age_q[3]: begin
          op_a_d = operand_t'(new_q.im);
          op_b_d = operand_t'(old_q.im);
        end
        coarse_age_q[4]: begin
          op_d.target = SumSegIm;
          op_a_d      = operand_t'(new_q.im);
          op_b_d      = operand_t'(old_q.re);
        end
        default: begin
          op_d.target = SumSegIm;
          op_d.negate = 1'b1;
          op_a_d      = operand_t'(new_q.re);
          op_b_d      = operand_t'(old_q.im);
        end
      endcase
    end else if (fine_age_q != '0) begin
      op_d.valid = 1'b1;
      priority case (1'b1)
        fine_age_q[1]: begin
          op_d.target = SumCrossRe;
          op_a_d      = operand_t'(lts2_hold_q.re);
          op_b_d      = operand_t'(lts1_q.re);
        end
        fine_age_q[2]: begin
          op_d.target = SumCrossRe;
          op_a_d      = operand_t'(lts2_hold_q.im);
          op_b_d      = operand_t'(lts1_q.im);
        end
        fine_age_q[3]: begin
          op_d.target = SumCrossIm;
          op_a_d      = operand_t'(lts2_hold_q.im);
          op_b_d      = operand_t'(lts1_q.re);
        end
        fine_age_q[4]: begin
          op_d.target = SumCrossIm;
          op_d.negate = 1'b1;
          op_a_d      = operand_t'(lts2_hold_q.re);
          op_b_d      = operand_t'(lts1_q.im);
        end
        fine_age_q[5]: begin
          op_d.target = SumPower1;
          op_a_d      = operand_t'(lts1_q.re);
          op_b_d      = operand_t'(lts1_q.re);
        end
        fine_age_q[6]: begin
          op_d.target = SumPower1;
          op_a_d      = operand_t'(lts1_q.im);
          op_b_d      = operand_t'(lts1_q.im);
        end
        fine_age_q[7]: begin
          op_d.target = SumPower2;
          op_a_d      = operand_t'(lts2_hold_q.re);
          op_b_d      = operand_t'(lts2_hold_q.re);
        end
        default: begin
          op_d.target = SumPower2;
          op_a_d      = operand_t'(lts2_hold_q.im);
          op_b_d      = operand_t'(lts2_hold_q.im);
        end
      endcase
    end else if (misc_pending_q != MiscNone) begin
      op_d.misc = misc_pending_q;
      unique case (misc_pending_q)
        MiscRecip: begin
          op_a_d = angle18_q;
          op_b_d = operand_t'(recip_q);
        end
        MiscGainHigh: begin
          op_a_d = operand_t'(mag_q >> MagSplit);
          op_b_d = operand_t'(InverseGain);
        end
        default: begin
          op_a_d = operand_t'(mag_q[MagSplit-1:0]);
          op_b_d = operand_t'(InverseGain);
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q        <= '0;
      prod_tag_q  <= '0;
      add_valid_q <= 1'b0;
    end else if (start || stop || window_valid) begin
      op_q        <= '0;
      prod_tag_q  <= '0;
      add_valid_q <= 1'b0;
    end else if (op_d.valid || op_d.misc != MiscNone || op_q.valid || op_q.misc != MiscNone ||
                 prod_tag_q.valid || prod_tag_q.misc != MiscNone || add_valid_q) begin
      op_q        <= op_d;
      prod_tag_q  <= op_q;
      add_valid_q <= prod_tag_q.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_a_q <= '0;
      op_b_q <= '0;
      prod_q <= '0;
    end else begin
      if (op_d.valid || op_d.misc != MiscNone) begin
        op_a_q <= op_a_d;
        op_b_q <= op_b_d;
      end
      if (op_q.valid || op_q.misc != MiscNone) begin
        prod_q <= op_a_q * op_b_q;
      end
    end
  end

  // Scale the product in a stage of its own, then accumulate it. Move the segment into the total at a
  // peak, and guard the range.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_q <= '0;
      add_target_q <= sum_e'('0);
      add_negate_q <= '0;
    end else if (prod_tag_q.valid) begin
      addend_q     <= prod_tag_q.scaled ? (sum_t'(prod_q) >>> prod_shift_q) : sum_t'(prod_q);
      add_target_q <= prod_tag_q.target;
      add_negate_q <= prod_tag_q.negate;
    end
  end

  always_comb begin
    sum_d  = sum_q;
    sum_we = '0;
    if (add_valid_q) begin
      sum_we[add_target_q] = 1'b1;
      sum_d[add_target_q]  = add_negate_q ? sum_q[add_target_q] - addend_q :
          sum_q[add_target_q] + addend_q;
    end else if (move_re) begin
      sum_we[SumTotalRe] = head_add;
      sum_d[SumTotalRe]  = sum_q[SumTotalRe] + head_re;
    end else if (move_im) begin
      sum_we[SumSegRe]   = 1'b1;
      sum_we[SumSegIm]   = 1'b1;
      sum_we[SumTotalIm] = head_add;
      sum_d[SumSegRe]    = '0;
      sum_d[SumSegIm]    = '0;
      sum_d[SumTotalIm]  = sum_q[SumTotalIm] + head_im;
    end else if (range_shift) begin
      sum_we = '1;
      for (int index = 0; index < 4; index++) begin
        sum_d[index] = sum_q[index] >>> 1;
      end
    end
  end

  // The segment leaves the open sum into the line at the peak, the head of the line into the total
  assign move_re = coarse_age_q[9] && peak_late_q;
  assign move_im = coarse_age_q[10] && peak_late_q;
  assign range_taken = range_shift && !add_valid_q;

  assign range_shift = coarse_age_q[11] && (at_limit(
      sum_q[0]
  ) || at_limit(
      sum_q[1]
  ) || at_limit(
      sum_q[2]
  ) || at_limit(
      sum_q[3]
  ) || energy_high_q || energy_limit);

  // Each sum has its own copy of the clear
  for (genvar index = 0; index < 4; index++) begin : g_sum
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_q[index] <= '0;
      end else if (clear_q[index] || (total_clear && (index == SumTotalRe || index == SumTotalIm))) begin
        sum_q[index] <= '0;
      end else if (sum_we[index]) begin
        sum_q[index] <= sum_d[index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_shift_q <= '0;
    end else if (clear_q[0]) begin
      prod_shift_q <= '0;
    end else if (range_shift && prod_shift_q != '1) begin
      prod_shift_q <= prod_shift_q + 1'b1;
    end
  end

  mgo_finetime_coarse #(
      .SumWidth  (SumWidth),
      .TurnWidth (VectorAngleWidth),
      .MagWidth  (MagWidth),
      .ShiftWidth(ShiftWidth)
  ) u_coarse (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (start || window_valid),
      .config_late      (start_late_q[1]),
      .lag              (9'(lag_q)),
      .sp_groups        (sp_groups),
      .sp_span          (sp_span),
      .product_count    (coarse_age_q[8] && lap_use_q),
      .product_step     (unsettled_q),
      .product_clip     (clipped_q),
      .move_early       (move_re),
      .range_shift      (range_taken),
      .seg_re           (sum_q[SumSegRe]),
      .seg_im           (sum_q[SumSegIm]),
      .seg_energy       (seg_energy_q),
      .refresh_stage    (coarse_age_q[11] && peak_late_q),
      .refresh_done     (angle_done && !angle_fine_q),
      .refresh_angle    (angle),
      .refresh_magnitude(magnitude),
      .refresh_shift    (norm_shift),
      .head_add         (head_add),
      .head_re          (head_re),
      .head_im          (head_im),
      .refresh_start    (refresh_start),
      .total_clear      (total_clear),
      .energy_limit     (energy_limit)
  );

  // Refresh at every peak that moves a segment into the sum, fine angle after the last LTS2 product
  assign angle_start = refresh_start || (fine_age_q[FineOps] && fine_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_fine_q <= '0;
    end else if (angle_start) begin
      angle_fine_q <= !coarse_age_q[11];
    end
  end

  mgo_finetime_angle #(
      .InWidth    (SumWidth),
      .VectorLimit(VectorLimit),
      .AngleWidth (VectorAngleWidth),
      .Iterations (Iterations)
  ) u_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (angle_start),
      .in_re    (angle_start && !coarse_age_q[11] ? sum_q[SumCrossRe] : sum_q[SumTotalRe]),
      .in_im    (angle_start && !coarse_age_q[11] ? sum_q[SumCrossIm] : sum_q[SumTotalIm]),
      .done     (angle_done),
      .done_copy(angle_done_copy),
      .angle    (angle),
      .magnitude(magnitude),
      .shift    (norm_shift)
  );

  // Queue the single operations that follow an angle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misc_pending_q <= MiscNone;
    end else if (start || stop || window_valid) begin
      misc_pending_q <= MiscNone;
    end else if (angle_done) begin
      misc_pending_q <= angle_fine_q ? MiscGainHigh : MiscRecip;
    end else if (op_d.misc != MiscNone) begin
      misc_pending_q <= (op_d.misc == MiscGainHigh) ? MiscGainLow : MiscNone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle18_q <= '0;
      mag_q <= '0;
      noise_shift_q <= '0;
    end else begin
      if (angle_done) begin
        angle18_q <= operand_t'((angle + VectorAngleWidth'(2)) >>> 2);
      end
      if (angle_done_copy) begin
        mag_q         <= magnitude;
        noise_shift_q <= norm_shift;
      end
    end
  end

  // Coarse word
  assign refresh_issue = prod_tag_q.misc == MiscRecip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_valid <= 1'b0;
      coarse_freq  <= '0;
    end else begin
      if (refresh_issue || coarse_valid) begin
        coarse_valid <= refresh_issue;
      end
      if (prod_tag_q.misc == MiscRecip) begin
        coarse_freq <= freq_t'((prod_q + ProductWidth'(1 << (CoarseDrop - 1))) >>> CoarseDrop);
      end
    end
  end

  // Fine word, then the magnitude scaled by the inverse gain and the noise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_freq  <= '0;
      gain_sum_q <= '0;
    end else begin
      if (angle_done_copy && angle_fine_q) begin
        fine_freq <= freq_t'(angle) <<< (FreqWidth - VectorAngleWidth - 7 - int'(size_fine_q));
      end
      if (prod_tag_q.misc == MiscGainHigh) begin
        gain_sum_q <= GainSumWidth'(prod_q) << MagSplit;
      end else if (prod_tag_q.misc == MiscGainLow) begin
        gain_sum_q <= gain_sum_q + GainSumWidth'(prod_q);
      end
    end
  end

  // Noise in three stages: the scaled magnitude of C, the difference, then the division by 2N, or by N/2
  // for a packet at half scale, which gives LSB^2 of the input
  // The upper half of the difference loads on a copy of the second stage, which reads its own
  // state so that synthesis keeps it apart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_high_q <= 1'b0;
    end else if (start || stop) begin
      noise_high_q <= 1'b0;
    end else if (noise_stage_q[0] || noise_high_q) begin
      noise_high_q <= noise_stage_q[0] && !noise_high_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_stage_q <= '0;
      fine_valid    <= 1'b0;
    end else if (start || stop) begin
      noise_stage_q <= '0;
      fine_valid    <= 1'b0;
    end else if (prod_tag_q.misc == MiscGainLow || noise_stage_q != '0 || fine_valid) begin
      noise_stage_q <= {noise_stage_q[1:0], prod_tag_q.misc == MiscGainLow};
      fine_valid    <= noise_stage_q[2];
    end
  end

  assign noise_full_d = NoiseFullWidth'(sum_q[SumPower1]) + NoiseFullWidth'(sum_q[SumPower2]) -
      cross_scaled_q;

  assign cross_mag = (MagWidth + 1)'((gain_sum_q + GainSumWidth'(1 << (GainShift - 1))) >> GainShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_scaled_q <= '0;
      noise_full_q <= '0;
      noise <= '0;
    end else begin
      if (noise_stage_q[0]) begin
        cross_scaled_q <= (NoiseFullWidth'(cross_mag) << noise_shift_q) << 1;
      end
      if (noise_stage_q[1]) begin
        noise_full_q[NoiseFullWidth/2-1:0] <= noise_full_d[NoiseFullWidth/2-1:0];
      end
      if (noise_high_q) begin
        noise_full_q[NoiseFullWidth-1:NoiseFullWidth/2] <= noise_full_d[NoiseFullWidth-1:NoiseFullWidth/2];
      end
      if (noise_stage_q[2]) begin
        if (noise_full_q < 0) begin
          noise <= '0;
        end else if (noise_scaled > NoiseFullWidth'({NoiseWidth{1'b1}})) begin
          noise <= '1;
        end else begin
          noise <= NoiseWidth'(noise_scaled);
        end
      end
    end
  end

  assign noise_scaled = NoiseFullWidth'(noise_full_q >>> (8 + int'(size_noise_q) - 2 * int'(half_scale)));

endmodule
