--top-module tb_cordic
rtl/mgo_cordic.sv
dv/unit/cordic/tb_cordic.sv
