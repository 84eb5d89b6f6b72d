// Fine frequency and noise from the training pair

module mgo_finetime_fine
  import mgo_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           window_valid,
    input  sample_index_t                  window_start,
    input  fft_size_e                      size,
    input  logic                           sample_valid,
    input  dsample_t                       sample,
    output logic                           ft_fft_delay_req,
    output bin_t                           ft_fft_delay_addr,
    input  logic                           fft_ft_delay_valid,
    input  cplx16_t                        fft_ft_delay_data,
    output logic                           done,
    output freq_t                          fine_freq,
    output logic          [NoiseWidth-1:0] noise
);

  localparam int ProductWidth = 2 * SampleWidth;
  localparam int SumWidth = ProductWidth + Log2NMax + 2;
  localparam int VectorWidth = 20;
  localparam int VectorLimit = VectorWidth - 2;
  localparam int VectorIterations = 20;
  localparam int ShiftWidth = $clog2(SumWidth);
  localparam int NoiseFullWidth = SumWidth + 2;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef enum logic [2:0] {
    FnIdle,
    FnCollect,
    FnNorm,
    FnShift,
    FnLoad,
    FnVector,
    FnFinish
  } fine_state_e;

  fine_state_e                        state_q;
  logic                               armed_q;
  sample_index_t                      start_q;
  logic          [        Log2NMax:0] size_n;
  logic          [      Log2NMax+1:0] size_2n;
  sample_index_t                      offset_d;

  // Delay-read bookkeeping
  logic                               req_last_q;
  cplx16_t                            lts2_q;
  logic          [  FftReadLatency:1] last_q;
  logic                               data_last_q;

  // Shared multipliers, two passes per sample
  logic                               pass_power_q;
  logic                               mult_valid_q;
  cplx16_t                            lts1_q;
  logic signed   [   SampleWidth-1:0] mult_a         [4];
  logic signed   [   SampleWidth-1:0] mult_b         [4];
  product_t      [               3:0] mult_q;
  logic                               mult_power_q;
  logic                               mult_last_q;
  logic                               pair_valid_q;
  logic                               pair_power_q;
  logic                               pair_last_q;
  sum_t                               pair_re_q;
  sum_t                               pair_im_q;
  logic                               accum_last_q;

  // Sums
  sum_t                               cross_re_q;
  sum_t                               cross_im_q;
  sum_t                               power1_q;
  sum_t                               power2_q;

  // Normalization for the vectoring CORDIC
  sum_t                               abs_or_q;
  logic          [    ShiftWidth-1:0] norm_shift_q;
  logic                               vector_valid_q;
  logic signed   [   VectorWidth-1:0] vector_re_q;
  logic signed   [   VectorWidth-1:0] vector_im_q;
  logic                               vector_done;
  logic signed   [   VectorWidth-1:0] vector_mag;
  logic signed   [   VectorWidth-1:0] vector_angle;
  logic signed   [NoiseFullWidth-1:0] noise_full_d;

  assign size_n   = (Log2NMax + 1)'(128) << size;
  assign size_2n  = (Log2NMax + 2)'(size_n) << 1;
  assign offset_d = sample.index - start_q;

  // Track the window and the LTS2 samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= FnIdle;
      armed_q          <= 1'b0;
      ft_fft_delay_req <= 1'b0;
      req_last_q       <= 1'b0;
    end else begin
      ft_fft_delay_req <= 1'b0;
      if (clear) begin
        state_q <= FnIdle;
        armed_q <= 1'b0;
      end else begin
        unique case (state_q)
          FnIdle: begin
            if (window_valid) begin
              state_q <= FnCollect;
              armed_q <= 1'b1;
            end
          end
          FnCollect: begin
            if (sample_valid && armed_q && offset_d >= SampleIndexWidth'(size_n) &&
                offset_d < SampleIndexWidth'(size_2n)) begin
              ft_fft_delay_req <= 1'b1;
              req_last_q       <= (offset_d == SampleIndexWidth'(size_2n - 1));
              if (offset_d == SampleIndexWidth'(size_2n - 1)) begin
                armed_q <= 1'b0;
              end
            end
            if (accum_last_q) begin
              state_q <= FnNorm;
            end
          end
          FnNorm:   state_q <= FnShift;
          FnShift:  state_q <= FnLoad;
          FnLoad:   state_q <= FnVector;
          FnVector: begin
            if (vector_done) begin
              state_q <= FnFinish;
            end
          end
          FnFinish: state_q <= FnIdle;
          default:  state_q <= FnIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid) begin
      start_q <= window_start;
    end
    if (sample_valid && state_q == FnCollect) begin
      ft_fft_delay_addr <= bin_t'(sample.index) & bin_t'(size_n - (Log2NMax + 1)'(1));
      lts2_q            <= sample.value;
    end
  end

  // Align the last flag with the read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[FftReadLatency-1:1], ft_fft_delay_req & req_last_q};
    end
  end

  // Pass 0 forms r2 * conj(r1), pass 1 the four squares.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_power_q <= 1'b0;
      mult_valid_q <= 1'b0;
    end else begin
      pass_power_q <= fft_ft_delay_valid & ~clear;
      mult_valid_q <= (fft_ft_delay_valid | pass_power_q) & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_ft_delay_valid) begin
      lts1_q      <= fft_ft_delay_data;
      data_last_q <= last_q[FftReadLatency];
    end
  end

  always_comb begin
    if (pass_power_q) begin
      mult_a = '{lts1_q.re, lts1_q.im, lts2_q.re, lts2_q.im};
      mult_b = mult_a;
    end else begin
      mult_a = '{lts2_q.re, lts2_q.im, lts2_q.im, lts2_q.re};
      mult_b = '{
          fft_ft_delay_data.re,
          fft_ft_delay_data.im,
          fft_ft_delay_data.re,
          fft_ft_delay_data.im
      };
    end
  end

  always_ff @(posedge clk) begin
    if (fft_ft_delay_valid || pass_power_q) begin
      for (int lane = 0; lane < 4; lane++) begin
        mult_q[lane] <= mult_a[lane] * mult_b[lane];
      end
      mult_power_q <= pass_power_q;
      mult_last_q  <= pass_power_q & data_last_q;
    end
  end

  // Pair the products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= mult_valid_q & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (mult_valid_q) begin
      pair_power_q <= mult_power_q;
      pair_last_q  <= mult_last_q;
      if (mult_power_q) begin
        pair_re_q <= sum_t'(mult_q[0]) + sum_t'(mult_q[1]);
        pair_im_q <= sum_t'(mult_q[2]) + sum_t'(mult_q[3]);
      end else begin
        pair_re_q <= sum_t'(mult_q[0]) + sum_t'(mult_q[1]);
        pair_im_q <= sum_t'(mult_q[2]) - sum_t'(mult_q[3]);
      end
    end
  end

  // Accumulate, cleared by the window decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_last_q <= 1'b0;
    end else begin
      accum_last_q <= pair_valid_q & pair_last_q & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (window_valid) begin
      cross_re_q <= '0;
      cross_im_q <= '0;
      power1_q   <= '0;
      power2_q   <= '0;
    end else if (pair_valid_q) begin
      if (pair_power_q) begin
        power1_q <= power1_q + pair_re_q;
        power2_q <= power2_q + pair_im_q;
      end else begin
        cross_re_q <= cross_re_q + pair_re_q;
        cross_im_q <= cross_im_q + pair_im_q;
      end
    end
  end

  // Find the shift that brings C below 2^VectorLimit
  always_ff @(posedge clk) begin
    if (state_q == FnNorm) begin
      abs_or_q <= (cross_re_q[SumWidth-1] ? ~cross_re_q : cross_re_q) |
          (cross_im_q[SumWidth-1] ? ~cross_im_q : cross_im_q);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FnShift) begin
      norm_shift_q <= '0;
      for (int bit_index = VectorLimit; bit_index < SumWidth; bit_index++) begin
        if (abs_or_q[bit_index]) begin
          norm_shift_q <= ShiftWidth'(bit_index - VectorLimit + 1);
        end
      end
    end
  end

  // Load the vectoring CORDIC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_valid_q <= 1'b0;
    end else begin
      vector_valid_q <= (state_q == FnLoad) & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == FnLoad) begin
      vector_re_q <= VectorWidth'(cross_re_q >>> norm_shift_q);
      vector_im_q <= VectorWidth'(cross_im_q >>> norm_shift_q);
    end
  end

  // Angle and magnitude of C
  mgo_cordic #(
      .DataWidth   (VectorWidth),
      .AngleWidth  (VectorWidth),
      .Iterations  (VectorIterations),
      .StagesPerReg(1),
      .Vectoring   (1'b1),
      .TagWidth    (1)
  ) u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vector_valid_q),
      .in_x     (vector_re_q),
      .in_y     (vector_im_q),
      .in_angle ('0),
      .in_tag   (1'b0),
      .out_valid(vector_done),
      .out_x    (vector_mag),
      // Vectoring leaves y near zero.
      /* verilator lint_off PINCONNECTEMPTY */
      .out_y    (),
      .out_tag  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_angle(vector_angle)
  );

  // Noise (P1 + P2 - 2|C|) / 2N
  assign noise_full_d = NoiseFullWidth'(power1_q) + NoiseFullWidth'(power2_q) -
      ((NoiseFullWidth'(vector_mag) << norm_shift_q) << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= vector_done & (state_q == FnVector) & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (vector_done && state_q == FnVector) begin
      fine_freq <= freq_t'(vector_angle) <<< (FreqWidth - VectorWidth - 7 - int'(size));
      if (noise_full_d < 0) begin
        noise <= '0;
      end else if ((noise_full_d >>> (8 + int'(size))) > NoiseFullWidth'({NoiseWidth{1'b1}})) begin
        noise <= '1;
      end else begin
        noise <= NoiseWidth'(noise_full_d >>> (8 + int'(size)));
      end
    end
  end

endmodule
