// Reset synchronizer testbench
module tb_reset_sync;


  localparam int NumResets = 200;
  localparam int WatchdogCycles = 100 * NumResets;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  logic rst_n_two;
  logic rst_n_three;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  mgo_reset_sync u_two (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_two)
  );

  mgo_reset_sync #(
      .Stages(3)
  ) u_three (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_three)
  );

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL reset_sync: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Check one stretch of reset and release
  task automatic pulse(int low_cycles);
    int released_two;
    int released_three;
    // Assert between edges, away from the clock
    repeat ($urandom_range(1, 4)) #1;
    rst_n_async = 1'b0;
    #0.1;
    if (rst_n_two !== 1'b0 || rst_n_three !== 1'b0) begin
      errors++;
      $display("reset not asserted at once at %0t", $time);
    end
    repeat (low_cycles) @(posedge clk);
    repeat ($urandom_range(1, 4)) #1;
    rst_n_async = 1'b1;
    released_two = 0;
    released_three = 0;
    for (int edge_count = 1; edge_count <= 5; edge_count++) begin
      @(posedge clk);
      #1;
      if (rst_n_two && released_two == 0) released_two = edge_count;
      if (rst_n_three && released_three == 0) released_three = edge_count;
    end
    if (released_two != 2 || released_three != 3) begin
      errors++;
      $display("release after %0d and %0d edges, want 2 and 3", released_two, released_three);
    end
  endtask

  initial begin
    for (int count = 0; count < NumResets; count++) begin
      pulse($urandom_range(0, 4));
      repeat ($urandom_range(0, 5)) @(posedge clk);
      if (count % 50 == 49) $display("%0d resets checked", count + 1);
    end
    if (errors != 0) begin
      $display("FAIL reset_sync: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS reset_sync");
    $finish;
  end

endmodule
