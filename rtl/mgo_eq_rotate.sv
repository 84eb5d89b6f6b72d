// Equalizer rotation phasor

module mgo_eq_rotate #(
    parameter int AngleWidth = 18,
    parameter int Copies     = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [    Copies-1:0] in_valid,
    input  logic        [AngleWidth-1:0] in_angle,
    output logic signed [          16:0] out_re,
    output logic signed [          16:0] out_im,
    output logic signed [          16:0] out_re_copy,
    output logic signed [          16:0] out_im_copy
);

  // Angle fields: quadrant, table segment and offset from the segment centre
  localparam int SegmentBits = 9;
  localparam int IndexBits = AngleWidth - 2 - SegmentBits;
  localparam int TableBits = 15;
  localparam int PartWidth = TableBits + 1;
  localparam int PhasorWidth = PartWidth + 1;
  localparam int OffsetWidth = SegmentBits + 1;
  localparam int SlopeWidth = 14;
  localparam int CorrectionShift = 3;
  localparam int ProductWidth = SlopeWidth + PartWidth - CorrectionShift;
  localparam int ProductShift = 17;

  // 8 pi scaled by 2^7, so that the slope is the offset in radians times 2^20
  localparam int SlopeScale = 3217;
  localparam int SlopeFrac = 7;

  if (IndexBits != 7) begin : g_bad_angle
    $fatal(1, "mgo_eq_rotate: the table is built for an 18-bit angle");
  end

  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [SlopeWidth-1:0] slope_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [PhasorWidth-1:0] phasor_t;

  // Table index twice, one copy per table half, because each index bit feeds most of the table
  typedef struct packed {
    logic [IndexBits-2:0] cos_index;
    logic [IndexBits-2:0] sin_index;
    logic                 mirror;
    logic [1:0]           quadrant;
    slope_t               slope;
  } index_t;

  typedef struct packed {
    part_t  re;
    part_t  im;
    slope_t slope;
  } centre_t;

  typedef struct packed {
    part_t    re;
    part_t    im;
    product_t re_slope;
    product_t im_slope;
  } slope_stage_t;

  // The phasor leaves twice, once for each multiplier that reads it
  typedef struct packed {
    phasor_t re;
    phasor_t im;
    phasor_t re_copy;
    phasor_t im_copy;
  } phasor_stage_t;

  logic          [   IndexBits-1:0] segment;
  logic signed   [ OffsetWidth-1:0] offset;
  logic signed   [OffsetWidth+12:0] offset_scaled;
  index_t                           index_d1;
  index_t                           index_q1;
  logic          [      Copies-1:0] valid_q1;
  logic          [   TableBits-1:0] table_cos;
  logic          [   TableBits-1:0] table_sin;
  logic          [   TableBits-1:0] mirror_cos;
  logic          [   TableBits-1:0] mirror_sin;
  centre_t                          centre_d2;
  centre_t                          centre_q2;
  logic          [      Copies-1:0] valid_q2;
  slope_stage_t                     slope_d3;
  slope_stage_t                     slope_q3;
  logic          [      Copies-1:0] valid_q3;
  phasor_t                          phasor_re;
  phasor_t                          phasor_im;
  phasor_stage_t                    phasor_d4;
  phasor_stage_t                    phasor_q4;
  // The phasor is aligned with the gain stage by latency, so its valid is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [      Copies-1:0] valid_q4;
  // Each table instance serves one half of the pair.
  logic          [   TableBits-1:0] unused_cos;
  logic          [   TableBits-1:0] unused_sin;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1: table index and slope. The second half of a quadrant reads the first half backwards
  // with cos and sin swapped, because the segment centres are symmetric about pi/4.
  assign segment = in_angle[AngleWidth-3-:IndexBits];
  assign offset = $signed({1'b0, in_angle[SegmentBits-1:0]}) - OffsetWidth'(1 << (SegmentBits - 1));
  assign offset_scaled = (OffsetWidth + 13)'(offset) * (OffsetWidth + 13)'(SlopeScale) +
      (OffsetWidth + 13)'(1 << (SlopeFrac - 1));

  assign index_d1.cos_index = segment[IndexBits-1] ? ~segment[IndexBits-2:0] : segment[IndexBits-2:0];
  assign index_d1.sin_index = index_d1.cos_index;
  assign index_d1.mirror = segment[IndexBits-1];
  assign index_d1.quadrant = in_angle[AngleWidth-1-:2];
  assign index_d1.slope = SlopeWidth'(offset_scaled >>> SlopeFrac);

  mgo_eq_stage #(
      .Width   ($bits(index_t)),
      .Copies  (Copies),
      .KeepData(1)
  ) u_index (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_data  (index_d1),
      .out_valid(valid_q1),
      .out_data (index_q1)
  );

  // Stage 2: segment centre, turned into its quadrant
  mgo_eq_phasor u_cos_table (
      .index    (index_q1.cos_index),
      .cos_value(table_cos),
      .sin_value(unused_sin)
  );

  mgo_eq_phasor u_sin_table (
      .index    (index_q1.sin_index),
      .cos_value(unused_cos),
      .sin_value(table_sin)
  );

  assign mirror_cos = index_q1.mirror ? table_sin : table_cos;
  assign mirror_sin = index_q1.mirror ? table_cos : table_sin;

  always_comb begin
    part_t cos_part;
    part_t sin_part;
    cos_part = part_t'({1'b0, mirror_cos});
    sin_part = part_t'({1'b0, mirror_sin});
    centre_d2.slope = index_q1.slope;
    unique case (index_q1.quadrant)
      2'd0: begin
        centre_d2.re = cos_part;
        centre_d2.im = sin_part;
      end
      2'd1: begin
        centre_d2.re = -sin_part;
        centre_d2.im = cos_part;
      end
      2'd2: begin
        centre_d2.re = -cos_part;
        centre_d2.im = -sin_part;
      end
      default: begin
        centre_d2.re = sin_part;
        centre_d2.im = -cos_part;
      end
    endcase
  end

  mgo_eq_stage #(
      .Width ($bits(centre_t)),
      .Copies(Copies)
  ) u_centre (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q1),
      .in_data  (centre_d2),
      .out_valid(valid_q2),
      .out_data (centre_q2)
  );

  // Stage 3: slope times the centre, for the first-order correction
  assign slope_d3.re       = centre_q2.re;
  assign slope_d3.im       = centre_q2.im;
  assign slope_d3.re_slope = centre_q2.slope * $signed(centre_q2.re[PartWidth-1:CorrectionShift]);
  assign slope_d3.im_slope = centre_q2.slope * $signed(centre_q2.im[PartWidth-1:CorrectionShift]);

  mgo_eq_stage #(
      .Width ($bits(slope_stage_t)),
      .Copies(Copies)
  ) u_slope (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q2),
      .in_data  (slope_d3),
      .out_valid(valid_q3),
      .out_data (slope_q3)
  );

  // Stage 4: add the correction, (c + j s)(1 + j d)
  function automatic phasor_t correction(product_t value);
    return PhasorWidth'((value + (product_t'(1) <<< (ProductShift - 1))) >>> ProductShift);
  endfunction

  assign phasor_re = phasor_t'(slope_q3.re) - correction(slope_q3.im_slope);
  assign phasor_im = phasor_t'(slope_q3.im) + correction(slope_q3.re_slope);
  assign phasor_d4 = {phasor_re, phasor_im, phasor_re, phasor_im};

  mgo_eq_stage #(
      .Width   ($bits(phasor_stage_t)),
      .Copies  (Copies),
      .KeepData(1)
  ) u_phasor (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q3),
      .in_data  (phasor_d4),
      .out_valid(valid_q4),
      .out_data (phasor_q4)
  );

  assign out_re      = phasor_q4.re;
  assign out_im      = phasor_q4.im;
  assign out_re_copy = phasor_q4.re_copy;
  assign out_im_copy = phasor_q4.im_copy;

endmodule
