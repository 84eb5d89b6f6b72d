// Clock gate testbench
module tb_clock_gate;

  localparam int NumCycles = 20000;
  localparam int WatchdogCycles = NumCycles + 100;

  logic clk = 1'b0;
  logic gclk;
  logic en_q = 1'b0;
  logic test_en_q = 1'b0;
  logic [15:0] counter_q = '0;
  logic [15:0] gated_q = '0;
  logic [15:0] reference_q = '0;
  int cycle = 0;
  int errors = 0;
  int gated_edges = 0;

  always #5 clk = !clk;

  mgo_clock_gate u_gate (
      .clk    (clk),
      .en     (en_q),
      .test_en(test_en_q),
      .gclk   (gclk)
  );

  // Launch on the free-running clock
  always_ff @(posedge clk) begin
    counter_q <= counter_q + 1'b1;
    en_q <= $urandom_range(0, 2) == 0;
    test_en_q <= $urandom_range(0, 19) == 0;
    if (en_q || test_en_q) begin
      reference_q <= counter_q;
    end
  end

  // Capture on the gated clock
  always_ff @(posedge gclk) begin
    gated_q <= counter_q;
    gated_edges <= gated_edges + 1;
  end

  // Compare mid-cycle
  always @(negedge clk) begin
    cycle++;
    if (gated_q != reference_q) begin
      errors++;
      if (errors < 10)
        $display("mismatch at cycle %0d: gated %0d reference %0d", cycle, gated_q, reference_q);
    end
    if (cycle % 5000 == 0) $display("%0d cycles, %0d gated edges", cycle, gated_edges);
    if (cycle > WatchdogCycles) begin
      $display("FAIL clock_gate: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    repeat (NumCycles) @(posedge clk);
    @(negedge clk);
    $display("%0d gated edges in %0d cycles, %0d mismatches", gated_edges, cycle, errors);
    if (errors != 0) begin
      $display("FAIL clock_gate: %0d mismatches", errors);
      $fatal(1);
    end
    if (gated_edges < NumCycles / 4 || gated_edges > NumCycles / 2) begin
      $display("FAIL clock_gate: %0d gated edges is outside the enabled share", gated_edges);
      $fatal(1);
    end
    $display("PASS clock_gate");
    $finish;
  end

endmodule
