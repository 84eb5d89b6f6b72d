--top-module tb_derot
rtl/mgo_pkg.sv
rtl/mgo_derot_cordic.sv
rtl/mgo_derot.sv
rtl/chk/mgo_derot_chk.sv
rtl/chk/mgo_derot_bind.sv
dv/unit/derot/tb_derot.sv
