// FFT ownership checker binding

bind mgo_fft mgo_fft_own_chk u_own_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .owner_q             (u_bufmgr.owner_q),
    .mgr_cap_grant       (mgr_cap_grant),
    .mgr_cap_grant_buffer(mgr_cap_grant_buffer),
    .cap_wr_valid        (cap_wr_valid),
    .cap_wr_buffer       (cap_wr_buffer),
    .fft_be_sym_valid    (fft_be_sym_valid),
    .be_fft_sym_ready    (be_fft_sym_ready),
    .fft_be_sym          (fft_be_sym)
);
