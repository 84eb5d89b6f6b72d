--top-module tb_cmul
rtl/mgo_cmul.sv
dv/unit/cmul/tb_cmul.sv
