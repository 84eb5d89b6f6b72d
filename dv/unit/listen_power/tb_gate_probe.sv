// Clock gate pulse counter

module tb_gate_probe (
    input logic gclk
);
  import tb_listen_power_pkg::*;

  longint unsigned pulses = 0;
  int fd;

  always @(posedge gclk) begin
    if (measure) begin
      pulses <= pulses + 1;
    end
  end

  // Append the count once the run has ended
  final begin
    fd = $fopen(CountsFile, "a");
    $fdisplay(fd, "GATE %m %0d", pulses);
    $fclose(fd);
  end

endmodule
