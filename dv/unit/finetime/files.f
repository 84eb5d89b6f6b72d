--top-module tb_finetime
rtl/mgo_pkg.sv
rtl/mgo_sram_sp.sv
rtl/mgo_fifo.sv
rtl/mgo_finetime_array.sv
rtl/mgo_finetime_code.sv
rtl/mgo_finetime_corr.sv
rtl/mgo_finetime_edge.sv
rtl/mgo_finetime_span.sv
rtl/mgo_finetime_chain.sv
rtl/mgo_finetime_angle.sv
rtl/mgo_finetime_coarse.sv
rtl/mgo_finetime_coarse_test.sv
rtl/mgo_finetime_freq.sv
rtl/mgo_finetime_queue.sv
rtl/mgo_finetime_taprot.sv
rtl/mgo_finetime_cand.sv
rtl/mgo_finetime.sv
rtl/chk/mgo_finetime_chk.sv
rtl/chk/mgo_finetime_coarse_chk.sv
rtl/chk/mgo_finetime_bind.sv
rtl/chk/mgo_finetime_coarse_bind.sv
rtl/chk/mgo_finetime_queue_chk.sv
rtl/chk/mgo_finetime_queue_bind.sv
dv/unit/finetime/tb_finetime.sv
