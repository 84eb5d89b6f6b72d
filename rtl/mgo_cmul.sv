// Pipelined complex multiplier
module mgo_cmul #(
    parameter int AWidth = 16,
    parameter int BWidth = 16,
    parameter int OutWidth = 16,
    parameter int Shift = 15,
    parameter bit ConjB = 0,
    parameter int TagWidth = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic signed [  AWidth-1:0] a_re,
    input  logic signed [  AWidth-1:0] a_im,
    input  logic signed [  BWidth-1:0] b_re,
    input  logic signed [  BWidth-1:0] b_im,
    input  logic        [TagWidth-1:0] in_tag,
    output logic                       out_valid,
    output logic signed [OutWidth-1:0] p_re,
    output logic signed [OutWidth-1:0] p_im,
    output logic        [TagWidth-1:0] out_tag
);

  // Latency is read by the instantiating unit.
  /* verilator lint_off UNUSEDPARAM */
  localparam int Latency = 3;
  /* verilator lint_on UNUSEDPARAM */
  localparam int ProductWidth = AWidth + BWidth;
  localparam int SumWidth = ProductWidth + 1;
  localparam int ShiftedWidth = SumWidth - Shift;
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  if (Shift < 0 || Shift >= SumWidth || ShiftedWidth < OutWidth) begin : g_bad_shift
    $fatal(1, "mgo_cmul: Shift %0d does not fit the product widths", Shift);
  end

  typedef struct packed {
    logic signed [ProductWidth-1:0] re_re;
    logic signed [ProductWidth-1:0] im_im;
    logic signed [ProductWidth-1:0] re_im;
    logic signed [ProductWidth-1:0] im_re;
    logic [TagWidth-1:0]            tag;
  } product_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] re;
    logic signed [SumWidth-1:0] im;
    logic [TagWidth-1:0]        tag;
  } sum_t;

  logic     valid_q1;
  logic     valid_q2;
  product_t product_q1;
  sum_t     sum_d2;
  sum_t     sum_q2;

  // Stage 1: partial products
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_q1.re_re <= a_re * b_re;
      product_q1.im_im <= a_im * b_im;
      product_q1.re_im <= a_re * b_im;
      product_q1.im_re <= a_im * b_re;
      product_q1.tag   <= in_tag;
    end
  end

  // Stage 2: combine
  always_comb begin
    sum_d2.tag = product_q1.tag;
    if (ConjB) begin
      sum_d2.re = SumWidth'(product_q1.re_re) + SumWidth'(product_q1.im_im);
      sum_d2.im = SumWidth'(product_q1.im_re) - SumWidth'(product_q1.re_im);
    end else begin
      sum_d2.re = SumWidth'(product_q1.re_re) - SumWidth'(product_q1.im_im);
      sum_d2.im = SumWidth'(product_q1.re_im) + SumWidth'(product_q1.im_re);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      sum_q2 <= sum_d2;
    end
  end

  // Stage 3: round half up and saturate
  function automatic logic signed [OutWidth-1:0] round_saturate(logic signed [SumWidth-1:0] value);
    logic signed [SumWidth:0] rounded;
    logic signed [ShiftedWidth:0] shifted;
    rounded = (SumWidth + 1)'(value);
    if (Shift > 0) begin
      rounded = rounded + ((SumWidth + 1)'(1) <<< (Shift - 1));
    end
    shifted = (ShiftedWidth + 1)'(rounded >>> Shift);
    if (shifted > (ShiftedWidth + 1)'(OutMax)) begin
      return OutMax;
    end else if (shifted < (ShiftedWidth + 1)'(OutMin)) begin
      return OutMin;
    end
    return OutWidth'(shifted);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      p_re    <= round_saturate(sum_q2.re);
      p_im    <= round_saturate(sum_q2.im);
      out_tag <= sum_q2.tag;
    end
  end

endmodule
