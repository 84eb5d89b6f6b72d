// Detector coarse frequency

module mgo_detect_coarse
  import mgo_pkg::*;
#(
    parameter int CorrWidth = 16,
    parameter int LagMin = 16,
    parameter int LagMax = 128
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        test_en,
    input  logic                        launch,
    input  logic signed [CorrWidth-1:0] corr_re,
    input  logic signed [CorrWidth-1:0] corr_im,
    input  logic        [          7:0] lag,
    output logic                        coarse_valid,
    output freq_t                       coarse_freq
);

  localparam int Iterations = 16;
  localparam int GuardBits = $clog2(Iterations) + 2;
  localparam int WorkWidth = CorrWidth + 2 + GuardBits;
  localparam int AngleGuard = $clog2(Iterations) + 2;
  localparam int ZWidth = AngleWidth + AngleGuard;
  localparam int NormWidth = $clog2(CorrWidth);
  localparam int StepWidth = $clog2(Iterations);
  localparam real Pi = 3.14159265358979323846;

  // Engine schedule, counted in cycles after the launch
  localparam int CountWidth = 5;
  localparam int LastRotation = Iterations;
  localparam int RoundCount = Iterations + 1;
  localparam int OutputCount = 20;
  localparam int DoneCount = OutputCount + 1;

  // 2^24 / L, so that angle * 2^16 / L = (angle * recip) >> 8
  localparam int RecipShift = 24;
  localparam int RecipWidth = RecipShift - $clog2(LagMin) + 1;
  localparam int ScaleShift = RecipShift - AngleWidth;
  localparam int ProdWidth = AngleWidth + RecipWidth + 1;
  localparam int IndexWidth = $clog2(LagMax - LagMin + 1);
  localparam int NumRecips = 1 << IndexWidth;

  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [WorkWidth-1:0] work_t;
  typedef logic signed [ZWidth-1:0] z_t;
  typedef logic [RecipWidth-1:0] recip_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic recip_t lag_recip(int index);
    int lag_clamped;
    lag_clamped = index < LagMin ? LagMin : index > LagMax ? LagMax : index;
    return recip_t'(((1 << RecipShift) + lag_clamped / 2) / lag_clamped);
  endfunction

  function automatic z_t atan_step(int step);
    return z_t'(longint'($atan(2.0 ** (-step)) / (2.0 * Pi) * (2.0 ** ZWidth)));
  endfunction

  // Constant tables
  recip_t recip_table[NumRecips];
  z_t atan_table[Iterations];

  for (genvar index = 0; index < NumRecips; index++) begin : g_recip
    assign recip_table[index] = lag_recip(index + LagMin);
  end

  for (genvar step = 0; step < Iterations; step++) begin : g_atan
    assign atan_table[step] = atan_step(step);
  end

  // Gate open from a launch until the result strobe has fallen
  count_t count_q;
  logic   busy;
  logic   coarse_clk;

  assign busy = launch || count_q != '0;

  mgo_clock_gate u_gate (
      .clk    (clk),
      .en     (busy),
      .test_en(test_en),
      .gclk   (coarse_clk)
  );

  always_ff @(posedge coarse_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (busy) begin
      if (launch) begin
        count_q <= count_t'(1);
      end else if (count_q == count_t'(DoneCount)) begin
        count_q <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Normalize so that the larger part fills the word
  function automatic logic [NormWidth-1:0] sign_bits(corr_t value);
    logic [NormWidth-1:0] count;
    logic done;
    count = '0;
    done  = 1'b0;
    for (int bit_index = CorrWidth - 2; bit_index >= 0; bit_index--) begin
      if (!done && value[bit_index] == value[CorrWidth-1]) begin
        count = count + 1'b1;
      end else begin
        done = 1'b1;
      end
    end
    return count;
  endfunction

  logic [NormWidth-1:0] norm_shift;
  corr_t norm_re;
  corr_t norm_im;

  always_comb begin
    logic [NormWidth-1:0] re_bits;
    logic [NormWidth-1:0] im_bits;
    re_bits = sign_bits(corr_re);
    im_bits = sign_bits(corr_im);
    norm_shift = re_bits < im_bits ? re_bits : im_bits;
  end

  assign norm_re = corr_re <<< norm_shift;
  assign norm_im = corr_im <<< norm_shift;

  // Pre-rotate into the right half-plane
  work_t pre_x;
  work_t pre_y;
  z_t pre_z;

  always_comb begin
    pre_x = work_t'(norm_re) <<< GuardBits;
    pre_y = work_t'(norm_im) <<< GuardBits;
    pre_z = '0;
    if (norm_re < 0) begin
      pre_x = -pre_x;
      pre_y = -pre_y;
      pre_z = z_t'(1) <<< (ZWidth - 1);
    end
  end

  // One micro-rotation per cycle towards the x axis. Once the angle is rounded, y holds the reciprocal
  // of L for the scaling.
  logic [IndexWidth-1:0] recip_index;

  assign recip_index = IndexWidth'(lag - 8'(LagMin));

  work_t x_q;
  work_t y_q;
  z_t z_q;
  logic [StepWidth-1:0] step;
  logic rotating;
  logic rounding;
  work_t x_shifted;
  work_t y_shifted;
  z_t angle_rounded;

  assign step = StepWidth'(count_q - 1'b1);
  assign rotating = count_q != '0 && count_q <= count_t'(LastRotation);
  assign rounding = count_q == count_t'(RoundCount);
  assign x_shifted = x_q >>> step;
  assign y_shifted = y_q >>> step;

  // Turn up while y is negative. Each update is one adder whose second operand is inverted with a carry
  // in to subtract, because synthesis without resource sharing would build an adder and a subtractor.
  logic  up;
  work_t x_mask;
  work_t y_mask;
  z_t    z_mask;

  assign up = y_q[WorkWidth-1];
  assign x_mask = up ? '1 : '0;
  assign y_mask = up ? '0 : '1;
  assign z_mask = up ? '1 : '0;

  assign angle_rounded = z_t'(angle_t'((z_q + (z_t'(1) <<< (AngleGuard - 1))) >>> AngleGuard));

  always_ff @(posedge coarse_clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '0;
      y_q <= '0;
      z_q <= '0;
    end else begin
      if (launch) begin
        x_q <= pre_x;
        y_q <= pre_y;
        z_q <= pre_z;
      end else if (rotating) begin
        x_q <= x_q + (y_shifted ^ x_mask) + work_t'(up);
        y_q <= y_q + (x_shifted ^ y_mask) + work_t'(!up);
        z_q <= z_q + (atan_table[step] ^ z_mask) + z_t'(up);
      end else if (rounding) begin
        y_q <= work_t'({1'b0, recip_table[recip_index]});
        z_q <= angle_rounded;
      end
    end
  end

  // Divide by the lag through its reciprocal
  // Widen both factors to the product width first. With the reciprocal of L = 16, whose top bit is set,
  // a mixed-width form returned the product with the wrong sign in simulation.
  function automatic freq_t scale_angle(angle_t value, recip_t recip);
    logic signed [ProdWidth-1:0] angle_wide;
    logic signed [ProdWidth-1:0] recip_wide;
    logic signed [ProdWidth-1:0] product;
    angle_wide = ProdWidth'(value);
    recip_wide = ProdWidth'({1'b0, recip});
    product = angle_wide * recip_wide + ProdWidth'(1 <<< (ScaleShift - 1));
    return FreqWidth'(product >>> ScaleShift);
  endfunction

  always_ff @(posedge coarse_clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_valid <= 1'b0;
      coarse_freq  <= '0;
    end else if (busy) begin
      coarse_valid <= count_q == count_t'(OutputCount);
      if (count_q == count_t'(OutputCount)) begin
        coarse_freq <= scale_angle(angle_t'(z_q), recip_t'(y_q));
      end
    end
  end

endmodule
