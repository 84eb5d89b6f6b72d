// FFT radix-2 butterfly
module mgo_fft_bfly
  import mgo_pkg::*;
#(
    parameter int TwiddleWidth = 17
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  cplx16_t                        in_x,
    input  cplx16_t                        in_y,
    input  logic signed [TwiddleWidth-1:0] in_w_re,
    input  logic signed [TwiddleWidth-1:0] in_w_im,
    input  logic        [             1:0] in_shift,
    output logic                           out_valid,
    output cplx16_t                        out_top,
    output cplx16_t                        out_bottom
);

  localparam int Latency = 4;
  localparam int SumWidth = SampleWidth + 1;
  localparam int ProductWidth = SumWidth + TwiddleWidth;
  localparam int CombWidth = ProductWidth + 1;
  localparam int TwiddleFraction = TwiddleWidth - 2;

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
  } wide_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] re_re;
    logic signed [ProductWidth-1:0] im_im;
    logic signed [ProductWidth-1:0] re_im;
    logic signed [ProductWidth-1:0] im_re;
  } product_t;

  typedef struct packed {
    logic signed [CombWidth-1:0] re;
    logic signed [CombWidth-1:0] im;
  } comb_t;

  logic        [     Latency-1:0] valid_q;
  wide_t                          sum_q1;
  wide_t                          sum_q2;
  wide_t                          sum_q3;
  wide_t                          diff_q1;
  logic signed [TwiddleWidth-1:0] w_re_q1;
  logic signed [TwiddleWidth-1:0] w_im_q1;
  logic        [             1:0] shift_q1;
  logic        [             1:0] shift_q2;
  logic        [             1:0] shift_q3;
  product_t                       product_q2;
  comb_t                          comb_q3;

  // Track valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid};
    end
  end

  // Stage 1: sum and difference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q1   <= '0;
      diff_q1  <= '0;
      w_re_q1  <= '0;
      w_im_q1  <= '0;
      shift_q1 <= '0;
    end else if (in_valid) begin
      sum_q1.re  <= SumWidth'(in_x.re) + SumWidth'(in_y.re);
      sum_q1.im  <= SumWidth'(in_x.im) + SumWidth'(in_y.im);
      diff_q1.re <= SumWidth'(in_x.re) - SumWidth'(in_y.re);
      diff_q1.im <= SumWidth'(in_x.im) - SumWidth'(in_y.im);
      w_re_q1    <= in_w_re;
      w_im_q1    <= in_w_im;
      shift_q1   <= in_shift;
    end
  end

  // Stage 2: partial products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q2 <= '0;
      sum_q2 <= '0;
      shift_q2 <= '0;
    end else if (valid_q[0]) begin
      product_q2.re_re <= diff_q1.re * w_re_q1;
      product_q2.im_im <= diff_q1.im * w_im_q1;
      product_q2.re_im <= diff_q1.re * w_im_q1;
      product_q2.im_re <= diff_q1.im * w_re_q1;
      sum_q2           <= sum_q1;
      shift_q2         <= shift_q1;
    end
  end

  // Stage 3: combine products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_q3  <= '0;
      sum_q3   <= '0;
      shift_q3 <= '0;
    end else if (valid_q[1]) begin
      comb_q3.re <= CombWidth'(product_q2.re_re) - CombWidth'(product_q2.im_im);
      comb_q3.im <= CombWidth'(product_q2.re_im) + CombWidth'(product_q2.im_re);
      sum_q3     <= sum_q2;
      shift_q3   <= shift_q2;
    end
  end

  // Round half up, shift and saturate
  function automatic logic signed [SampleWidth-1:0] scale(input logic signed [CombWidth-1:0] value,
                                                          input int fraction);
    logic signed [CombWidth:0] rounded;
    logic signed [CombWidth:0] shifted;
    rounded = (CombWidth + 1)'(value);
    if (fraction > 0) begin
      rounded = rounded + ((CombWidth + 1)'(1) <<< (fraction - 1));
    end
    shifted = rounded >>> fraction;
    if (shifted > (CombWidth + 1)'(signed'(16'sh7FFF))) begin
      return 16'sh7FFF;
    end else if (shifted < (CombWidth + 1)'(signed'(16'sh8000))) begin
      return 16'sh8000;
    end
    return SampleWidth'(shifted);
  endfunction

  // Stage 4: scale both outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_top <= '0;
      out_bottom <= '0;
    end else if (valid_q[2]) begin
      out_top.re    <= scale(CombWidth'(sum_q3.re), int'(shift_q3));
      out_top.im    <= scale(CombWidth'(sum_q3.im), int'(shift_q3));
      out_bottom.re <= scale(comb_q3.re, TwiddleFraction + int'(shift_q3));
      out_bottom.im <= scale(comb_q3.im, TwiddleFraction + int'(shift_q3));
    end
  end

  assign out_valid = valid_q[Latency-1];

endmodule
