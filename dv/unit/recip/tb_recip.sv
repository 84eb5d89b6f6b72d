// Reciprocal testbench
module tb_recip;

  localparam int NumVectors = 100000;
  localparam int WatchdogCycles = 3 * NumVectors;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL recip: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  tb_recip_lane #(
      .InWidth(40),
      .OutWidth(16),
      .NumVectors(NumVectors)
  ) u_default (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  tb_recip_lane #(
      .InWidth(24),
      .OutWidth(12),
      .NumVectors(NumVectors)
  ) u_short (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );
  tb_recip_lane #(
      .InWidth(16),
      .OutWidth(20),
      .NumVectors(NumVectors)
  ) u_narrow_input (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  initial begin
    int failures;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (u_default.done && u_short.done && u_narrow_input.done);
    failures = u_default.failures + u_short.failures + u_narrow_input.failures;
    if (failures != 0) begin
      $display("FAIL recip: %0d results outside their bound", failures);
      $fatal(1);
    end
    $display("PASS recip");
    $finish;
  end

endmodule

// One reciprocal configuration against double precision
module tb_recip_lane #(
    parameter int InWidth = 40,
    parameter int OutWidth = 16,
    parameter int NumVectors = 1000
) (
    input logic clk,
    input logic rst_n,
    input int   cycle
);

  localparam int ExpWidth = $clog2(InWidth);
  localparam real Bound = 2.0 ** (-(OutWidth - 2));

  typedef struct {
    longint x;
    int sent_cycle;
  } request_t;

  logic in_valid = 1'b0;
  logic [InWidth-1:0] in_x = '0;
  logic [31:0] in_tag = '0;
  logic out_valid;
  logic [OutWidth-1:0] out_mant;
  logic [ExpWidth-1:0] out_exp;
  logic out_zero;
  logic [31:0] out_tag;
  request_t pending[$];
  longint directed[$];
  int sent = 0;
  int received = 0;
  int failures = 0;
  int exact = 0;
  bit done = 0;
  real max_error = 0.0;
  longint worst_x = 0;

  mgo_recip #(
      .InWidth (InWidth),
      .OutWidth(OutWidth),
      .TagWidth(32)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_tag   (in_tag),
      .out_valid(out_valid),
      .out_mant (out_mant),
      .out_exp  (out_exp),
      .out_zero (out_zero),
      .out_tag  (out_tag)
  );

  function automatic longint random_input();
    longint value = {$urandom, $urandom};
    value = value & ((64'sd1 <<< InWidth) - 1);
    return value >> $urandom_range(0, InWidth - 1);
  endfunction

  // Stimulus: directed values first, then random across every exponent
  initial begin
    directed.push_back(0);
    directed.push_back(1);
    directed.push_back((64'sd1 <<< InWidth) - 1);
    for (int position = 0; position < InWidth; position++) begin
      for (longint offset = -2; offset <= 2; offset++) begin
        automatic longint value = (64'sd1 <<< position) + offset;
        if (value > 0 && value < (64'sd1 <<< InWidth)) directed.push_back(value);
      end
    end
    @(posedge rst_n);
    while (sent < NumVectors) begin
      @(negedge clk);
      in_valid = $urandom_range(0, 4) != 0;
      if (directed.size() != 0) in_valid = 1'b1;
      in_x   = InWidth'((directed.size() != 0) ? directed[0] : random_input());
      in_tag = 32'(sent);
      if (in_valid) begin
        if (directed.size() != 0) void'(directed.pop_front());
        pending.push_back('{longint'(in_x), cycle});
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
      int exponent;
      real want, error;
      bit bad;
      if (pending.size() == 0) begin
        $display("FAIL recip: output without input");
        $fatal(1);
      end
      request = pending.pop_front();
      if (int'(out_tag) != received || cycle - request.sent_cycle != u_dut.Latency) begin
        $display("FAIL recip: tag %0d after %0d cycles, want tag %0d after %0d", out_tag,
                 cycle - request.sent_cycle, received, u_dut.Latency);
        $fatal(1);
      end
      exponent = 0;
      for (int position = 0; position < InWidth; position++) begin
        if (request.x >= (64'sd1 <<< position)) exponent = position;
      end
      if (request.x == 0) begin
        bad   = !out_zero || out_mant != '1 || out_exp != '0;
        error = 0.0;
      end else begin
        want  = (2.0 ** (OutWidth + exponent)) / real'(request.x);
        error = real'(out_mant) / want - 1.0;
        if (error < 0.0) error = -error;
        bad = out_zero || int'(out_exp) != exponent || error >= Bound;
        if (want < 2.0 ** OutWidth - 0.5 && real'(out_mant) == real'(longint'(want))) exact++;
        if (want >= 2.0 ** OutWidth - 0.5 && out_mant == '1) exact++;
      end
      if (error > max_error) begin
        max_error = error;
        worst_x   = request.x;
      end
      if (bad) begin
        failures++;
        if (failures < 10) begin
          $display("%0d/%0d: x %0d gives mant %0d exp %0d zero %0d, want exp %0d mant %.3f",
                   InWidth, OutWidth, request.x, out_mant, out_exp, out_zero, exponent,
                   (request.x == 0) ? 0.0 : want);
        end
      end
      received++;
      if (received == NumVectors) begin
        $display("%0d-bit input, %0d-bit output, latency %0d: %0d inputs, %0d failures", InWidth,
                 OutWidth, u_dut.Latency, received, failures);
        $display("  max relative error %.3g = 2^%.2f at x = %0d, bound 2^-%0d", max_error, $ln
                 (max_error) / $ln(2.0), worst_x, OutWidth - 2);
        $display("  %0d of %0d results correctly rounded", exact, received);
        done = 1;
      end
    end
  end

endmodule
