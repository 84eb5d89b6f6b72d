// Pipelined CORDIC
module mgo_cordic #(
    parameter int DataWidth = 16,
    parameter int AngleWidth = 16,
    parameter int Iterations = 14,
    parameter int StagesPerReg = 1,
    parameter bit Vectoring = 0,
    parameter int TagWidth = 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic signed [ DataWidth-1:0] in_x,
    input  logic signed [ DataWidth-1:0] in_y,
    input  logic signed [AngleWidth-1:0] in_angle,
    input  logic        [  TagWidth-1:0] in_tag,
    output logic                         out_valid,
    output logic signed [ DataWidth-1:0] out_x,
    output logic signed [ DataWidth-1:0] out_y,
    output logic signed [AngleWidth-1:0] out_angle,
    output logic        [  TagWidth-1:0] out_tag
);

  localparam int RegStages = (Iterations + StagesPerReg - 1) / StagesPerReg;
  // Latency is read by the instantiating unit.
  /* verilator lint_off UNUSEDPARAM */
  localparam int Latency = RegStages + 3;
  /* verilator lint_on UNUSEDPARAM */

  // Two integer bits cover the gain of 1.65 on a diagonal full-scale input.
  localparam int GuardBits = $clog2(Iterations) + 2;
  localparam int WorkWidth = DataWidth + 2 + GuardBits;
  localparam int AngleGuard = $clog2(Iterations) + 2;
  localparam int ZWidth = AngleWidth + AngleGuard;
  localparam int GainFrac = DataWidth + 2;
  localparam int ProductWidth = WorkWidth + GainFrac + 1;
  localparam int DropBits = GuardBits + GainFrac;
  localparam real Pi = 3.14159265358979323846;

  typedef logic signed [WorkWidth-1:0] work_t;
  typedef logic signed [ZWidth-1:0] angle_t;

  typedef struct packed {
    work_t               x;
    work_t               y;
    angle_t              z;
    logic [TagWidth-1:0] tag;
  } vector_t;

  typedef struct packed {
    logic signed [ProductWidth-1:0] x;
    logic signed [ProductWidth-1:0] y;
    angle_t                         z;
    logic [TagWidth-1:0]            tag;
  } scaled_t;

  function automatic angle_t atan_step(int step);
    return angle_t'(longint'($atan(2.0 ** (-step)) / (2.0 * Pi) * (2.0 ** ZWidth)));
  endfunction

  function automatic logic signed [GainFrac:0] inverse_gain();
    real gain = 1.0;
    for (int step = 0; step < Iterations; step++) begin
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * step));
    end
    return (GainFrac + 1)'(longint'((2.0 ** GainFrac) / gain));
  endfunction

  localparam logic signed [GainFrac:0] InverseGain = inverse_gain();
  localparam angle_t QuarterTurn = angle_t'(1) <<< (ZWidth - 2);
  localparam angle_t HalfTurn = angle_t'(1) <<< (ZWidth - 1);
  localparam logic signed [DataWidth-1:0] DataMax = {1'b0, {(DataWidth - 1) {1'b1}}};
  localparam logic signed [DataWidth-1:0] DataMin = {1'b1, {(DataWidth - 1) {1'b0}}};

  // Split so that Verilator sees the unregistered steps as a chain, not a loop.
  logic [Iterations:0] iter_valid  /* verilator split_var */;
  vector_t iter_vector[Iterations+1]  /* verilator split_var */;
  vector_t pre_vector_d0;
  work_t pre_x;
  work_t pre_y;
  angle_t pre_z;
  logic scale_valid_q;
  scaled_t scale_vector_q;

  // Quadrant pre-rotation
  assign pre_x = work_t'(in_x) <<< GuardBits;
  assign pre_y = work_t'(in_y) <<< GuardBits;
  assign pre_z = {in_angle, {AngleGuard{1'b0}}};

  always_comb begin
    pre_vector_d0.tag = in_tag;
    pre_vector_d0.x   = pre_x;
    pre_vector_d0.y   = pre_y;
    pre_vector_d0.z   = pre_z;
    if (Vectoring) begin
      pre_vector_d0.z = '0;
      if (in_x < 0) begin
        pre_vector_d0.x = -pre_x;
        pre_vector_d0.y = -pre_y;
        pre_vector_d0.z = HalfTurn;
      end
    end else begin
      unique case (in_angle[AngleWidth-1-:2])
        2'b01: begin
          pre_vector_d0.x = -pre_y;
          pre_vector_d0.y = pre_x;
          pre_vector_d0.z = pre_z - QuarterTurn;
        end
        2'b10: begin
          pre_vector_d0.x = pre_y;
          pre_vector_d0.y = -pre_x;
          pre_vector_d0.z = pre_z + QuarterTurn;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_valid[0] <= 1'b0;
    end else begin
      iter_valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      iter_vector[0] <= pre_vector_d0;
    end
  end

  // Micro-rotations
  for (genvar step = 0; step < Iterations; step++) begin : g_step
    localparam angle_t AtanStep = atan_step(step);
    vector_t next_vector;
    logic    rotate_up;

    assign rotate_up = Vectoring ? iter_vector[step].y[WorkWidth-1] :
        !iter_vector[step].z[ZWidth-1];

    always_comb begin
      next_vector.tag = iter_vector[step].tag;
      if (rotate_up) begin
        next_vector.x = iter_vector[step].x - (iter_vector[step].y >>> step);
        next_vector.y = iter_vector[step].y + (iter_vector[step].x >>> step);
        next_vector.z = iter_vector[step].z - AtanStep;
      end else begin
        next_vector.x = iter_vector[step].x + (iter_vector[step].y >>> step);
        next_vector.y = iter_vector[step].y - (iter_vector[step].x >>> step);
        next_vector.z = iter_vector[step].z + AtanStep;
      end
    end

    if ((step + 1) % StagesPerReg == 0 || step == Iterations - 1) begin : g_reg
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          iter_valid[step+1] <= 1'b0;
        end else begin
          iter_valid[step+1] <= iter_valid[step];
        end
      end

      always_ff @(posedge clk) begin
        if (iter_valid[step]) begin
          iter_vector[step+1] <= next_vector;
        end
      end
    end else begin : g_comb
      assign iter_valid[step+1]  = iter_valid[step];
      assign iter_vector[step+1] = next_vector;
    end
  end

  // Gain compensation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= iter_valid[Iterations];
    end
  end

  always_ff @(posedge clk) begin
    if (iter_valid[Iterations]) begin
      scale_vector_q.x   <= iter_vector[Iterations].x * InverseGain;
      scale_vector_q.y   <= iter_vector[Iterations].y * InverseGain;
      scale_vector_q.z   <= iter_vector[Iterations].z;
      scale_vector_q.tag <= iter_vector[Iterations].tag;
    end
  end

  // Round and saturate
  function automatic logic signed [DataWidth-1:0] round_saturate(
      logic signed [ProductWidth-1:0] value);
    logic signed [ProductWidth:0] rounded;
    rounded = ((ProductWidth + 1)'(value) + ((ProductWidth + 1)'(1) <<< (DropBits - 1))) >>> DropBits;
    if (rounded > (ProductWidth + 1)'(DataMax)) begin
      return DataMax;
    end else if (rounded < (ProductWidth + 1)'(DataMin)) begin
      return DataMin;
    end
    return DataWidth'(rounded);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= scale_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q) begin
      out_x <= round_saturate(scale_vector_q.x);
      out_y <= round_saturate(scale_vector_q.y);
      out_angle <= AngleWidth'((scale_vector_q.z + (angle_t'(1) <<< (AngleGuard - 1))) >>> AngleGuard);
      out_tag <= scale_vector_q.tag;
    end
  end

endmodule
