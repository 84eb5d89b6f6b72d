--top-module tb_fft
rtl/mgo_pkg.sv
rtl/mgo_fft_pkg.sv
rtl/mgo_sram_sp.sv
rtl/mgo_fft_twiddle.sv
rtl/mgo_fft_bfly.sv
rtl/mgo_fft_engine.sv
rtl/mgo_fft_capture.sv
rtl/mgo_fft_bufmgr.sv
rtl/mgo_fft_readout.sv
rtl/mgo_fft.sv
rtl/chk/mgo_fft_chk.sv
rtl/chk/mgo_fft_bind.sv
dv/unit/fft/tb_fft.sv
