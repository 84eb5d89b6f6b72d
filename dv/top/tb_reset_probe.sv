// Receiver reset probe

module tb_reset_probe (
    input logic rst_n,
    input logic core_rst_n
);

  import "DPI-C" function void mgo_reset_change(
    input string scope,
    input int    domain,
    input int    level
  );

  // Domains, shared with dv/top/reset_probe.h
  localparam int DomainBlock = 0;
  localparam int DomainCore = 1;

  // Report every change of the block and core resets
  always @(rst_n) begin
    mgo_reset_change($sformatf("%m"), DomainBlock, int'(rst_n));
  end

  always @(core_rst_n) begin
    mgo_reset_change($sformatf("%m"), DomainCore, int'(core_rst_n));
  end

endmodule
