// Reset synchronizer
module mgo_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [Stages-2:0] sync_q;

  if (Stages < 2) begin : g_bad_stages
    $fatal(1, "mgo_reset_sync: Stages must be at least 2");
  end

  // Assert at once, release through the chain.
  // The last stage is a separate flop because only it drives asynchronous resets downstream.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      sync_q <= (Stages - 1)'({sync_q, 1'b1});
    end
  end

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      rst_n_sync <= 1'b0;
    end else begin
      rst_n_sync <= sync_q[Stages-2];
    end
  end

endmodule
