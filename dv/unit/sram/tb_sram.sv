// SRAM wrapper testbench
module tb_sram;

  localparam int NumCycles = 100000;
  localparam int WatchdogCycles = NumCycles + 1000;

  logic clk = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL sram: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  tb_sram_lane #(
      .Depth(256),
      .Width(64)
  ) u_macro_size (
      .clk(clk)
  );
  tb_sram_lane #(
      .Depth(64),
      .Width(32)
  ) u_flop_size (
      .clk(clk)
  );
  tb_sram_lane #(
      .Depth(12),
      .Width(7)
  ) u_odd_size (
      .clk(clk)
  );

  initial begin
    int errors;
    int reads;
    repeat (NumCycles / 4) @(posedge clk);
    $display("%0d cycles", cycle);
    repeat (NumCycles / 4) @(posedge clk);
    $display("%0d cycles", cycle);
    repeat (NumCycles / 2) @(posedge clk);
    errors = u_macro_size.errors + u_flop_size.errors + u_odd_size.errors;
    reads  = u_macro_size.reads + u_flop_size.reads + u_odd_size.reads;
    $display("%0d reads checked, %0d errors", reads, errors);
    if (errors != 0) begin
      $display("FAIL sram: %0d mismatches", errors);
      $fatal(1);
    end
    if (reads < NumCycles) begin
      $display("FAIL sram: only %0d reads checked", reads);
      $fatal(1);
    end
    $display("PASS sram");
    $finish;
  end

endmodule

// One wrapper instance against an array model
module tb_sram_lane #(
    parameter int Depth = 256,
    parameter int Width = 64
) (
    input logic clk
);

  localparam int AddrWidth = $clog2(Depth);

  logic ce = 1'b0;
  logic we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic [Width-1:0] wmask = '0;
  logic [Width-1:0] wdata = '0;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  logic [Depth-1:0] written = '0;
  logic expected_known = 1'b0;
  int errors = 0;
  int reads = 0;

  mgo_sram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_sram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int part = 0; part < Width; part += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Fill every word once, then mix reads, masked writes and idle cycles
  initial begin
    for (int row = 0; row < Depth; row++) begin
      @(negedge clk);
      ce = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(row);
      wmask = '1;
      wdata = random_word();
    end
    forever begin
      @(negedge clk);
      ce = $urandom_range(0, 9) != 0;
      we = $urandom_range(0, 2) == 0;
      addr = AddrWidth'($urandom_range(0, Depth - 1));
      wmask = random_word();
      wdata = random_word();
    end
  end

  // Check the held read data every cycle
  always @(posedge clk) begin
    if (expected_known && rdata != expected) begin
      errors++;
      if (errors < 10) begin
        $display("%0dx%0d mismatch at %0t: got %h want %h", Depth, Width, $time, rdata, expected);
      end
    end
    if (expected_known) reads++;
    if (ce && we) begin
      model[addr]   <= (model[addr] & ~wmask) | (wdata & wmask);
      written[addr] <= 1'b1;
    end else if (ce) begin
      expected <= model[addr];
      expected_known <= written[addr];
    end
  end

endmodule
