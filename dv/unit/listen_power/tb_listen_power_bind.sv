// Listen power probes

bind mgo_clock_gate tb_gate_probe u_power_probe (.gclk(gclk));

// Sample SRAM enables on the free-running clock, because the FFT banks sit on a gated clock
bind mgo_sram_sp tb_sram_probe #(
    .Bits (Depth * Width),
    .Macro(1'b0)
) u_power_probe (
    .clk(mgo_rx_core.clk),
    .ce (ce)
);

// Count macro enables in the macro model itself, so that a wrapper counts as an SRAM exactly when it
// holds a macro
bind tb_sram_macro tb_sram_probe #(
    .Bits (Depth * Width),
    .Macro(1'b1)
) u_power_probe (
    .clk(mgo_rx_core.clk),
    .ce (A_MEN)
);

// The two-port wrapper holds one 64 x 32 macro per 32 bits of width, so its probe counts the bits of
// those macros
bind mgo_sram_tp tb_sram_probe #(
    .Bits (((Width + 31) / 32) * 64 * 32),
    .Macro(1'b0)
) u_power_probe (
    .clk(mgo_rx_core.clk),
    .ce (a_we || b_ce)
);

bind tb_sram_tp_macro tb_sram_probe #(
    .Bits (Depth * Width),
    .Macro(1'b1)
) u_power_probe (
    .clk(mgo_rx_core.clk),
    .ce (A_MEN || B_MEN)
);
