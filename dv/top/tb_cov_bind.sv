// Functional coverage probe bindings

bind mgo_seq tb_cov_seq_probe u_cov_probe (.*);

bind mgo_rx_core tb_cov_core_probe u_cov_probe (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cfg_x_commit          (cfg_x_commit),
    .fft_active            (cfg_x_active.fft),
    .pilot_fft_adjust_valid(pilot_fft_adjust_valid),
    .pilot_fft_adjust_late (pilot_fft_adjust_late),
    .ing_cfg_saturated     (ing_cfg_saturated),
    .s_axis_tvalid         (s_axis_tvalid),
    .s_axis_tready         (s_axis_tready),
    .det_x_coarse_valid    (det_x_coarse_valid),
    .det_x_coarse_freq     (det_x_coarse_freq),
    .ft_x_coarse_valid     (ft_x_coarse_valid)
);
