// SRAM macro enable checker for listen

module tb_sram_listen_chk (
    input logic clk,
    input logic rst_n,
    input logic listening,
    input logic men
);

  longint unsigned listen_cycles = 0;
  longint unsigned enabled_cycles = 0;

  // Count the listening cycles seen, and say when the check first applies, so that a run shows it was live
  always @(posedge clk) begin
    if (rst_n && listening) begin
      if (listen_cycles == 0) $display("tb_sram_listen_chk: %m armed at %0t", $time);
      listen_cycles <= listen_cycles + 1;
    end
    if (rst_n && !listening && men) enabled_cycles <= enabled_cycles + 1;
  end

  a_off_in_listen :
  assert property (@(posedge clk) disable iff (!rst_n) !(listening && men))
  else $error("tb_sram_listen_chk: macro enabled while its receiver listens in %m");

  final begin
    $display("tb_sram_listen_chk %m: %0d listening cycles checked, enabled in %0d other cycles",
             listen_cycles, enabled_cycles);
  end

endmodule
