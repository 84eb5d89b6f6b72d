--top-module mgo_ofdmrx
+define+MGO_IHP_MACROS
-f rtl/mgo_ofdmrx.f
-f rtl/mgo_chk.f
dv/top/tb_cov_seq_probe.sv
dv/top/tb_cov_core_probe.sv
dv/top/tb_cov_bind.sv
-f dv/sram/sram.f
dv/sram/tb_sram_listen_chk.sv
dv/sram/tb_sram_listen_bind.sv
-Wno-fatal
-CFLAGS -O1
-CFLAGS -std=c++20
-CFLAGS -I$(MGO_REPO_ROOT)/dv/top
--x-initial-edge
