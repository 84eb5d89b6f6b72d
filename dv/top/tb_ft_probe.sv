// Fine-timing correlator trace

module tb_ft_probe (
    input logic                clk,
    input logic                rst_n,
    input logic                start,
    input logic                sample_valid,
    input logic        [ 51:0] sample,
    input logic                half_scale,
    input logic                res_valid,
    input logic        [ 19:0] res_index,
    input logic                res_line,
    input logic                lts_valid,
    input logic                lts_tested,
    input logic        [ 42:0] lts_power,
    input logic        [ 48:0] lts_span_sum,
    input logic                lts_above,
    input logic                lts_test_above,
    input logic        [ 15:0] lts_threshold,
    input logic        [  2:0] lts_span_log2,
    input logic                sp_valid,
    input logic                sp_test_above,
    input logic                a_cand,
    input logic                b_cand,
    input logic        [  6:0] lts_count,
    input logic        [511:0] lts_taps,
    input logic        [  6:0] sp_count,
    input logic        [ 15:0] sp_threshold,
    input logic        [  1:0] sp_span_log2,
    input logic        [511:0] sp_taps,
    input logic                sp_tested,
    input logic                sp_above,
    input logic        [ 42:0] sp_power,
    input logic        [ 42:0] sp_limit,
    input logic        [ 45:0] sp_span_sum,
    input logic signed [ 17:0] sp_test_level
);

  int fd = 0;
  string path;
  longint unsigned cycle = 0;
  bit [1:0] cand_of[int unsigned];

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
      if (start)
        $fwrite(
            fd, "%m T %0d %0d %0d %0d %h\n", cycle, sp_threshold, sp_span_log2, sp_count, sp_taps
        );
      if (sample_valid) $fwrite(fd, "%m I %0d %h\n", cycle, sample);

      // Keep the array assignment of each sample for its result
      if (sample_valid) cand_of[int'(sample[51:32])] = {a_cand, b_cand};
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
      if (res_valid)
        $fwrite(
            fd,
            "%m P %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            cycle,
            res_index,
            sp_tested,
            cand_of[int'(res_index)][1],
            cand_of[int'(res_index)][0],
            sp_power,
            sp_limit,
            sp_span_sum,
            sp_test_level,
            sp_above,
            sp_test_above
        );
    end
  end

endmodule
