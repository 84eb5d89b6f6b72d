--top-module tb_seq
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_seq.sv
rtl/chk/mgo_seq_chk.sv
rtl/chk/mgo_seq_bind.sv
dv/unit/seq/tb_seq.sv
