--top-module tb_fifo_ram
rtl/mgo_sram_tp.sv
rtl/mgo_fifo_ram.sv
rtl/mgo_fifo.sv
rtl/chk/mgo_fifo_ram_chk.sv
rtl/chk/mgo_fifo_ram_bind.sv
rtl/chk/mgo_handshake_chk.sv
dv/unit/fifo_ram/tb_fifo_ram.sv
