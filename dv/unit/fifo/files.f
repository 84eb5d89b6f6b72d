--top-module tb_fifo
rtl/mgo_sram_tp.sv
rtl/mgo_fifo.sv
rtl/chk/mgo_fifo_chk.sv
rtl/chk/mgo_handshake_chk.sv
dv/unit/fifo/tb_fifo.sv
dv/unit/fifo/bind_fifo.sv
