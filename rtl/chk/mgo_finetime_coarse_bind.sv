// Fine timing coarse line checker binding

bind mgo_finetime_freq mgo_finetime_coarse_chk #(
    .SumWidth (SumWidth),
    .LineDepth(5)
) u_coarse_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (start || window_valid),
    .line           (u_coarse.line_q),
    .line_valid     (u_coarse.line_valid_q),
    .fresh          (u_coarse.fresh_q),
    .sum_have       (u_coarse.sum_have),
    .move           (u_coarse.move_q),
    .shifting       (u_coarse.shift_re_q[0]),
    .test_begin     (u_coarse.test_begin_q),
    .test_open      (u_coarse.test_open),
    .verdict        (u_coarse.verdict_q),
    .verdict_aside  (u_coarse.verdict_aside),
    .verdict_restart(u_coarse.verdict_restart),
    .verdict_kept   (u_coarse.verdict_kept),
    .departs        (u_coarse.u_test.departs),
    .moved          (u_coarse.moved_q),
    .refresh_start  (refresh_start),
    .total_count    (u_coarse.total_count_q),
    .total_energy   (u_coarse.total_energy_q),
    .total_step     (u_coarse.total_step_q),
    .total_clip     (u_coarse.total_clip_q),
    .departed       (u_coarse.departed_q),
    .total_re       (sum_q[2]),
    .total_im       (sum_q[3]),
    .total_clear    (total_clear)
);
