// Channel estimator reciprocal

module mgo_chanest_recip #(
    parameter int InWidth  = 48,
    parameter int OutWidth = 11
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [        InWidth-1:0] in_x,
    output logic                       out_valid,
    output logic [       OutWidth-1:0] out_mant,
    output logic [$clog2(InWidth)-1:0] out_exp,
    output logic                       out_zero
);

  localparam int ExpWidth = $clog2(InWidth);
  localparam int IndexBits = 6;
  localparam int SeedBits = 8;
  localparam int Frac = 15;
  localparam int FixWidth = Frac + 1;
  localparam int SeedShift = Frac - SeedBits;
  localparam int DropBits = Frac - OutWidth;

  // One Newton step takes the seed's seven good bits to fourteen, enough for the output.
  if (OutWidth + 2 > 2 * (SeedBits - 1) || InWidth < FixWidth) begin : g_bad_width
    $fatal(1, "mgo_chanest_recip: one Newton step does not reach %0d bits", OutWidth);
  end

  typedef logic [FixWidth-1:0] fix_t;

  typedef struct packed {
    logic [ExpWidth-1:0] exponent;
    logic                zero;
  } scale_t;

  logic   [  ExpWidth-1:0] msb;
  // Bits below the working precision are truncated.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [   InWidth-1:0] shifted;
  logic   [2*FixWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    norm_valid_q;
  fix_t                    norm_mant_q;
  scale_t                  norm_scale_q;
  logic                    seed_valid_q;
  logic   [  SeedBits-1:0] seed_d;
  logic   [  SeedBits-1:0] seed_q;
  scale_t                  seed_scale_q;
  logic                    error_valid_q;
  fix_t                    correction_q;
  scale_t                  error_scale_q;
  logic                    step_valid_q;
  fix_t                    recip_q;
  scale_t                  step_scale_q;
  fix_t                    operand;
  logic   [    OutWidth:0] rounded;

  // Stage 1: find the leading one and normalize to [1, 2)
  always_comb begin
    msb = '0;
    for (int position = 0; position < InWidth; position++) begin
      if (in_x[position]) begin
        msb = ExpWidth'(position);
      end
    end
  end

  assign shifted = in_x << (ExpWidth'(InWidth - 1) - msb);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
    end else if (norm_valid_q || in_valid) begin
      norm_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_mant_q  <= '0;
      norm_scale_q <= '0;
    end else if (in_valid) begin
      norm_mant_q           <= shifted[InWidth-1-:FixWidth];
      norm_scale_q.exponent <= msb;
      norm_scale_q.zero     <= in_x == '0;
    end
  end

  // Stage 2: table seed, as a fraction below one
  mgo_recip_seed u_seed (
      .index(norm_mant_q[Frac-1-:IndexBits]),
      .seed (seed_d)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q <= 1'b0;
    end else if (seed_valid_q || norm_valid_q) begin
      seed_valid_q <= norm_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= '0;
      seed_scale_q <= '0;
    end else if (norm_valid_q) begin
      seed_q       <= seed_d;
      seed_scale_q <= norm_scale_q;
    end
  end

  // Stages 3 and 4: one Newton step, y (2 - m y), with y the seed. Both products are the seed times
  // a 16-bit value, so one multiplier serves them in consecutive cycles: m y while the seed stage is
  // valid, then y (2 - m y). The normalized value and the seed hold for both cycles.
  assign operand = error_valid_q ? correction_q : norm_mant_q;
  assign product = (2 * FixWidth)'(operand * seed_q) << SeedShift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else if (error_valid_q || seed_valid_q) begin
      error_valid_q <= seed_valid_q;
    end
  end

  // Two sits one bit above the format, so 2 - m y is formed as -m y modulo 2^(Frac + 1).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correction_q  <= '0;
      error_scale_q <= '0;
    end else if (seed_valid_q) begin
      correction_q  <= -fix_t'(product >> Frac);
      error_scale_q <= seed_scale_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else if (step_valid_q || error_valid_q) begin
      step_valid_q <= error_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= '0;
      step_scale_q <= '0;
    end else if (error_valid_q) begin
      recip_q      <= fix_t'(product >> Frac);
      step_scale_q <= error_scale_q;
    end
  end

  // Stage 5: round and saturate
  assign rounded = (OutWidth + 1)'((recip_q + (fix_t'(1) << (DropBits - 1))) >> DropBits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_valid || step_valid_q) begin
      out_valid <= step_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_zero <= '0;
      out_mant <= '0;
      out_exp  <= '0;
    end else if (step_valid_q) begin
      out_zero <= step_scale_q.zero;
      if (step_scale_q.zero) begin
        out_mant <= '1;
        out_exp  <= '0;
      end else begin
        out_mant <= rounded[OutWidth] ? '1 : rounded[OutWidth-1:0];
        out_exp  <= step_scale_q.exponent;
      end
    end
  end

endmodule
