// SRAM enable counter

module tb_sram_probe #(
    parameter int Bits  = 0,
    parameter bit Macro = 1'b0
) (
    input logic clk,
    input logic ce
);
  import tb_listen_power_pkg::*;

  longint unsigned ce_cycles = 0;
  longint unsigned ce_measured = 0;
  int fd;

  always @(posedge clk) begin
    if (ce && out_of_reset) begin
      ce_cycles <= ce_cycles + 1;
      if (Macro) begin
        sram_ce_cycles++;
      end
      if (measure) begin
        ce_measured <= ce_measured + 1;
      end
    end
  end

  // Append the count once the run has ended
  final begin
    fd = $fopen(CountsFile, "a");
    $fdisplay(fd, "%s %m %0d %0d %0d", Macro ? "MACRO" : "SRAM", Bits, ce_cycles, ce_measured);
    $fclose(fd);
  end

endmodule
