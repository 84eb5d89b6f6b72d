// Reset probe bindings

bind mgo_rx_core tb_reset_probe u_reset_probe (
    .rst_n     (rst_n),
    .core_rst_n(core_rst_n)
);
