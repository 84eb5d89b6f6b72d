--top-module tb_pilot
rtl/mgo_pkg.sv
rtl/mgo_pilot_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_pilot_cordic.sv
rtl/mgo_pilot_div.sv
rtl/mgo_pilot_loop.sv
rtl/mgo_pilot.sv
dv/unit/pilot/tb_pilot.sv
rtl/chk/mgo_pilot_chk.sv
rtl/chk/mgo_pilot_bind.sv
