// Fine-timing search event trace

module tb_ft_event_probe (
    input logic clk,
    input logic rst_n,
    input logic seq_ft_start,
    input logic ft_seq_confirm,
    input logic ft_x_sp_peak,
    input logic ft_x_window_valid,
    input logic ft_seq_abort,
    input logic ing_ft_sample_valid,
    input logic det_ft_flags_valid,
    input logic [2:0] det_ft_flags,
    input logic [19:0] ft_x_window_start
);

  int fd = 0;
  string path;
  longint unsigned cycle = 0;

  // Open the trace named by +ft_trace
  initial begin
    if ($value$plusargs("ft_trace=%s", path)) fd = $fopen($sformatf("%s.%m", path), "w");
  end

  // Write each event with the cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fd != 0 && rst_n) begin
      if (seq_ft_start) $fwrite(fd, "%m E %0d start\n", cycle);
      if (ft_seq_confirm) $fwrite(fd, "%m E %0d confirm\n", cycle);
      if (ft_x_sp_peak) $fwrite(fd, "%m E %0d peak\n", cycle);
      if (ft_x_window_valid) $fwrite(fd, "%m E %0d window %0d\n", cycle, ft_x_window_start);
      if (ing_ft_sample_valid) $fwrite(fd, "%m W %0d\n", cycle);
      if (det_ft_flags_valid) $fwrite(fd, "%m F %0d %0d\n", cycle, det_ft_flags);
      if (ft_seq_abort) $fwrite(fd, "%m E %0d abort\n", cycle);
    end
  end

endmodule
