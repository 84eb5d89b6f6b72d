--top-module tb_listen_power
-f rtl/mgo_ofdmrx.f
-f rtl/mgo_chk.f
dv/unit/listen_power/tb_listen_power_pkg.sv
dv/unit/listen_power/tb_gate_probe.sv
dv/unit/listen_power/tb_sram_probe.sv
dv/unit/listen_power/tb_listen_power_bind.sv
dv/unit/listen_power/tb_listen_power.sv
