// Pipelined reciprocal
module mgo_recip #(
    parameter int InWidth  = 40,
    parameter int OutWidth = 16,
    parameter int TagWidth = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic [        InWidth-1:0] in_x,
    input  logic [       TagWidth-1:0] in_tag,
    output logic                       out_valid,
    output logic [       OutWidth-1:0] out_mant,
    output logic [$clog2(InWidth)-1:0] out_exp,
    output logic                       out_zero,
    output logic [       TagWidth-1:0] out_tag
);

  localparam int ExpWidth = $clog2(InWidth);
  localparam int IndexBits = 6;
  localparam int SeedBits = 8;
  localparam int Frac = OutWidth + 4;
  localparam int FixWidth = Frac + 1;
  localparam int DropBits = Frac - OutWidth;

  // Each Newton-Raphson step doubles the seed's seven good bits.
  function automatic int newton_steps();
    int precision = SeedBits - 1;
    int steps = 0;
    while (precision < OutWidth + 2) begin
      precision = precision * 2;
      steps++;
    end
    return steps;
  endfunction

  localparam int NewtonSteps = newton_steps();
  /* verilator lint_off UNUSEDPARAM */
  // Latency is read by the instantiating unit.
  localparam int Latency = 4 + 2 * NewtonSteps;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [FixWidth-1:0] fix_t;

  typedef struct packed {
    logic [InWidth-1:0]  x;
    logic [ExpWidth-1:0] exponent;
    logic                zero;
    logic [TagWidth-1:0] tag;
  } count_t;

  typedef struct packed {
    fix_t                mant;
    fix_t                recip;
    logic [ExpWidth-1:0] exponent;
    logic                zero;
    logic [TagWidth-1:0] tag;
  } norm_t;

  logic                   count_valid_q1;
  count_t                 count_q1;
  logic   [ ExpWidth-1:0] msb_d1;
  logic                   norm_valid_q2;
  norm_t                  norm_q2;
  // Bits below the working precision are truncated.
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [  InWidth-1:0] shifted_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  fix_t                   mant_d2;
  logic                   seed_valid_q3;
  norm_t                  seed_q3;
  logic   [ SeedBits-1:0] seed_d3;
  logic   [NewtonSteps:0] step_valid;
  norm_t                  step_value     [NewtonSteps+1];
  logic   [   OutWidth:0] rounded_d4;

  // Stage 1: find the leading one
  always_comb begin
    msb_d1 = '0;
    for (int position = 0; position < InWidth; position++) begin
      if (in_x[position]) begin
        msb_d1 = ExpWidth'(position);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid_q1 <= 1'b0;
    end else begin
      count_valid_q1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      count_q1.x        <= in_x;
      count_q1.exponent <= msb_d1;
      count_q1.zero     <= in_x == '0;
      count_q1.tag      <= in_tag;
    end
  end

  // Stage 2: normalize to [1, 2)
  assign shifted_d2 = count_q1.x << (ExpWidth'(InWidth - 1) - count_q1.exponent);

  if (InWidth >= FixWidth) begin : g_truncate
    assign mant_d2 = shifted_d2[InWidth-1-:FixWidth];
  end else begin : g_extend
    assign mant_d2 = {shifted_d2, {(FixWidth - InWidth) {1'b0}}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid_q2 <= 1'b0;
    end else begin
      norm_valid_q2 <= count_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (count_valid_q1) begin
      norm_q2.mant     <= mant_d2;
      norm_q2.recip    <= '0;
      norm_q2.exponent <= count_q1.exponent;
      norm_q2.zero     <= count_q1.zero;
      norm_q2.tag      <= count_q1.tag;
    end
  end

  // Stage 3: table seed
  mgo_recip_seed u_seed (
      .index(norm_q2.mant[Frac-1-:IndexBits]),
      .seed (seed_d3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_valid_q3 <= 1'b0;
    end else begin
      seed_valid_q3 <= norm_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid_q2) begin
      seed_q3       <= norm_q2;
      seed_q3.recip <= {1'b0, seed_d3, {(Frac - SeedBits) {1'b0}}};
    end
  end

  assign step_valid[0] = seed_valid_q3;
  assign step_value[0] = seed_q3;

  // Newton-Raphson steps, one multiply per stage
  for (genvar step = 0; step < NewtonSteps; step++) begin : g_newton
    logic  [2*FixWidth-1:0] error_product;
    logic  [2*FixWidth-1:0] recip_product;
    logic                   error_valid_q;
    norm_t                  error_value_q;
    fix_t                   correction_q;

    // Form 2 - m * y
    assign error_product = step_value[step].mant * step_value[step].recip;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_valid_q <= 1'b0;
      end else begin
        error_valid_q <= step_valid[step];
      end
    end

    always_ff @(posedge clk) begin
      if (step_valid[step]) begin
        error_value_q <= step_value[step];
        // Two sits one bit above the format, so 2 - t is formed as -t modulo 2^(Frac+1).
        correction_q  <= -fix_t'(error_product >> Frac);
      end
    end

    // Form y * (2 - m * y)
    assign recip_product = error_value_q.recip * correction_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        step_valid[step+1] <= 1'b0;
      end else begin
        step_valid[step+1] <= error_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (error_valid_q) begin
        step_value[step+1]       <= error_value_q;
        step_value[step+1].recip <= fix_t'(recip_product >> Frac);
      end
    end
  end

  // Final stage: round and saturate
  assign rounded_d4 = (OutWidth + 1)'((step_value[NewtonSteps].recip +
      (fix_t'(1) << (DropBits - 1))) >> DropBits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= step_valid[NewtonSteps];
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid[NewtonSteps]) begin
      out_zero <= step_value[NewtonSteps].zero;
      out_tag  <= step_value[NewtonSteps].tag;
      if (step_value[NewtonSteps].zero) begin
        out_mant <= '1;
        out_exp  <= '0;
      end else begin
        out_mant <= rounded_d4[OutWidth] ? '1 : rounded_d4[OutWidth-1:0];
        out_exp  <= step_value[NewtonSteps].exponent;
      end
    end
  end

endmodule
