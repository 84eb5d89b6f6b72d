// Equalizer complex multiplier

module mgo_eq_cmul #(
    parameter int AWidth   = 16,
    parameter int BWidth   = 16,
    parameter int OutWidth = 33,
    parameter int Shift    = 0,
    parameter int TagWidth = 1,
    parameter int Copies   = 4,
    parameter bit KeepData = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [  Copies-1:0] in_valid,
    input  logic signed [  AWidth-1:0] a_re,
    input  logic signed [  AWidth-1:0] a_im,
    input  logic signed [  BWidth-1:0] b_re,
    input  logic signed [  BWidth-1:0] b_im,
    input  logic signed [  BWidth-1:0] b_re_copy,
    input  logic signed [  BWidth-1:0] b_im_copy,
    input  logic        [TagWidth-1:0] in_tag,
    output logic        [  Copies-1:0] out_valid,
    output logic signed [OutWidth-1:0] p_re,
    output logic signed [OutWidth-1:0] p_im,
    output logic        [TagWidth-1:0] out_tag
);

  localparam int ProductWidth = AWidth + BWidth;
  localparam int SumWidth = ProductWidth + 1;
  localparam int ShiftedWidth = SumWidth - Shift;
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  // Without a shift the sums leave unrounded, so the output must hold them whole.
  if ((Shift == 0 && OutWidth != SumWidth) || Shift < 0 || ShiftedWidth < OutWidth)
  begin : g_bad_shift
    $fatal(1, "mgo_eq_cmul: Shift %0d does not fit the widths", Shift);
  end

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    product_t            re_re;
    product_t            im_im;
    product_t            re_im;
    product_t            im_re;
    logic [TagWidth-1:0] tag;
  } products_t;

  typedef struct packed {
    sum_t                re;
    sum_t                im;
    logic [TagWidth-1:0] tag;
  } sums_t;

  typedef struct packed {
    logic signed [OutWidth-1:0] re;
    logic signed [OutWidth-1:0] im;
    logic [TagWidth-1:0]        tag;
  } result_t;

  products_t              products_d1;
  products_t              products_q1;
  logic      [Copies-1:0] valid_q1;
  sums_t                  sums_d2;
  sums_t                  sums_q2;
  logic      [Copies-1:0] valid_q2;
  result_t                result;

  // Stage 1: partial products. The products with a_im take their own copy of b, so that the sign
  // bits of b, which every row of a multiplier reads, drive one multiplier each.
  assign products_d1.re_re = a_re * b_re;
  assign products_d1.im_im = a_im * b_im_copy;
  assign products_d1.re_im = a_re * b_im;
  assign products_d1.im_re = a_im * b_re_copy;
  assign products_d1.tag   = in_tag;

  mgo_eq_stage #(
      .Width   ($bits(products_t)),
      .Copies  (Copies),
      .KeepData(KeepData)
  ) u_products (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (products_d1),
      .out_valid(valid_q1),
      .out_data (products_q1)
  );

  // Stage 2: combine
  assign sums_d2.re  = sum_t'(products_q1.re_re) - sum_t'(products_q1.im_im);
  assign sums_d2.im  = sum_t'(products_q1.re_im) + sum_t'(products_q1.im_re);
  assign sums_d2.tag = products_q1.tag;

  mgo_eq_stage #(
      .Width   ($bits(sums_t)),
      .Copies  (Copies),
      .KeepData(KeepData)
  ) u_sums (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q1),
      .in_data  (sums_d2),
      .out_valid(valid_q2),
      .out_data (sums_q2)
  );

  // Round half up and saturate
  function automatic logic signed [OutWidth-1:0] round_saturate(sum_t value);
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

  // Stage 3, only with a shift
  if (Shift == 0) begin : g_exact
    assign out_valid = valid_q2;
    assign result    = result_t'(sums_q2);
  end else begin : g_round
    result_t result_d3;

    assign result_d3.re  = round_saturate(sums_q2.re);
    assign result_d3.im  = round_saturate(sums_q2.im);
    assign result_d3.tag = sums_q2.tag;

    mgo_eq_stage #(
        .Width ($bits(result_t)),
        .Copies(Copies)
    ) u_result (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q2),
        .in_data  (result_d3),
        .out_valid(out_valid),
        .out_data (result)
    );
  end

  assign p_re    = result.re;
  assign p_im    = result.im;
  assign out_tag = result.tag;

endmodule
