--top-module tb_recip
rtl/mgo_recip_seed.sv
rtl/mgo_recip.sv
dv/unit/recip/tb_recip.sv
