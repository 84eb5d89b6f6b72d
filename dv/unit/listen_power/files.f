--top-module tb_listen_power
+define+MGO_IHP_MACROS
-f rtl/mgo_ofdmrx.f
-f rtl/mgo_chk.f
-f dv/sram/sram.f
dv/sram/tb_sram_listen_chk.sv
dv/sram/tb_sram_listen_bind.sv
dv/unit/listen_power/tb_listen_power_pkg.sv
dv/unit/listen_power/tb_gate_probe.sv
dv/unit/listen_power/tb_sram_probe.sv
dv/unit/listen_power/tb_listen_power_bind.sv
dv/unit/listen_power/tb_listen_power.sv
