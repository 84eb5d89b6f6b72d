// CORDIC testbench
module tb_cordic;

  localparam int NumVectors = 100000;
  localparam int WatchdogCycles = 3 * NumVectors;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL cordic: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  tb_cordic_lane #(
      .Iterations(14),
      .StagesPerReg(1),
      .Vectoring(0),
      .NumVectors(NumVectors)
  ) u_rotate (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  tb_cordic_lane #(
      .Iterations(14),
      .StagesPerReg(1),
      .Vectoring(1),
      .NumVectors(NumVectors)
  ) u_vector (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  tb_cordic_lane #(
      .Iterations(15),
      .StagesPerReg(2),
      .Vectoring(0),
      .NumVectors(NumVectors)
  ) u_rotate_paired (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  tb_cordic_lane #(
      .Iterations(15),
      .StagesPerReg(2),
      .Vectoring(1),
      .NumVectors(NumVectors)
  ) u_vector_paired (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  initial begin
    int failures;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_rotate.done && u_vector.done && u_rotate_paired.done && u_vector_paired.done);
    failures = u_rotate.failures + u_vector.failures + u_rotate_paired.failures +
        u_vector_paired.failures;
    if (failures != 0) begin
      $display("FAIL cordic: %0d results outside their bound", failures);
      $fatal(1);
    end
    $display("PASS cordic");
    $finish;
  end

endmodule

