// Detector coarse frequency

module mgo_detect_coarse
  import mgo_pkg::*;
#(
    parameter int CorrWidth = 24,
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
  localparam int CordicLatency = Iterations + 3;
  localparam int BusyCycles = CordicLatency + 4;
  localparam int ShiftWidth = $clog2(CorrWidth);
  localparam int VectorWidth = 16;
  localparam int BusyWidth = $clog2(BusyCycles + 1);

  // 2^24 / L, so that angle * 2^16 / L = (angle * recip) >> 8
  localparam int RecipShift = 24;
  localparam int RecipWidth = RecipShift - $clog2(LagMin) + 1;
  localparam int ScaleShift = RecipShift - AngleWidth;
  localparam int ProdWidth = AngleWidth + RecipWidth + 1;

  typedef logic [RecipWidth-1:0] recip_t;

  function automatic recip_t lag_recip(int index);
    int lag_clamped;
    lag_clamped = index < LagMin ? LagMin : index > LagMax ? LagMax : index;
    return recip_t'(((1 << RecipShift) + lag_clamped / 2) / lag_clamped);
  endfunction

  recip_t recip_table[256];

  for (genvar index = 0; index < 256; index++) begin : g_recip
    assign recip_table[index] = lag_recip(index);
  end

  // Gate open from a launch until the CORDIC has drained
  logic [BusyWidth-1:0] busy_q;
  logic coarse_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else if (launch || busy_q != '0) begin
      busy_q <= launch ? BusyWidth'(BusyCycles) : busy_q - 1'b1;
    end
  end

  mgo_clock_gate u_gate (
      .clk    (clk),
      .en     (launch || busy_q != '0),
      .test_en(test_en),
      .gclk   (coarse_clk)
  );

  // Normalize so that the larger part fills the word, then keep its upper bits
  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [VectorWidth-1:0] vector_t;

  logic norm_valid_q;
  vector_t norm_re_q;
  vector_t norm_im_q;
  logic [ShiftWidth-1:0] norm_shift;

  function automatic logic [ShiftWidth-1:0] sign_bits(corr_t value);
    logic [ShiftWidth-1:0] count;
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

  always_comb begin
    logic [ShiftWidth-1:0] re_bits;
    logic [ShiftWidth-1:0] im_bits;
    re_bits = sign_bits(corr_re);
    im_bits = sign_bits(corr_im);
    norm_shift = re_bits < im_bits ? re_bits : im_bits;
  end

  always_ff @(posedge coarse_clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else if (launch || norm_valid_q) begin
      norm_valid_q <= launch;
    end
  end

  function automatic vector_t upper_part(corr_t value, logic [ShiftWidth-1:0] shift);
    return vector_t'((value <<< shift) >>> (CorrWidth - VectorWidth));
  endfunction

  always_ff @(posedge coarse_clk) begin
    if (launch) begin
      norm_re_q <= upper_part(corr_re, norm_shift);
      norm_im_q <= upper_part(corr_im, norm_shift);
    end
  end

  // Find the correlation angle
  logic angle_valid;
  angle_t angle;
  vector_t unused_x;
  vector_t unused_y;
  logic unused_tag;

  mgo_cordic #(
      .DataWidth   (VectorWidth),
      .AngleWidth  (AngleWidth),
      .Iterations  (Iterations),
      .StagesPerReg(1),
      .Vectoring   (1'b1),
      .TagWidth    (1)
  ) u_cordic (
      .clk      (coarse_clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid_q),
      .in_x     (norm_re_q),
      .in_y     (norm_im_q),
      .in_angle ('0),
      .in_tag   (1'b0),
      .out_valid(angle_valid),
      .out_x    (unused_x),
      .out_y    (unused_y),
      .out_angle(angle),
      .out_tag  (unused_tag)
  );

  // Divide by the lag through its reciprocal
  function automatic freq_t scale_angle(angle_t value, recip_t recip);
    logic signed [ProdWidth-1:0] product;
    product = ProdWidth'(value) * $signed({1'b0, recip}) + ProdWidth'(1 <<< (ScaleShift - 1));
    return FreqWidth'(product >>> ScaleShift);
  endfunction

  always_ff @(posedge coarse_clk or negedge rst_n) begin
    if (!rst_n) begin
      coarse_valid <= 1'b0;
      coarse_freq  <= '0;
    end else begin
      if (angle_valid || coarse_valid) begin
        coarse_valid <= angle_valid;
      end
      if (angle_valid) begin
        coarse_freq <= scale_angle(angle, recip_table[lag]);
      end
    end
  end

endmodule
