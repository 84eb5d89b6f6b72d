// Equalizer exponent shift, pilot rounding and gain

module mgo_eq_scale
  import mgo_pkg::*;
#(
    parameter int InWidth     = 33,
    parameter int GainWidth   = 11,
    parameter int ShiftWidth  = 6,
    parameter int ScaledWidth = 23,
    parameter int OutWidth    = 22,
    parameter int TagWidth    = 1,
    parameter int Copies      = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  fft_size_e                    size,
    input  logic        [    Copies-1:0] in_valid,
    input  logic signed [   InWidth-1:0] in_re,
    input  logic signed [   InWidth-1:0] in_im,
    input  logic        [ShiftWidth-1:0] in_shift_re,
    input  logic        [ShiftWidth-1:0] in_shift_im,
    input  logic                         in_pilot,
    input  unit_value_e                  in_turn_re,
    input  unit_value_e                  in_turn_im,
    input  logic                         in_last,
    input  bin_t                         in_bin,
    input  logic        [ GainWidth-1:0] in_gain,
    input  logic        [  TagWidth-1:0] in_tag,
    output logic                         pilot_valid,
    output cplx16_t                      pilot_c,
    output tone_index_t                  pilot_tone,
    output logic                         pilot_last,
    output logic        [    Copies-1:0] out_valid,
    output logic signed [  OutWidth-1:0] out_re,
    output logic signed [  OutWidth-1:0] out_im,
    output bin_t                         out_bin,
    output logic        [  TagWidth-1:0] out_tag
);

  // Widths
  localparam int RotWidth = InWidth + 1;
  localparam int KeepWidth = ScaledWidth + 2;
  localparam int LeftShift = 2 ** ShiftWidth - 1 - 32;
  localparam int WideWidth = RotWidth + LeftShift;
  localparam int ProductWidth = ScaledWidth + GainWidth + 1;
  localparam int GainFrac = 12;

  if (LeftShift <= 0 || WideWidth <= KeepWidth) begin : g_bad_width
    $fatal(1, "mgo_eq_scale: shift range does not fit the widths");
  end

  if (OutWidth < ScaledWidth + GainWidth - GainFrac) begin : g_bad_out_width
    $fatal(1, "mgo_eq_scale: output too narrow for the gain product");
  end

  typedef logic signed [RotWidth-1:0] rot_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [OutWidth-1:0] out_t;

  // Shifted value with one extra fraction bit for the rounding
  typedef struct packed {
    logic signed [KeepWidth-1:0] value;
    logic                        overflow;
    logic                        negative;
  } kept_t;

  typedef struct packed {
    kept_t                re;
    kept_t                im;
    logic                 pilot;
    logic                 last;
    bin_t                 bin;
    logic [GainWidth-1:0] gain;
    logic [TagWidth-1:0]  tag;
  } shifted_t;

  typedef struct packed {
    scaled_t              re;
    scaled_t              im;
    bin_t                 bin;
    logic [GainWidth-1:0] gain;
    logic [TagWidth-1:0]  tag;
  } scaled_stage_t;

  typedef struct packed {
    product_t            re;
    product_t            im;
    bin_t                bin;
    logic [TagWidth-1:0] tag;
  } product_stage_t;

  typedef struct packed {
    out_t                re;
    out_t                im;
    bin_t                bin;
    logic [TagWidth-1:0] tag;
  } out_stage_t;

  rot_t                        rot_re;
  rot_t                        rot_im;
  shifted_t                    shifted_d3;
  shifted_t                    shifted_q3;
  logic           [Copies-1:0] valid_q3;
  logic           [Copies-1:0] scaled_in_valid;
  scaled_stage_t               scaled_d4;
  scaled_stage_t               scaled_q4;
  logic           [Copies-1:0] valid_q4;
  product_stage_t              product_d5;
  product_stage_t              product_q5;
  logic           [Copies-1:0] valid_q5;
  out_stage_t                  out_d6;
  out_stage_t                  out_q6;

  // Stage 3: turn a pilot by conj(P), an exact swap and negation. A data tone comes with +1, and
  // each part has its own copy of the select.
  always_comb begin
    unique case (in_turn_re)
      ValPlusOne:  rot_re = rot_t'(in_re);
      ValPlusJ:    rot_re = rot_t'(in_im);
      ValMinusOne: rot_re = -rot_t'(in_re);
      default:     rot_re = -rot_t'(in_im);
    endcase
    unique case (in_turn_im)
      ValPlusOne:  rot_im = rot_t'(in_im);
      ValPlusJ:    rot_im = -rot_t'(in_re);
      ValMinusOne: rot_im = -rot_t'(in_im);
      default:     rot_im = rot_t'(in_re);
    endcase
  end

  // Shift right by the amount from a left shift of LeftShift, keeping one bit below the result
  function automatic kept_t shift_keep(rot_t value, logic [ShiftWidth-1:0] shift);
    logic signed [WideWidth-1:0] wide;
    kept_t kept;
    wide = (WideWidth'(value) <<< LeftShift) >>> shift;
    kept.value = wide[KeepWidth-1:0];
    kept.overflow = (wide[WideWidth-1:KeepWidth-1] != '0) && (wide[WideWidth-1:KeepWidth-1] != '1);
    kept.negative = value[RotWidth-1];
    return kept;
  endfunction

  assign shifted_d3.re    = shift_keep(rot_re, in_shift_re);
  assign shifted_d3.im    = shift_keep(rot_im, in_shift_im);
  assign shifted_d3.pilot = in_pilot;
  assign shifted_d3.last  = in_last;
  assign shifted_d3.bin   = in_bin;
  assign shifted_d3.gain  = in_gain;
  assign shifted_d3.tag   = in_tag;

  mgo_eq_stage #(
      .Width ($bits(shifted_t)),
      .Copies(Copies)
  ) u_shifted (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (shifted_d3),
      .out_valid(valid_q3),
      .out_data (shifted_q3)
  );

  // Stage 4: round half up and saturate, to 16 bits for a pilot
  function automatic logic signed [KeepWidth-1:0] round_saturate(kept_t kept, int width);
    logic signed [KeepWidth:0] rounded;
    logic signed [KeepWidth:0] limit;
    limit   = ((KeepWidth + 1)'(1) <<< (width - 1)) - (KeepWidth + 1)'(1);
    rounded = ((KeepWidth + 1)'(kept.value) + (KeepWidth + 1)'(1)) >>> 1;
    if (kept.overflow) begin
      rounded = kept.negative ? -limit - (KeepWidth + 1)'(1) : limit;
    end else if (rounded > limit) begin
      rounded = limit;
    end else if (rounded < -limit - (KeepWidth + 1)'(1)) begin
      rounded = -limit - (KeepWidth + 1)'(1);
    end
    return KeepWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid <= 1'b0;
    end else if (pilot_valid || valid_q3[0]) begin
      pilot_valid <= valid_q3[0] && shifted_q3.pilot;
    end
  end

  // Spread the pilot registers over two enable copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_c.re <= '0;
    end else if (valid_q3[1] && shifted_q3.pilot) begin
      pilot_c.re <= SampleWidth'(round_saturate(shifted_q3.re, SampleWidth));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_c.im <= '0;
      pilot_tone <= '0;
      pilot_last <= '0;
    end else if (valid_q3[2] && shifted_q3.pilot) begin
      pilot_c.im <= SampleWidth'(round_saturate(shifted_q3.im, SampleWidth));
      pilot_tone <= bin_to_tone(shifted_q3.bin, size);
      pilot_last <= shifted_q3.last;
    end
  end

  assign scaled_in_valid = valid_q3 & ~{Copies{shifted_q3.pilot}};
  assign scaled_d4.re    = ScaledWidth'(round_saturate(shifted_q3.re, ScaledWidth));
  assign scaled_d4.im    = ScaledWidth'(round_saturate(shifted_q3.im, ScaledWidth));
  assign scaled_d4.bin   = shifted_q3.bin;
  assign scaled_d4.gain  = shifted_q3.gain;
  assign scaled_d4.tag   = shifted_q3.tag;

  mgo_eq_stage #(
      .Width ($bits(scaled_stage_t)),
      .Copies(Copies)
  ) u_scaled (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scaled_in_valid),
      .in_data  (scaled_d4),
      .out_valid(valid_q4),
      .out_data (scaled_q4)
  );

  // Stage 5: gain product
  assign product_d5.re  = scaled_q4.re * $signed({1'b0, scaled_q4.gain});
  assign product_d5.im  = scaled_q4.im * $signed({1'b0, scaled_q4.gain});
  assign product_d5.bin = scaled_q4.bin;
  assign product_d5.tag = scaled_q4.tag;

  mgo_eq_stage #(
      .Width ($bits(product_stage_t)),
      .Copies(Copies)
  ) u_product (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q4),
      .in_data  (product_d5),
      .out_valid(valid_q5),
      .out_data (product_q5)
  );

  // Stage 6: drop the gain fraction, rounding half up. The output holds every product, so the
  // saturation is left to the rotated value.
  function automatic out_t gain_round(product_t value);
    return OutWidth'((value + (product_t'(1) <<< (GainFrac - 1))) >>> GainFrac);
  endfunction

  assign out_d6.re  = gain_round(product_q5.re);
  assign out_d6.im  = gain_round(product_q5.im);
  assign out_d6.bin = product_q5.bin;
  assign out_d6.tag = product_q5.tag;

  mgo_eq_stage #(
      .Width ($bits(out_stage_t)),
      .Copies(Copies)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q5),
      .in_data  (out_d6),
      .out_valid(out_valid),
      .out_data (out_q6)
  );

  assign out_re  = out_q6.re;
  assign out_im  = out_q6.im;
  assign out_bin = out_q6.bin;
  assign out_tag = out_q6.tag;

endmodule