// One CORDIC configuration against double precision
module tb_cordic_lane #(
    parameter int Iterations = 14,
    parameter int StagesPerReg = 1,
    parameter bit Vectoring = 0,
    parameter int NumVectors = 1000
) (
    input logic clk,
    input logic rst_n,
    input int   cycle
);

  localparam real Pi = 3.14159265358979323846;
  localparam real Full = 32768.0;
  localparam real Turn = 65536.0;

  typedef struct {
    int x;
    int y;
    int angle;
    int sent_cycle;
  } request_t;

  logic in_valid = 1'b0;
  logic signed [15:0] in_x = '0;
  logic signed [15:0] in_y = '0;
  logic signed [15:0] in_angle = '0;
  logic [31:0] in_tag = '0;
  logic out_valid;
  logic signed [15:0] out_x;
  logic signed [15:0] out_y;
  logic signed [15:0] out_angle;
  logic [31:0] out_tag;
  request_t pending[$];
  int sent = 0;
  int received = 0;
  int failures = 0;
  bit done = 0;
  real max_data_error = 0.0;
  real max_angle_error = 0.0;
  real max_ratio = 0.0;
  real max_large_angle_error = 0.0;
  real max_x_error = 0.0;

  mgo_cordic #(
      .Iterations  (Iterations),
      .StagesPerReg(StagesPerReg),
      .Vectoring   (Vectoring),
      .TagWidth    (32)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .in_angle (in_angle),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_angle(out_angle),
      .out_tag  (out_tag)
  );

  // Residual rotation after the last step, in radians
  localparam real Residual = $atan(2.0 ** (-(Iterations - 1)));

  function automatic real clip(real value);
    if (value > Full - 1.0) return Full - 1.0;
    if (value < -Full) return -Full;
    return value;
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_turns(real value);
    while (value >= 0.5) value -= 1.0;
    while (value < -0.5) value += 1.0;
    return value;
  endfunction

  function automatic int pick_data();
    case ($urandom_range(
        0, 15
    ))
      0: return -32768;
      1: return 32767;
      2: return 0;
      3: return -32767;
      4, 5, 6: return $signed($urandom) >>> (16 + $urandom_range(0, 14));
      default: return $signed($urandom) >>> 16;
    endcase
  endfunction

  function automatic int pick_angle();
    int edges[8] = '{0, 16384, 16383, -16384, -16385, -32768, 32767, 8192};
    if ($urandom_range(0, 7) == 0) return edges[$urandom_range(0, 7)];
    return $signed($urandom) >>> 16;
  endfunction

  // Stimulus
  initial begin
    @(posedge rst_n);
    while (sent < NumVectors) begin
      @(negedge clk);
      in_valid = $urandom_range(0, 4) != 0;
      in_x = 16'(pick_data());
      in_y = 16'(pick_data());
      in_angle = 16'(pick_angle());
      in_tag = 32'(sent);
      if (in_valid) begin
        pending.push_back('{int'(in_x), int'(in_y), int'(in_angle), cycle});
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
  end

  // Check against double precision
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      request_t request;
      real magnitude, want_x, want_y, want_angle, data_error, angle_error, data_bound;
      real angle_bound, theta;
      if (pending.size() == 0) begin
        $display("FAIL cordic: output without input");
        $fatal(1);
      end
      request = pending.pop_front();
      if (int'(out_tag) != received || cycle - request.sent_cycle != u_dut.Latency) begin
        $display("FAIL cordic: tag %0d after %0d cycles, want tag %0d after %0d", out_tag,
                 cycle - request.sent_cycle, received, u_dut.Latency);
        $fatal(1);
      end
      magnitude  = $sqrt(real'(request.x) ** 2 + real'(request.y) ** 2);
      data_bound = magnitude * Residual + 1.5;
      if (Vectoring) begin
        want_x = clip(magnitude);
        want_y = 0.0;
        want_angle = $atan2(real'(request.y), real'(request.x)) / (2.0 * Pi);
        angle_bound = (Residual + 2.0 / magnitude) / (2.0 * Pi) * Turn + 1.0;
        data_error = abs_real(real'(out_x) - want_x);
        if (abs_real(real'(out_y)) > data_error) data_error = abs_real(real'(out_y));
        if (magnitude == 0.0) angle_error = 0.0;
        else angle_error = abs_real(wrap_turns(real'(out_angle) / Turn - want_angle)) * Turn;
      end else begin
        theta = 2.0 * Pi * real'(request.angle) / Turn;
        want_x = clip(real'(request.x) * $cos(theta) - real'(request.y) * $sin(theta));
        want_y = clip(real'(request.x) * $sin(theta) + real'(request.y) * $cos(theta));
        angle_bound = Residual / (2.0 * Pi) * Turn + 1.0;
        data_error = abs_real(real'(out_x) - want_x);
        if (abs_real(real'(out_y) - want_y) > data_error)
          data_error = abs_real(real'(out_y) - want_y);
        angle_error = abs_real(real'(out_angle));
      end
      if (data_error > max_data_error) max_data_error = data_error;
      if (abs_real(real'(out_x) - want_x) > max_x_error)
        max_x_error = abs_real(real'(out_x) - want_x);
      if (angle_error > max_angle_error) max_angle_error = angle_error;
      if (magnitude >= 4096.0 && angle_error > max_large_angle_error) begin
        max_large_angle_error = angle_error;
      end
      if (data_error / data_bound > max_ratio) max_ratio = data_error / data_bound;
      if (angle_error / angle_bound > max_ratio) max_ratio = angle_error / angle_bound;
      if (data_error > data_bound || angle_error > angle_bound) begin
        failures++;
        if (failures < 10) begin
          $display("%s %0d/%0d: in (%0d, %0d, %0d) out (%0d, %0d, %0d) want (%.1f, %.1f, %.1f)",
                   Vectoring ? "vectoring" : "rotation", Iterations, StagesPerReg, request.x,
                   request.y, request.angle, out_x, out_y, out_angle, want_x, want_y,
                   Vectoring ? want_angle * Turn : 0.0);
        end
      end
      received++;
      if (received == NumVectors) begin
        $display("%s, %0d iterations, %0d per register, latency %0d: %0d vectors, %0d failures",
                 Vectoring ? "vectoring" : "rotation", Iterations, StagesPerReg, u_dut.Latency,
                 received, failures);
        $display(
            "  max data error %.2f LSB, %.2f LSB on out_x (bound |v| * %.3g + 1.5 LSB, %.2f LSB at full scale)",
            max_data_error, max_x_error, Residual, Full * $sqrt(2.0) * Residual + 1.5);
        $display("  max angle error %.2f LSB of 2^-16 turn, %.2f LSB for |v| >= 4096",
                 max_angle_error, max_large_angle_error);
        $display("  angle bound %.2f LSB + 2 / |v| rad, worst error/bound ratio %.3f",
                 Residual / (2.0 * Pi) * Turn + 1.0, max_ratio);
        done = 1;
      end
    end
  end

endmodule
