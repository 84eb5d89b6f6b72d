// Channel smoothing across frequency

module mgo_chanest_smooth
  import mgo_pkg::*;
#(
    parameter int LsWidth = SampleWidth + 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  ce_cfg_t                       cfg,
    input  logic                          in_valid,
    input  logic                          in_real,
    input  logic                          in_train,
    input  logic signed [    LsWidth-1:0] in_re,
    input  logic signed [    LsWidth-1:0] in_im,
    output logic                          out_valid,
    output logic                          out_train,
    output logic signed [SampleWidth-1:0] out_part
);

  // Widths
  localparam int PairWidth = LsWidth + 1;
  localparam int WeightWidth = 8;
  localparam int WeightFrac = 7;
  localparam int ProductWidth = PairWidth + WeightWidth + 1;
  localparam int SmoothWidth = ProductWidth + 2;
  localparam int WindowTaps = 5;
  localparam int WindowCopies = WindowTaps;
  localparam logic [WeightWidth-1:0] UnitWeight = WeightWidth'(1 << WeightFrac);

  typedef logic signed [LsWidth-1:0] ls_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [SmoothWidth-1:0] smooth_t;

  // One tone of the window, flags and parts apart because only the flags are reset
  typedef struct packed {
    logic train;
    logic real_bin;
  } flags_t;

  typedef struct packed {
    ls_t re;
    ls_t im;
  } parts_t;

  // Taps of one part, real or imaginary
  typedef struct packed {
    logic [WeightWidth-1:0] weight_center;
    logic [WeightWidth-1:0] weight_inner;
    logic [WeightWidth-1:0] weight_outer;
    ls_t                    center;
    pair_t                  inner;
    pair_t                  outer;
  } taps_t;

  typedef struct packed {
    product_t center;
    product_t inner;
    product_t outer;
  } products_t;

  flags_t    [  WindowTaps-1:0] flags_q;
  parts_t    [  WindowTaps-1:0] window_q;
  flags_t                       flags_d;
  parts_t                       parts_d;
  flags_t                       flags_in_q;
  parts_t                       parts_in_q;
  logic      [WindowCopies-1:0] shift_q;
  logic                         center_valid_q;
  logic                         center_train_q;
  logic                         full5;
  logic                         full3;
  taps_t                        taps_d;
  logic                         center_start;
  logic      [             1:0] taps_load_q;
  logic                         taps_first_q;
  taps_t                        taps_q;
  logic                         taps_train_q;
  logic      [             1:0] products_load_q;
  logic                         products_first_q;
  products_t                    products_q;
  logic                         products_train_q;
  logic                         sum_load_q;
  logic                         sum_first_q;
  smooth_t                      sum_q;
  logic                         round_load_q;

  assign flags_d.train    = in_train;
  assign flags_d.real_bin = in_real;
  assign parts_d.re       = in_re;
  assign parts_d.im       = in_im;

  // Copies of the window shift, one per tap. Synthesis would merge them, so they are kept.
  for (genvar copy = 0; copy < WindowCopies; copy++) begin : g_shift
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_q[copy] <= 1'b0;
      end else if (shift_q[copy] || in_valid) begin
        shift_q[copy] <= in_valid;
      end
    end
  end

  // Five-tone window. The shift lands one cycle after the tone, so that every copy of the enable
  // comes from a register. Only the flags are cleared at the start of a pass, because a part beside
  // a tone that is not a training tone gets a zero weight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_in_q <= '0;
      parts_in_q <= '0;
    end else if (in_valid) begin
      flags_in_q <= flags_d;
      parts_in_q <= parts_d;
    end
  end

  for (genvar tap = 0; tap < WindowTaps; tap++) begin : g_window
    if (tap == 0) begin : g_first
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flags_q[tap] <= '0;
        end else if (clear) begin
          flags_q[tap] <= '0;
        end else if (shift_q[tap]) begin
          flags_q[tap] <= flags_in_q;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q[tap] <= '0;
        end else if (shift_q[tap]) begin
          window_q[tap] <= parts_in_q;
        end
      end
    end else begin : g_next
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flags_q[tap] <= '0;
        end else if (clear) begin
          flags_q[tap] <= '0;
        end else if (shift_q[tap]) begin
          flags_q[tap] <= flags_q[tap-1];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q[tap] <= '0;
        end else if (shift_q[tap]) begin
          window_q[tap] <= window_q[tap-1];
        end
      end
    end
  end

  // A tone reaches the centre two slots after it entered the window
  assign center_start = shift_q[0] && flags_q[1].real_bin && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_valid_q <= 1'b0;
    end else if (center_valid_q || center_start) begin
      center_valid_q <= center_start;
    end
  end

  // Widest symmetric window of training tones
  assign full5 = cfg.smooth_taps >= 2'd2 && flags_q[0].train && flags_q[1].train &&
      flags_q[2].train && flags_q[3].train && flags_q[4].train;
  assign full3 = cfg.smooth_taps >= 2'd1 && flags_q[1].train && flags_q[2].train &&
      flags_q[3].train;

  // Take the real parts in the first cycle of the slot and the imaginary parts in the second
  always_comb begin
    if (center_valid_q) begin
      taps_d.center = window_q[2].re;
      taps_d.inner  = pair_t'(window_q[1].re) + pair_t'(window_q[3].re);
      taps_d.outer  = pair_t'(window_q[0].re) + pair_t'(window_q[4].re);
    end else begin
      taps_d.center = window_q[2].im;
      taps_d.inner  = pair_t'(window_q[1].im) + pair_t'(window_q[3].im);
      taps_d.outer  = pair_t'(window_q[0].im) + pair_t'(window_q[4].im);
    end
    if (full5) begin
      taps_d.weight_center = cfg.w5_center;
      taps_d.weight_inner  = cfg.w5_inner;
      taps_d.weight_outer  = cfg.w5_outer;
    end else if (full3) begin
      taps_d.weight_center = cfg.w3_center;
      taps_d.weight_inner  = cfg.w3_side;
      taps_d.weight_outer  = '0;
    end else begin
      taps_d.weight_center = UnitWeight;
      taps_d.weight_inner  = '0;
      taps_d.weight_outer  = '0;
    end
  end

  // Stage flags. A load flag is high in both cycles of a slot and enables the stage registers, in
  // two copies where a stage holds more than 64 bits. Synthesis would merge the copies, so each is
  // kept in its own process. A first flag marks the cycle of the real part.
  for (genvar copy = 0; copy < 2; copy++) begin : g_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taps_load_q[copy]     <= 1'b0;
        products_load_q[copy] <= 1'b0;
      end else if (taps_load_q[copy] || products_load_q[copy] || center_start) begin
        taps_load_q[copy]     <= center_start || center_valid_q;
        products_load_q[copy] <= taps_load_q[copy];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_load_q       <= 1'b0;
      round_load_q     <= 1'b0;
      taps_first_q     <= 1'b0;
      products_first_q <= 1'b0;
      sum_first_q      <= 1'b0;
    end else if (products_load_q[0] || sum_load_q || round_load_q || center_valid_q || taps_first_q ||
                 products_first_q || sum_first_q) begin
      sum_load_q       <= products_load_q[0];
      round_load_q     <= sum_load_q;
      taps_first_q     <= center_valid_q;
      products_first_q <= taps_first_q;
      sum_first_q      <= products_first_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q.weight_center <= '0;
      taps_q.weight_inner <= '0;
      taps_q.weight_outer <= '0;
      taps_q.center <= '0;
    end else if (taps_load_q[0]) begin
      taps_q.weight_center <= taps_d.weight_center;
      taps_q.weight_inner  <= taps_d.weight_inner;
      taps_q.weight_outer  <= taps_d.weight_outer;
      taps_q.center        <= taps_d.center;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q.inner <= '0;
      taps_q.outer <= '0;
    end else if (taps_load_q[1]) begin
      taps_q.inner <= taps_d.inner;
      taps_q.outer <= taps_d.outer;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_train_q <= '0;
    end else if (center_valid_q) begin
      center_train_q <= flags_q[2].train;
    end
  end

  // Weight the taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_q.center <= '0;
      products_q.inner  <= '0;
    end else if (products_load_q[0]) begin
      products_q.center <= taps_q.center * $signed({1'b0, taps_q.weight_center});
      products_q.inner  <= taps_q.inner * $signed({1'b0, taps_q.weight_inner});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_q.outer <= '0;
    end else if (products_load_q[1]) begin
      products_q.outer <= taps_q.outer * $signed({1'b0, taps_q.weight_outer});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_train_q <= '0;
    end else if (taps_first_q) begin
      taps_train_q <= center_train_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      products_train_q <= '0;
    end else if (products_first_q) begin
      products_train_q <= taps_train_q;
    end
  end

  // Add the weighted taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (sum_load_q) begin
      sum_q <= smooth_t'(products_q.center) + smooth_t'(products_q.inner) +
          smooth_t'(products_q.outer);
    end
  end

  // Round half up and saturate, the real part first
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
    end else if (out_valid || sum_first_q) begin
      out_valid <= sum_first_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_part <= '0;
    end else if (round_load_q) begin
      out_part <= round_weight(sum_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_train <= '0;
    end else if (sum_first_q) begin
      out_train <= products_train_q;
    end
  end

endmodule
