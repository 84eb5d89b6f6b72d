--top-module tb_ingress
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_ingress_agc.sv
rtl/mgo_ingress.sv
rtl/chk/mgo_handshake_chk.sv
rtl/chk/mgo_ingress_chk.sv
rtl/chk/mgo_ingress_bind.sv
dv/unit/ingress/tb_ingress.sv
