rtl/mgo_pkg.sv
rtl/mgo_sram_sp.sv
rtl/mgo_sram_tp.sv
rtl/mgo_clock_gate.sv
rtl/mgo_reset_sync.sv
rtl/mgo_recip_seed.sv
rtl/mgo_fifo.sv
