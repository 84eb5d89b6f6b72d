// Valid-ready handshake checker
module mgo_handshake_chk #(
    parameter int Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] data
);

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("mgo_handshake_chk: valid withdrawn without ready in %m");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("mgo_handshake_chk: data changed while stalled in %m");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("mgo_handshake_chk: valid is unknown in %m");

endmodule
