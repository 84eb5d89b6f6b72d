// SRAM macro listen checker binding

// A receiver listens when its sequencer is in LISTEN and no packet is open. The enable is sampled on the
// free-running clock, because the FFT banks sit on a gated clock that stops in listen.
bind RM_IHPSG13_1P_1024x16_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_1024x32_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_1024x64_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_1024x8_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_2048x64_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_256x32_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_256x48_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_256x64_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_4096x16_c3_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_4096x8_c3_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_512x32_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_512x64_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

bind RM_IHPSG13_1P_64x64_c2_bm_bist tb_sram_listen_chk u_listen_chk (
    .clk      (mgo_rx_core.clk),
    .rst_n    (mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)),
    .men      (A_MEN)
);

// The egress FIFO drains the tones of the last packet after the sequencer is back in listen, so its
// macros are checked only once the egress is idle and no tone arrives.
bind RM_IHPSG13_2P_64x32_c2 tb_sram_listen_chk u_listen_chk (
    .clk(mgo_rx_core.clk),
    .rst_n(mgo_rx_core.core_rst_n),
    .listening(mgo_rx_core.seq_cfg_state == mgo_pkg::StListen && !(|mgo_rx_core.u_seq.alive_q)
               && !mgo_rx_core.egr_x_busy && !mgo_rx_core.eq_egr_valid),
    .men(A_MEN || B_MEN)
);
