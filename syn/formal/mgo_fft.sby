[tasks]
prove
bmc

[options]
timeout 900
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D FORMAL --top mgo_fft_formal mgo_pkg.sv mgo_fft_pkg.sv mgo_fft.sv mgo_fft_bufmgr.sv mgo_fft_capture.sv mgo_fft_engine.sv mgo_fft_readout.sv mgo_fft_twiddle.sv mgo_fft_bfly.sv mgo_sram_sp.sv mgo_fft_chk.sv mgo_fft_bind.sv mgo_fft_own_chk.sv mgo_fft_own_bind.sv mgo_fft_formal.sv
prep -top mgo_fft_formal
setundef -undriven -anyseq
select -assert-count 21 t:$check r:FLAVOR=assert %i

[files]
../../rtl/mgo_pkg.sv
../../rtl/mgo_fft_pkg.sv
../../rtl/mgo_fft.sv
../../rtl/mgo_fft_bufmgr.sv
../../rtl/mgo_fft_capture.sv
../../rtl/mgo_fft_engine.sv
../../rtl/mgo_fft_readout.sv
../../rtl/mgo_fft_twiddle.sv
../../rtl/mgo_fft_bfly.sv
../../rtl/chk/mgo_fft_chk.sv
../../rtl/chk/mgo_fft_bind.sv
mgo_sram_sp.sv
mgo_fft_own_chk.sv
mgo_fft_own_bind.sv
mgo_fft_formal.sv
