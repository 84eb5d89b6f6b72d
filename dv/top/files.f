--top-module mgo_ofdmrx
-f rtl/mgo_ofdmrx.f
-f rtl/mgo_chk.f
dv/top/tb_cov_seq_probe.sv
dv/top/tb_cov_core_probe.sv
dv/top/tb_cov_bind.sv
dv/top/tb_reset_probe.sv
dv/top/tb_reset_bind.sv
-Wno-fatal
-CFLAGS -O1
-CFLAGS -std=c++20
--x-initial-edge
