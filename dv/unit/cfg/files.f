--top-module tb_cfg
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_sram_sp.sv
rtl/mgo_cfg_tables.sv
rtl/mgo_cfg.sv
rtl/chk/mgo_cfg_chk.sv
rtl/chk/mgo_cfg_bind.sv
dv/unit/cfg/tb_cfg.sv
