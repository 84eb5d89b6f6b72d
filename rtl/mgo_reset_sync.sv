// Reset synchronizer
module mgo_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    input  logic rst_req,
    input  logic test_en,
    output logic rst_n_sync
);

  logic              chain_rst_n;
  logic [Stages-2:0] sync_q;
  logic              release_q;

  if (Stages < 2) begin : g_bad_stages
    $fatal(1, "mgo_reset_sync: Stages must be at least 2");
  end

  // Combine the port reset with the request.
  // rst_req reaches asynchronous reset pins, so it must come straight from a flop. Scan masks it.
  assign chain_rst_n = rst_n_async & (test_en | ~rst_req);

  // Assert at once, release through the chain.
  // The last stage is a separate flop because only it drives asynchronous resets downstream.
  always_ff @(posedge clk or negedge chain_rst_n) begin
    if (!chain_rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= (Stages - 1)'({sync_q, 1'b1});
    end
  end

  always_ff @(posedge clk or negedge chain_rst_n) begin
    if (!chain_rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= sync_q[Stages-2];
    end
  end

  // Hand every reset behind the wrapper to the port in scan mode
  assign rst_n_sync = test_en ? rst_n_async : release_q;

endmodule
