rtl/mgo_pkg.sv
rtl/mgo_fft_pkg.sv
rtl/mgo_pilot_pkg.sv
rtl/mgo_cfg.sv
rtl/mgo_cfg_tables.sv
rtl/mgo_chanest_recip.sv
rtl/mgo_chanest_smooth.sv
rtl/mgo_chanest.sv
rtl/mgo_clock_gate.sv
rtl/mgo_derot.sv
rtl/mgo_derot_cordic.sv
rtl/mgo_detect.sv
rtl/mgo_detect_coarse.sv
rtl/mgo_detect_dc.sv
rtl/mgo_detect_delay.sv
rtl/mgo_detect_metric.sv
rtl/mgo_egress.sv
rtl/mgo_eq.sv
rtl/mgo_eq_cmul.sv
rtl/mgo_eq_phasor.sv
rtl/mgo_eq_rotate.sv
rtl/mgo_eq_scale.sv
rtl/mgo_eq_stage.sv
rtl/mgo_fft.sv
rtl/mgo_fft_bfly.sv
rtl/mgo_fft_bufmgr.sv
rtl/mgo_fft_capture.sv
rtl/mgo_fft_engine.sv
rtl/mgo_fft_readout.sv
rtl/mgo_fft_twiddle.sv
rtl/mgo_fifo.sv
rtl/mgo_finetime.sv
rtl/mgo_finetime_angle.sv
rtl/mgo_finetime_coarse.sv
rtl/mgo_finetime_coarse_test.sv
rtl/mgo_finetime_code.sv
rtl/mgo_finetime_array.sv
rtl/mgo_finetime_corr.sv
rtl/mgo_finetime_edge.sv
rtl/mgo_finetime_span.sv
rtl/mgo_finetime_chain.sv
rtl/mgo_finetime_freq.sv
rtl/mgo_finetime_queue.sv
rtl/mgo_finetime_taprot.sv
rtl/mgo_finetime_cand.sv
rtl/mgo_ingress.sv
rtl/mgo_ingress_agc.sv
rtl/mgo_ofdmrx.sv
rtl/mgo_pilot.sv
rtl/mgo_pilot_cordic.sv
rtl/mgo_pilot_div.sv
rtl/mgo_pilot_loop.sv
rtl/mgo_recip_seed.sv
rtl/mgo_reset_sync.sv
rtl/mgo_rx_core.sv
rtl/mgo_seq.sv
rtl/mgo_sram_sp.sv
rtl/mgo_sram_tp.sv
