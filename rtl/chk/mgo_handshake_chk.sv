// Valid-ready handshake checker
module mgo_handshake_chk #(
    parameter int Width = 1
) (
    input logic             clk,
    // The reset clears the checker flops and disables the properties, so it is used both ways.
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  // Keep the last stalled beat. Every property reads only this cycle and flops that the reset
  // clears, because Verilator keeps a multi-cycle attempt alive across a reset of a gated clock.
  logic             stalled_q;
  logic [Width-1:0] data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
      data_q    <= '0;
    end else begin
      stalled_q <= valid && !ready;
      if (valid && !ready) begin
        data_q <= data;
      end
    end
  end

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) !stalled_q || valid)
  else $error("mgo_handshake_chk: valid withdrawn without ready in %m");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !stalled_q || data == data_q)
  else $error("mgo_handshake_chk: data changed while stalled in %m");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("mgo_handshake_chk: valid is unknown in %m");

endmodule
