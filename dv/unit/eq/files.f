--top-module tb_eq
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_eq_stage.sv
rtl/mgo_eq_cmul.sv
rtl/mgo_eq_phasor.sv
rtl/mgo_eq_rotate.sv
rtl/mgo_eq_scale.sv
rtl/mgo_eq.sv
rtl/chk/mgo_eq_chk.sv
rtl/chk/mgo_eq_bind.sv
dv/unit/eq/tb_eq.sv
