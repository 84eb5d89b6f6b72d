// Reset synchronizer testbench
module tb_reset_sync;


  localparam int NumResets = 200;
  localparam int NumScanCycles = 2000;
  localparam int WatchdogCycles = 100 * NumResets + 2 * NumScanCycles;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  logic rst_req = 1'b0;
  logic test_en = 1'b0;
  logic rst_n_two;
  logic rst_n_three;
  int   cycle = 0;
  int   errors = 0;
  int   scan_resets = 0;

  always #5 clk = !clk;

  mgo_reset_sync u_two (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_req    (rst_req),
      .test_en    (test_en),
      .rst_n_sync (rst_n_two)
  );

  mgo_reset_sync #(
      .Stages(3)
  ) u_three (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_req    (rst_req),
      .test_en    (test_en),
      .rst_n_sync (rst_n_three)
  );

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL reset_sync: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Count any output reset in scan mode with the port released
  always @(negedge rst_n_two or negedge rst_n_three) begin
    if (test_en && rst_n_async) begin
      scan_resets++;
      errors++;
      $display("reset asserted in scan mode with rst_n_async high at %0t", $time);
    end
  end

  // Count the edges from release to both outputs high
  task automatic check_release(string what);
    int released_two;
    int released_three;
    released_two   = 0;
    released_three = 0;
    for (int edge_count = 1; edge_count <= 5; edge_count++) begin
      @(posedge clk);
      #1;
      if (rst_n_two && released_two == 0) released_two = edge_count;
      if (rst_n_three && released_three == 0) released_three = edge_count;
    end
    if (released_two != 2 || released_three != 3) begin
      errors++;
      $display("%s released after %0d and %0d edges, want 2 and 3", what, released_two,
               released_three);
    end
  endtask

  // Check one stretch of port reset and release
  task automatic pulse(int low_cycles);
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
    check_release("rst_n_async");
  endtask

  // Check one request from a flop, which changes just after the clock edge
  task automatic request(int high_cycles);
    @(posedge clk);
    #0.5;
    rst_req = 1'b1;
    #0.1;
    if (rst_n_two !== 1'b0 || rst_n_three !== 1'b0) begin
      errors++;
      $display("request did not assert the reset at once at %0t", $time);
    end
    repeat (high_cycles) @(posedge clk);
    #0.5;
    rst_req = 1'b0;
    check_release("rst_req");
  endtask

  // Toggle the request in scan mode, then pulse the port, which must reach the outputs at once
  task automatic scan_mode();
    int pulses = 0;
    @(posedge clk);
    #2;
    test_en = 1'b1;
    #0.1;
    if (rst_n_two !== 1'b1 || rst_n_three !== 1'b1) begin
      errors++;
      $display("outputs low on entering scan mode at %0t", $time);
    end
    for (int count = 0; count < NumScanCycles; count++) begin
      @(posedge clk);
      #0.5;
      rst_req = 1'($urandom_range(0, 1));
      if (count % 50 == 25) begin
        #2;
        rst_n_async = 1'b0;
        #0.1;
        if (rst_n_two !== 1'b0 || rst_n_three !== 1'b0) begin
          errors++;
          $display("scan: rst_n_async low did not reach the outputs at once at %0t", $time);
        end
        #1;
        rst_n_async = 1'b1;
        #0.1;
        if (rst_n_two !== 1'b1 || rst_n_three !== 1'b1) begin
          errors++;
          $display("scan: rst_n_async high did not release the outputs at once at %0t", $time);
        end
        pulses++;
      end
    end
    rst_req = 1'b0;
    @(posedge clk);
    #2;
    test_en = 1'b0;
    $display(
        "scan mode: %0d cycles of random requests, %0d port pulses, %0d resets with the port high",
        NumScanCycles, pulses, scan_resets);
  endtask

  initial begin
    for (int count = 0; count < NumResets; count++) begin
      pulse($urandom_range(0, 4));
      repeat ($urandom_range(0, 5)) @(posedge clk);
      if (count % 50 == 49) $display("%0d port resets checked", count + 1);
    end
    for (int count = 0; count < NumResets; count++) begin
      request($urandom_range(1, 4));
      repeat ($urandom_range(0, 5)) @(posedge clk);
      if (count % 50 == 49) $display("%0d requests checked", count + 1);
    end
    scan_mode();
    pulse(2);
    request(2);
    if (errors != 0) begin
      $display("FAIL reset_sync: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS reset_sync");
    $finish;
  end

endmodule
