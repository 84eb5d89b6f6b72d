--top-module tb_pilot
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_recip_seed.sv
rtl/mgo_recip.sv
rtl/mgo_cordic.sv
rtl/mgo_pilot.sv
dv/unit/pilot/tb_pilot.sv
rtl/chk/mgo_pilot_chk.sv
rtl/chk/mgo_pilot_bind.sv
