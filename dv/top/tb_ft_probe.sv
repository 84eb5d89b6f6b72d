// Fine-timing correlator trace

module tb_ft_probe (
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input logic         sample_valid,
    input logic [ 51:0] sample,
    input logic         half_scale,
    input logic         res_valid,
    input logic [ 19:0] res_index,
    input logic         res_line,
    input logic         lts_valid,
    input logic         lts_tested,
    input logic [ 42:0] lts_power,
    input logic [ 48:0] lts_span_sum,
    input logic         lts_above,
    input logic         lts_test_above,
    input logic [ 15:0] lts_threshold,
    input logic [  2:0] lts_span_log2,
    input logic         sp_valid,
    input logic         sp_test_above,
    input logic         a_cand,
    input logic         b_cand,
    input logic [  6:0] lts_count,
    input logic [511:0] lts_taps
);

  int fd = 0;
  string path;
  longint unsigned cycle = 0;

  // Open the trace named by +ft_trace
  initial begin
    if ($value$plusargs("ft_trace=%s", path)) fd = $fopen($sformatf("%s.%m", path), "w");
  end

  // Write the strobes of every instance with the cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fd != 0 && rst_n) begin
      if (start)
        $fwrite(
            fd,
            "%m S %0d %0d %0d %0d %h\n",
            cycle,
            lts_threshold,
            lts_span_log2,
            lts_count,
            lts_taps
        );
      if (sample_valid) $fwrite(fd, "%m I %0d %h\n", cycle, sample);
      if (res_valid)
        $fwrite(
            fd,
            "%m R %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            cycle,
            res_index,
            res_line,
            lts_valid,
            lts_tested,
            lts_power,
            lts_span_sum,
            lts_above,
            lts_test_above,
            half_scale,
            sp_valid,
            sp_test_above,
            a_cand | b_cand
        );
    end
  end

endmodule
