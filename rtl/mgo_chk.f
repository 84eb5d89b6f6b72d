rtl/chk/mgo_cfg_chk.sv
rtl/chk/mgo_chanest_chk.sv
rtl/chk/mgo_derot_chk.sv
rtl/chk/mgo_detect_chk.sv
rtl/chk/mgo_detect_dc_chk.sv
rtl/chk/mgo_egress_chk.sv
rtl/chk/mgo_eq_chk.sv
rtl/chk/mgo_fft_chk.sv
rtl/chk/mgo_fifo_chk.sv
rtl/chk/mgo_finetime_chk.sv
rtl/chk/mgo_finetime_coarse_chk.sv
rtl/chk/mgo_finetime_queue_chk.sv
rtl/chk/mgo_handshake_chk.sv
rtl/chk/mgo_ingress_chk.sv
rtl/chk/mgo_pilot_chk.sv
rtl/chk/mgo_seq_chk.sv
rtl/chk/mgo_cfg_bind.sv
rtl/chk/mgo_chanest_bind.sv
rtl/chk/mgo_derot_bind.sv
rtl/chk/mgo_detect_bind.sv
rtl/chk/mgo_egress_bind.sv
rtl/chk/mgo_eq_bind.sv
rtl/chk/mgo_fft_bind.sv
rtl/chk/mgo_fifo_bind.sv
rtl/chk/mgo_finetime_bind.sv
rtl/chk/mgo_finetime_coarse_bind.sv
rtl/chk/mgo_finetime_queue_bind.sv
rtl/chk/mgo_ingress_bind.sv
rtl/chk/mgo_pilot_bind.sv
rtl/chk/mgo_seq_bind.sv
syn/formal/mgo_fft_own_chk.sv
syn/formal/mgo_seq_flow_chk.sv
syn/formal/mgo_egress_env_chk.sv
syn/formal/mgo_egress_order_chk.sv
syn/formal/mgo_fft_own_bind.sv
syn/formal/mgo_seq_flow_bind.sv
syn/formal/mgo_egress_env_bind.sv
syn/formal/mgo_egress_order_bind.sv
