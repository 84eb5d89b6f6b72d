--top-module tb_chanest
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_recip_seed.sv
rtl/mgo_chanest_recip.sv
rtl/mgo_chanest_smooth.sv
rtl/mgo_chanest.sv
rtl/chk/mgo_chanest_chk.sv
rtl/chk/mgo_chanest_bind.sv
dv/unit/chanest/tb_chanest.sv
