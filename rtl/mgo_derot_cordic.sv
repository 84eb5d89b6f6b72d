// Derotator rotation CORDIC

module mgo_derot_cordic
  import mgo_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  cplx17_t  in_value,
    input  angle_t   in_angle,
    output logic     out_valid,
    output rotated_t out_value
);

  localparam int Iterations = 16;
  localparam int StepsPerStage = 2;
  localparam int NumStages = Iterations / StepsPerStage;
  localparam int Latency = NumStages + 3;

  // Two integer bits cover the gain of 1.65 on a diagonal full-scale input
  localparam int GuardBits = $clog2(Iterations) + 2;
  localparam int WorkWidth = WideSampleWidth + 2 + GuardBits;
  localparam int AngleGuard = $clog2(Iterations) + 2;
  localparam int ZWidth = AngleWidth + AngleGuard;
  localparam int GainFrac = SampleWidth + 2;
  localparam int ScaledWidth = WorkWidth + GainFrac + 1;
  localparam int DropBits = GuardBits + GainFrac - 1;
  localparam real Pi = 3.14159265358979323846;

  typedef logic signed [WorkWidth-1:0] work_t;
  typedef logic signed [ZWidth-1:0] z_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  typedef struct packed {
    work_t x;
    work_t y;
    z_t    z;
  } vector_t;

  function automatic z_t atan_step(int step);
    return z_t'(longint'($atan(2.0 ** (-step)) / (2.0 * Pi) * (2.0 ** ZWidth)));
  endfunction

  localparam z_t QuarterTurn = z_t'(1) <<< (ZWidth - 2);

  // Strobe of each register stage
  logic [Latency:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (in_valid || valid_q != '0) begin
      valid_q <= {valid_q[Latency-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[Latency];

  // Pre-rotate by a quarter turn into the range of the micro-rotations
  work_t pre_x;
  work_t pre_y;
  z_t pre_z;
  vector_t pre_vector;

  assign pre_x = work_t'(in_value.re) <<< GuardBits;
  assign pre_y = work_t'(in_value.im) <<< GuardBits;
  assign pre_z = {in_angle, {AngleGuard{1'b0}}};

  always_comb begin
    pre_vector.x = pre_x;
    pre_vector.y = pre_y;
    pre_vector.z = pre_z;
    unique case (in_angle[AngleWidth-1-:2])
      2'b01: begin
        pre_vector.x = -pre_y;
        pre_vector.y = pre_x;
        pre_vector.z = pre_z - QuarterTurn;
      end
      2'b10: begin
        pre_vector.x = pre_y;
        pre_vector.y = -pre_x;
        pre_vector.z = pre_z + QuarterTurn;
      end
      default: ;
    endcase
  end

  vector_t stage_q[NumStages+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q[0] <= '0;
    end else if (in_valid) begin
      stage_q[0] <= pre_vector;
    end
  end

  // Two micro-rotations per register stage. Each update is one adder whose second operand is inverted
  // with a carry in to subtract, because a separate adder and subtractor per part would double the
  // stage, as resource sharing is off in synthesis.
  //
  // The residual angle after step k is below atan 2^-k, so it is kept sign-extended from ZWidth - 1 - k
  // bits and the angle adders narrow as the steps go on.
  function automatic vector_t rotate(vector_t vector, int step, z_t atan);
    vector_t next;
    logic    down;
    work_t   x_mask;
    work_t   y_mask;
    z_t      z_mask;
    down   = !vector.z[ZWidth-1];
    x_mask = down ? '1 : '0;
    y_mask = down ? '0 : '1;
    z_mask = down ? '1 : '0;
    next.x = vector.x + ((vector.y >>> step) ^ x_mask) + work_t'(down);
    next.y = vector.y + ((vector.x >>> step) ^ y_mask) + work_t'(!down);
    next.z = vector.z + (atan ^ z_mask) + z_t'(down);
    next.z = (next.z <<< (step + 1)) >>> (step + 1);
    return next;
  endfunction

  for (genvar stage = 0; stage < NumStages; stage++) begin : g_stage
    localparam int FirstStep = StepsPerStage * stage;
    localparam z_t FirstAtan = atan_step(FirstStep);
    localparam z_t SecondAtan = atan_step(FirstStep + 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[stage+1] <= '0;
      end else if (valid_q[stage+1]) begin
        stage_q[stage+1] <=
            rotate(rotate(stage_q[stage], FirstStep, FirstAtan), FirstStep + 1, SecondAtan);
      end
    end
  end

  // Remove the CORDIC gain. 1/K = 159,188 / 2^18 is applied as its seven signed digits
  // 2^17 + 2^15 - 2^12 - 2^9 - 2^6 + 2^4 + 2^2, which is the exact product.
  function automatic scaled_t scale(work_t value);
    scaled_t wide;
    wide = scaled_t'(value);
    return (wide <<< 17) + (wide <<< 15) - (wide <<< 12) - (wide <<< 9) - (wide <<< 6) +
        (wide <<< 4) + (wide <<< 2);
  endfunction

  scaled_t scaled_x_q;
  scaled_t scaled_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_x_q <= '0;
      scaled_y_q <= '0;
    end else if (valid_q[NumStages+1]) begin
      scaled_x_q <= scale(stage_q[NumStages].x);
      scaled_y_q <= scale(stage_q[NumStages].y);
    end
  end

  // Keep one bit below the input LSB, rounded down, so that the output rounds once at either scale. The
  // rotated magnitude stays below 2^17 input LSB, so the result fits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_value.re <= '0;
      out_value.im <= '0;
    end else if (valid_q[NumStages+2]) begin
      out_value.re <= RotatedWidth'(scaled_x_q >>> DropBits);
      out_value.im <= RotatedWidth'(scaled_y_q >>> DropBits);
    end
  end

endmodule
