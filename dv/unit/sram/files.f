--top-module tb_sram
rtl/mgo_sram_sp.sv
dv/unit/sram/tb_sram.sv
