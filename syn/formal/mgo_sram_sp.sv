// Formal model of the single-port SRAM wrapper

module mgo_sram_sp #(
    parameter int Depth = 256,
    parameter int Width = 64
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wmask,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  // Leave the read data undriven. The proof script makes it a free value in every cycle,
  // so the contents are unconstrained and only the control is proved.
  /* verilator lint_off UNDRIVEN */
  logic [Width-1:0] free_rdata;
  /* verilator lint_on UNDRIVEN */

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ports;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ports = ^{clk, ce, we, addr, wmask, wdata};

  assign rdata = free_rdata;

endmodule
