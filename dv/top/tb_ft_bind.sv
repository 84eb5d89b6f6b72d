// Fine-timing trace bindings

bind mgo_finetime_corr tb_ft_probe u_ft_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .sample_valid  (sample_valid),
    .sample        (sample),
    .half_scale    (half_scale),
    .res_valid     (res_valid),
    .res_index     (res_index),
    .res_line      (res_line),
    .lts_valid     (lts_valid),
    .lts_tested    (lts_tested),
    .lts_power     (lts_power),
    .lts_span_sum  (lts_span_sum),
    .lts_above     (lts_above),
    .lts_test_above(lts_test_above),
    .lts_threshold (lts_threshold),
    .lts_span_log2 (lts_span_log2),
    .sp_valid      (sp_valid),
    .sp_test_above (sp_test_above),
    .a_cand        (a_cand),
    .b_cand        (b_cand),
    .lts_count     (lts_count),
    .lts_taps      (lts_taps)
);

bind mgo_finetime tb_ft_event_probe u_ft_event_probe (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_ft_start     (seq_ft_start),
    .ft_seq_confirm   (ft_seq_confirm),
    .ft_x_sp_peak     (ft_x_sp_peak),
    .ft_x_window_valid(ft_x_window_valid),
    .ft_seq_abort     (ft_seq_abort)
);
