// Detector plateau metric

module mgo_detect_metric #(
    parameter int SumWidth = 16,
    parameter int EnergyWidth = 16
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          test_en,
    input  logic                          in_flush,
    input  logic                          in_valid,
    input  logic                          in_ready,
    input  logic signed [   SumWidth-1:0] in_sum_re,
    input  logic signed [   SumWidth-1:0] in_sum_im,
    input  logic        [EnergyWidth-1:0] in_energy,
    input  logic        [           15:0] threshold,
    input  logic        [           15:0] rearm_threshold,
    output logic                          out_valid,
    output logic                          out_ready,
    output logic                          out_above,
    output logic                          out_below
);

  // One multiplier serves the seven products of a sample over its slot. The sums must stay stable for
  // the three cycles after in_valid, which the detector guarantees because samples are 8 cycles apart.
  localparam int NumSteps = 9;
  localparam int OperandWidth = 17;
  localparam int ProdWidth = 32;
  localparam int WideWidth = ProdWidth + 1;

  typedef logic [ProdWidth-1:0] prod_t;
  typedef logic [WideWidth-1:0] wide_t;
  typedef logic signed [OperandWidth-1:0] operand_t;

  // Step sequence, behind a gate that closes once the last step has passed
  logic [NumSteps-1:0] step_q;
  logic step_clk;

  mgo_clock_gate u_step_gate (
      .clk    (clk),
      .en     (in_valid || step_q != '0 || in_flush),
      .test_en(test_en),
      .gclk   (step_clk)
  );

  always_ff @(posedge step_clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (in_valid || step_q != '0 || in_flush) begin
      step_q <= in_flush ? '0 : {step_q[NumSteps-2:0], in_valid};
    end
  end

  assign out_valid = step_q[NumSteps-1];

  // Register groups, each gated to the steps that write it
  logic prod_clk;
  logic corr_clk;
  logic energy_clk;
  logic thresh_clk;
  logic rearm_clk;
  logic result_clk;
  logic prod_en;
  logic corr_en;
  logic thresh_en;
  logic rearm_en;

  assign prod_en   = |step_q[5:0] || in_valid;
  assign corr_en   = step_q[0] || step_q[1];
  assign thresh_en = step_q[3] || step_q[4];
  assign rearm_en  = step_q[5] || step_q[6];

  mgo_clock_gate u_prod_gate (
      .clk    (clk),
      .en     (prod_en),
      .test_en(test_en),
      .gclk   (prod_clk)
  );

  mgo_clock_gate u_corr_gate (
      .clk    (clk),
      .en     (corr_en),
      .test_en(test_en),
      .gclk   (corr_clk)
  );

  mgo_clock_gate u_energy_gate (
      .clk    (clk),
      .en     (step_q[2]),
      .test_en(test_en),
      .gclk   (energy_clk)
  );

  mgo_clock_gate u_thresh_gate (
      .clk    (clk),
      .en     (thresh_en),
      .test_en(test_en),
      .gclk   (thresh_clk)
  );

  mgo_clock_gate u_rearm_gate (
      .clk    (clk),
      .en     (rearm_en),
      .test_en(test_en),
      .gclk   (rearm_clk)
  );

  mgo_clock_gate u_result_gate (
      .clk    (clk),
      .en     (step_q[7] || in_valid),
      .test_en(test_en),
      .gclk   (result_clk)
  );

  // Select the multiplier operands
  prod_t prod_q;
  prod_t energy_square_q;
  operand_t mul_a;
  operand_t mul_b;

  always_comb begin
    mul_a = operand_t'(in_sum_re);
    mul_b = operand_t'(in_sum_re);
    if (step_q[0]) begin
      mul_a = operand_t'(in_sum_im);
      mul_b = operand_t'(in_sum_im);
    end else if (step_q[1]) begin
      mul_a = operand_t'({1'b0, in_energy});
      mul_b = operand_t'({1'b0, in_energy});
    end else if (step_q[2]) begin
      mul_a = operand_t'({1'b0, threshold});
      mul_b = operand_t'({1'b0, prod_q[31:16]});
    end else if (step_q[3]) begin
      mul_a = operand_t'({1'b0, threshold});
      mul_b = operand_t'({1'b0, energy_square_q[15:0]});
    end else if (step_q[4]) begin
      mul_a = operand_t'({1'b0, rearm_threshold});
      mul_b = operand_t'({1'b0, energy_square_q[31:16]});
    end else if (step_q[5]) begin
      mul_a = operand_t'({1'b0, rearm_threshold});
      mul_b = operand_t'({1'b0, energy_square_q[15:0]});
    end
  end

  // Every product is below 2^32, so the low 32 bits of the signed product are exact.
  always_ff @(posedge prod_clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q <= '0;
    end else if (prod_en) begin
      prod_q <= prod_t'(mul_a * mul_b);
    end
  end

  // Sum the squares of P
  prod_t corr_q;

  always_ff @(posedge corr_clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q <= '0;
    end else begin
      if (step_q[0]) begin
        corr_q <= prod_q;
      end else if (step_q[1]) begin
        corr_q <= corr_q + prod_q;
      end
    end
  end

  always_ff @(posedge energy_clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_square_q <= '0;
    end else if (step_q[2]) begin
      energy_square_q <= prod_q;
    end
  end

  // Threshold times E^2, kept as the part above 2^16 and a flag for the part below
  wide_t thresh_q;
  wide_t rearm_q;
  logic  thresh_low_zero_q;
  logic  rearm_low_zero_q;

  always_ff @(posedge thresh_clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q <= '0;
      thresh_low_zero_q <= '0;
    end else begin
      if (step_q[3]) begin
        thresh_q <= wide_t'(prod_q);
      end else if (step_q[4]) begin
        thresh_q <= thresh_q + wide_t'(prod_q[31:16]);
        thresh_low_zero_q <= prod_q[15:0] == '0;
      end
    end
  end

  always_ff @(posedge rearm_clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm_q <= '0;
      rearm_low_zero_q <= '0;
    end else begin
      if (step_q[5]) begin
        rearm_q <= wide_t'(prod_q);
      end else if (step_q[6]) begin
        rearm_q <= rearm_q + wide_t'(prod_q[31:16]);
        rearm_low_zero_q <= prod_q[15:0] == '0;
      end
    end
  end

  // Compare 2^16 * 4|P|^2 against threshold * E^2
  logic  ready_q;
  logic  energy_zero_q;
  wide_t corr_scaled;
  logic  thresh_met;
  logic  rearm_met;

  assign corr_scaled = wide_t'(corr_q) << 2;
  assign thresh_met  = corr_scaled > thresh_q || (corr_scaled == thresh_q && thresh_low_zero_q);
  assign rearm_met   = corr_scaled > rearm_q || (corr_scaled == rearm_q && rearm_low_zero_q);

  always_ff @(posedge result_clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
      energy_zero_q <= '0;
      out_ready <= '0;
      out_above <= '0;
      out_below <= '0;
    end else begin
      if (in_valid) begin
        ready_q <= in_ready;
        energy_zero_q <= in_energy == '0;
      end
      if (step_q[7]) begin
        out_ready <= ready_q;
        out_above <= !energy_zero_q && thresh_met;
        out_below <= energy_zero_q || !rearm_met;
      end
    end
  end

endmodule
