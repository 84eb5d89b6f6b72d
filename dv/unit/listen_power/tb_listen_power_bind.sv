// Listen power probes

bind mgo_clock_gate tb_gate_probe u_power_probe (.gclk(gclk));

bind mgo_sram_sp tb_sram_probe #(
    .Bits(Depth * Width)
) u_power_probe (
    .clk(clk),
    .ce (ce)
);
