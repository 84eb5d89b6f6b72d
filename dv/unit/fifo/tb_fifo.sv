// FIFO testbench
module tb_fifo;

  localparam int NumPhases = 24;
  localparam int PhaseCycles = 10000;
  localparam int WatchdogCycles = NumPhases * PhaseCycles + 2000;
  localparam int NumLanes = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   resets = 0;

  always #5 clk = !clk;

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL fifo: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Stimulus bias per phase, in percent
  int push_bias = 50;
  int pop_bias = 50;
  int flush_bias = 0;

  // Run the phases, some of them cut by a reset in mid-traffic
  initial begin
    int errors;
    int popped;
    int full_both;
    int flushes;
    int replaced;
    int stalled;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < NumPhases; phase++) begin
      case (phase % 6)
        0: begin
          push_bias  = 90;
          pop_bias   = 20;
          flush_bias = 0;
        end
        1: begin
          push_bias  = 20;
          pop_bias   = 90;
          flush_bias = 0;
        end
        2: begin
          push_bias  = 95;
          pop_bias   = 95;
          flush_bias = 0;
        end
        3: begin
          push_bias  = 60;
          pop_bias   = 50;
          flush_bias = 2;
        end
        4: begin
          push_bias  = 100;
          pop_bias   = 5;
          flush_bias = 0;
        end
        default: begin
          push_bias  = 100;
          pop_bias   = 100;
          flush_bias = 0;
        end
      endcase
      $display("phase %0d: push %0d%%, pop %0d%%, flush %0d%%", phase, push_bias, pop_bias,
               flush_bias);
      if (phase % 4 == 3) begin
        repeat ($urandom_range(PhaseCycles / 4, PhaseCycles / 2)) @(posedge clk);
        if (phase % 8 == 3) begin
          #3;
        end else begin
          #7;
        end
        rst_n <= 1'b0;
        resets++;
        $display("reset in mid-traffic at %0t", $time);
        repeat ($urandom_range(1, 4)) @(posedge clk);
        #2;
        rst_n <= 1'b1;
        repeat (PhaseCycles / 2) @(posedge clk);
      end else begin
        repeat (PhaseCycles) @(posedge clk);
      end
    end

    errors = u_lane_32.errors + u_lane_8.errors + u_lane_3.errors + u_lane_2.errors;
    popped = u_lane_32.popped + u_lane_8.popped + u_lane_3.popped + u_lane_2.popped;
    full_both = u_lane_32.full_both + u_lane_8.full_both + u_lane_3.full_both + u_lane_2.full_both;
    flushes = u_lane_32.flushes + u_lane_8.flushes + u_lane_3.flushes + u_lane_2.flushes;
    replaced = u_lane_32.replaced + u_lane_8.replaced + u_lane_3.replaced + u_lane_2.replaced;
    stalled = u_lane_32.stalled + u_lane_8.stalled + u_lane_3.stalled + u_lane_2.stalled;
    $display("popped %0d, %0d full cycles with push and pop, %0d heads replaced in one cycle,",
             popped, full_both, replaced);
    $display("%0d stalled heads, %0d flushes, %0d resets, %0d errors", stalled, flushes, resets,
             errors);
    if (errors != 0) begin
      $display("FAIL fifo: %0d mismatches", errors);
      $fatal(1);
    end
    if (full_both == 0 || flushes == 0 || replaced == 0 || stalled == 0 || resets == 0 ||
        u_lane_32.full_both == 0 || u_lane_32.replaced == 0) begin
      $display("FAIL fifo: full throughput, head replacement, stall, flush or reset not exercised");
      $fatal(1);
    end
    $display("PASS fifo");
    $finish;
  end

  tb_fifo_lane #(
      .Width(64),
      .Depth(32)
  ) u_lane_32 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_bias (push_bias),
      .pop_bias  (pop_bias),
      .flush_bias(flush_bias)
  );

  tb_fifo_lane #(
      .Width(32),
      .Depth(8)
  ) u_lane_8 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_bias (push_bias),
      .pop_bias  (pop_bias),
      .flush_bias(flush_bias)
  );

  tb_fifo_lane #(
      .Width(5),
      .Depth(3)
  ) u_lane_3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_bias (push_bias),
      .pop_bias  (pop_bias),
      .flush_bias(flush_bias)
  );

  tb_fifo_lane #(
      .Width(16),
      .Depth(2)
  ) u_lane_2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_bias (push_bias),
      .pop_bias  (pop_bias),
      .flush_bias(flush_bias)
  );

endmodule

// One FIFO with its reference queue
module tb_fifo_lane #(
    parameter int Width = 64,
    parameter int Depth = 32
) (
    input logic clk,
    input logic rst_n,
    input int   push_bias,
    input int   pop_bias,
    input int   flush_bias
);

  logic flush;
  logic push_valid;
  logic push_ready;
  logic [Width-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [Width-1:0] pop_data;
  logic [$clog2(Depth+1)-1:0] count;
  logic [Width-1:0] model[$];
  int errors = 0;
  int popped = 0;
  int full_both = 0;
  int flushes = 0;
  int replaced = 0;
  int stalled = 0;
  logic push_taken = 1'b0;

  mgo_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );


  mgo_handshake_chk #(
      .Width(Width)
  ) u_push_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(push_valid),
      .ready(push_ready),
      .data (push_data)
  );

  // Drive between clock edges, holding an offered word until it is taken
  initial begin
    flush = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        flush = 1'b0;
        push_valid = 1'b0;
        pop_ready = 1'b0;
        continue;
      end
      flush = $urandom_range(0, 99) < flush_bias;
      if (!push_valid || push_taken) begin
        push_valid = $urandom_range(0, 99) < push_bias;
        push_data  = Width'({$urandom, $urandom});
      end
      pop_ready = $urandom_range(0, 99) < pop_bias;
    end
  end

  // Report one mismatch, the first few in full
  function automatic void mismatch(string what);
    errors++;
    if (errors <= 10) begin
      $display("depth %0d mismatch at %0t: %s (count %0d, queue %0d)", Depth, $time, what, count,
               model.size());
    end
  endfunction

  // Compare with the queue just before each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      push_taken <= 1'b0;
    end else begin
      push_taken <= push_valid && push_ready;
      if (int'(count) != model.size()) mismatch("count");
      if (pop_valid != (model.size() != 0)) mismatch("pop_valid");
      if (push_ready != (model.size() < Depth || pop_ready)) mismatch("push_ready");
      if (pop_valid && pop_data !== model[0]) mismatch("head");

      // The array keeps a copy of the head, as the macro's write-through does. The egress proof
      // relies on it.
      if (pop_valid && u_fifo.u_ram.mem_q[u_fifo.rd_ptr_q] !== pop_data)
        mismatch("array copy of the head");
      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (model.size() == Depth && push_valid && pop_ready) full_both++;
        if (model.size() == 1 && push_valid && pop_ready) replaced++;
        if (pop_valid && !pop_ready) stalled++;
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          popped++;
        end
        if (push_valid && push_ready) model.push_back(push_data);
      end
    end
  end

endmodule
