// Fine timing shift queue

module mgo_finetime_queue #(
    parameter int Width  = 1,
    parameter int Depth  = 8,
    parameter bit Follow = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic                       pop,
    input  logic                       flush,
    input  logic [          Width-1:0] push_data,
    input  logic [$clog2(Depth+1)-1:0] follow_count,
    output logic [$clog2(Depth+1)-1:0] count,
    output logic [          Width-1:0] head
);

  localparam int CountWidth = $clog2(Depth + 1);

  logic [CountWidth-1:0]            tail;
  logic [     Depth-1:0][Width-1:0] entry_q;

  if (Depth < 2) begin : g_depth_check
    $fatal(1, "mgo_finetime_queue: depth %0d is below 2", Depth);
  end

  // A follower takes its count from the queue it follows
  if (Follow) begin : g_follow
    logic unused_flush;

    assign count = follow_count;
    assign unused_flush = flush;
  end else begin : g_count
    logic [CountWidth-1:0] unused_follow;

    assign unused_follow = follow_count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (flush) begin
        count <= '0;
      end else if (push != pop) begin
        count <= push ? count + 1'b1 : count - 1'b1;
      end
    end
  end

  // Write at the tail and shift towards the head on every pop, so the head needs no read multiplexer.
  // The entries past the count are stale and never read.
  assign tail = count - CountWidth'(pop);
  assign head = entry_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (push || pop) begin
      for (int entry = 0; entry < Depth; entry++) begin
        if (push && tail == CountWidth'(entry)) begin
          entry_q[entry] <= push_data;
        end else if (pop && entry < Depth - 1) begin
          entry_q[entry] <= entry_q[entry+1];
        end
      end
    end
  end

endmodule
