// Channel smoothing across frequency

module mgo_chanest_smooth
  import mgo_pkg::*;
#(
    parameter int LsWidth = SampleWidth + 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  ce_cfg_t                   cfg,
    input  logic                      in_valid,
    input  logic                      in_real,
    input  logic                      in_train,
    input  logic                      in_last,
    input  bin_t                      in_bin,
    input  logic signed [LsWidth-1:0] in_re,
    input  logic signed [LsWidth-1:0] in_im,
    output logic                      out_valid,
    output logic                      out_train,
    output logic                      out_last,
    output bin_t                      out_bin,
    output cplx16_t                   out_h
);

  // Widths
  localparam int PairWidth = LsWidth + 1;
  localparam int WeightWidth = 8;
  localparam int WeightFrac = 7;
  localparam int ProductWidth = PairWidth + WeightWidth + 1;
  localparam int SmoothWidth = ProductWidth + 2;
  localparam int WindowTaps = 5;
  localparam logic [WeightWidth-1:0] UnitWeight = WeightWidth'(1 << WeightFrac);

  typedef logic signed [LsWidth-1:0] ls_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SmoothWidth-1:0] smooth_t;

  // One tone of the window
  typedef struct packed {
    logic train;
    logic real_bin;
    logic last;
    bin_t bin;
    ls_t  re;
    ls_t  im;
  } entry_t;

  typedef struct packed {
    logic                   train;
    logic                   last;
    bin_t                   bin;
    logic [WeightWidth-1:0] weight_center;
    logic [WeightWidth-1:0] weight_inner;
    logic [WeightWidth-1:0] weight_outer;
    ls_t                    center_re;
    ls_t                    center_im;
    pair_t                  inner_re;
    pair_t                  inner_im;
    pair_t                  outer_re;
    pair_t                  outer_im;
  } taps_t;

  typedef struct packed {
    logic     train;
    logic     last;
    bin_t     bin;
    product_t center_re;
    product_t center_im;
    product_t inner_re;
    product_t inner_im;
    product_t outer_re;
    product_t outer_im;
  } products_t;

  typedef struct packed {
    logic    train;
    logic    last;
    bin_t    bin;
    smooth_t re;
    smooth_t im;
  } sum_t;

  entry_t                     entry_d;
  entry_t    [WindowTaps-1:0] window_q;
  logic                       center_valid_q;
  logic                       full5_d;
  logic                       full3_d;
  taps_t                      taps_d5;
  logic                       taps_valid_q5;
  taps_t                      taps_q5;
  logic                       products_valid_q6;
  products_t                  products_q6;
  logic                       sum_valid_q7;
  sum_t                       sum_q7;

  assign entry_d.train    = in_train;
  assign entry_d.real_bin = in_real;
  assign entry_d.last     = in_last;
  assign entry_d.bin      = in_bin;
  assign entry_d.re       = in_re;
  assign entry_d.im       = in_im;

  // Five-tone window, cleared at the start of every pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q       <= '0;
      center_valid_q <= 1'b0;
    end else if (clear) begin
      window_q       <= '0;
      center_valid_q <= 1'b0;
    end else if (in_valid || center_valid_q) begin
      center_valid_q <= in_valid & window_q[1].real_bin;
      if (in_valid) begin
        window_q <= {window_q[WindowTaps-2:0], entry_d};
      end
    end
  end

  // Widest symmetric window of training tones
  assign full5_d = cfg.smooth_taps >= 2'd2 && window_q[0].train && window_q[1].train &&
      window_q[2].train && window_q[3].train && window_q[4].train;
  assign full3_d = cfg.smooth_taps >= 2'd1 && window_q[1].train && window_q[2].train &&
      window_q[3].train;

  always_comb begin
    taps_d5.train     = window_q[2].train;
    taps_d5.last      = window_q[2].last;
    taps_d5.bin       = window_q[2].bin;
    taps_d5.center_re = window_q[2].re;
    taps_d5.center_im = window_q[2].im;
    taps_d5.inner_re  = pair_t'(window_q[1].re) + pair_t'(window_q[3].re);
    taps_d5.inner_im  = pair_t'(window_q[1].im) + pair_t'(window_q[3].im);
    taps_d5.outer_re  = pair_t'(window_q[0].re) + pair_t'(window_q[4].re);
    taps_d5.outer_im  = pair_t'(window_q[0].im) + pair_t'(window_q[4].im);
    if (full5_d) begin
      taps_d5.weight_center = cfg.w5_center;
      taps_d5.weight_inner  = cfg.w5_inner;
      taps_d5.weight_outer  = cfg.w5_outer;
    end else if (full3_d) begin
      taps_d5.weight_center = cfg.w3_center;
      taps_d5.weight_inner  = cfg.w3_side;
      taps_d5.weight_outer  = '0;
    end else begin
      taps_d5.weight_center = UnitWeight;
      taps_d5.weight_inner  = '0;
      taps_d5.weight_outer  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_valid_q5 <= 1'b0;
    end else if (taps_valid_q5 || center_valid_q) begin
      taps_valid_q5 <= center_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (center_valid_q) begin
      taps_q5 <= taps_d5;
    end
  end

  // Weight the taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_valid_q6 <= 1'b0;
    end else if (products_valid_q6 || taps_valid_q5) begin
      products_valid_q6 <= taps_valid_q5;
    end
  end

  always_ff @(posedge clk) begin
    if (taps_valid_q5) begin
      products_q6.train     <= taps_q5.train;
      products_q6.last      <= taps_q5.last;
      products_q6.bin       <= taps_q5.bin;
      products_q6.center_re <= taps_q5.center_re * $signed({1'b0, taps_q5.weight_center});
      products_q6.center_im <= taps_q5.center_im * $signed({1'b0, taps_q5.weight_center});
      products_q6.inner_re  <= taps_q5.inner_re * $signed({1'b0, taps_q5.weight_inner});
      products_q6.inner_im  <= taps_q5.inner_im * $signed({1'b0, taps_q5.weight_inner});
      products_q6.outer_re  <= taps_q5.outer_re * $signed({1'b0, taps_q5.weight_outer});
      products_q6.outer_im  <= taps_q5.outer_im * $signed({1'b0, taps_q5.weight_outer});
    end
  end

  // Add the weighted taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q7 <= 1'b0;
    end else if (sum_valid_q7 || products_valid_q6) begin
      sum_valid_q7 <= products_valid_q6;
    end
  end

  always_ff @(posedge clk) begin
    if (products_valid_q6) begin
      sum_q7.train <= products_q6.train;
      sum_q7.last <= products_q6.last;
      sum_q7.bin <= products_q6.bin;
      sum_q7.re    <= smooth_t'(products_q6.center_re) + smooth_t'(products_q6.inner_re) +
          smooth_t'(products_q6.outer_re);
      sum_q7.im    <= smooth_t'(products_q6.center_im) + smooth_t'(products_q6.inner_im) +
          smooth_t'(products_q6.outer_im);
    end
  end

  // Round and saturate the smoothed estimate
  function automatic logic signed [SampleWidth-1:0] round_weight(smooth_t value);
    smooth_t rounded;
    rounded = (value + smooth_t'(1 << (WeightFrac - 1))) >>> WeightFrac;
    if (rounded > smooth_t'(32767)) begin
      return 16'sd32767;
    end else if (rounded < -smooth_t'(32768)) begin
      return -16'sd32768;
    end
    return SampleWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_valid || sum_valid_q7) begin
      out_valid <= sum_valid_q7;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid_q7) begin
      out_train <= sum_q7.train;
      out_last  <= sum_q7.last;
      out_bin   <= sum_q7.bin;
      out_h.re  <= round_weight(sum_q7.re);
      out_h.im  <= round_weight(sum_q7.im);
    end
  end

endmodule
