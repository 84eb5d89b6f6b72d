// Equalizer gain and exponent scaling

module mgo_eq_scale #(
    parameter int InWidth = 33,
    parameter int GainWidth = 11,
    parameter int ShiftWidth = 6,
    parameter int LeftShift = 19,
    parameter int OutWidth = 20,
    parameter int TagWidth = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic signed [   InWidth-1:0] in_re,
    input  logic signed [   InWidth-1:0] in_im,
    input  logic        [ GainWidth-1:0] in_gain,
    input  logic        [ShiftWidth-1:0] in_shift,
    input  logic        [  TagWidth-1:0] in_tag,
    output logic                         out_valid,
    output logic signed [  OutWidth-1:0] out_re,
    output logic signed [  OutWidth-1:0] out_im,
    output logic        [  TagWidth-1:0] out_tag
);

  // Latency is read by the instantiating unit.
  /* verilator lint_off UNUSEDPARAM */
  localparam int Latency = 3;
  /* verilator lint_on UNUSEDPARAM */
  localparam int ProductWidth = InWidth + GainWidth + 1;
  localparam int WideWidth = ProductWidth + LeftShift;
  localparam int KeepWidth = OutWidth + 1;
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  typedef struct packed {
    logic signed [KeepWidth-1:0] value;
    logic                        overflow;
    logic                        negative;
  } kept_t;

  logic                           valid_q1;
  logic                           valid_q2;
  logic signed [ProductWidth-1:0] product_re_q1;
  logic signed [ProductWidth-1:0] product_im_q1;
  logic        [  ShiftWidth-1:0] shift_q1;
  logic        [    TagWidth-1:0] tag_q1;
  kept_t                          kept_re_q2;
  kept_t                          kept_im_q2;
  logic        [    TagWidth-1:0] tag_q2;

  // Stage 1: gain product
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_re_q1 <= in_re * $signed({1'b0, in_gain});
      product_im_q1 <= in_im * $signed({1'b0, in_gain});
      shift_q1      <= in_shift;
      tag_q1        <= in_tag;
    end
  end

  // Stage 2: shift, keeping one bit for rounding
  function automatic kept_t shift_keep(logic signed [ProductWidth-1:0] product,
                                       logic [ShiftWidth-1:0] shift);
    logic signed [WideWidth-1:0] wide;
    kept_t kept;
    wide = (WideWidth'(product) <<< LeftShift) >>> shift;
    kept.value = wide[KeepWidth-1:0];
    kept.overflow = (wide[WideWidth-1:KeepWidth-1] != '0) && (wide[WideWidth-1:KeepWidth-1] != '1);
    kept.negative = wide[WideWidth-1];
    return kept;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q1) begin
      kept_re_q2 <= shift_keep(product_re_q1, shift_q1);
      kept_im_q2 <= shift_keep(product_im_q1, shift_q1);
      tag_q2     <= tag_q1;
    end
  end

  // Stage 3: round half up and saturate
  function automatic logic signed [OutWidth-1:0] round_saturate(kept_t kept);
    logic signed [KeepWidth:0] rounded;
    rounded = ((KeepWidth + 1)'(kept.value) + (KeepWidth + 1)'(1)) >>> 1;
    if (kept.overflow) begin
      return kept.negative ? OutMin : OutMax;
    end else if (rounded > (KeepWidth + 1)'(OutMax)) begin
      return OutMax;
    end
    return OutWidth'(rounded);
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
      out_re  <= round_saturate(kept_re_q2);
      out_im  <= round_saturate(kept_im_q2);
      out_tag <= tag_q2;
    end
  end

endmodule
