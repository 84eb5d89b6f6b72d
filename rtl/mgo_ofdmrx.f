rtl/mgo_pkg.sv
rtl/mgo_sram_sp.sv
rtl/mgo_clock_gate.sv
rtl/mgo_reset_sync.sv
rtl/mgo_cordic.sv
rtl/mgo_cmul.sv
rtl/mgo_recip.sv
rtl/mgo_fifo.sv
rtl/mgo_ingress.sv
rtl/mgo_detect.sv
rtl/mgo_derot.sv
rtl/mgo_finetime.sv
rtl/mgo_fft.sv
rtl/mgo_chanest.sv
rtl/mgo_pilot.sv
rtl/mgo_eq.sv
rtl/mgo_egress.sv
rtl/mgo_seq.sv
rtl/mgo_cfg.sv
rtl/mgo_rx_core.sv
rtl/mgo_ofdmrx.sv
