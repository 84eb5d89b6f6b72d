--top-module tb_egress
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_sram_tp.sv
rtl/mgo_fifo.sv
rtl/mgo_egress.sv
rtl/chk/mgo_handshake_chk.sv
rtl/chk/mgo_egress_chk.sv
rtl/chk/mgo_egress_bind.sv
rtl/chk/mgo_fifo_chk.sv
rtl/chk/mgo_fifo_bind.sv
syn/formal/mgo_egress_env_chk.sv
syn/formal/mgo_egress_order_chk.sv
syn/formal/mgo_egress_env_bind.sv
syn/formal/mgo_egress_order_bind.sv
dv/unit/egress/tb_egress.sv
