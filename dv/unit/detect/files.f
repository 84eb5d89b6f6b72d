--top-module tb_detect
rtl/mgo_pkg.sv
rtl/mgo_clock_gate.sv
rtl/mgo_detect_dc.sv
rtl/mgo_detect_delay.sv
rtl/mgo_detect_metric.sv
rtl/mgo_detect_coarse.sv
rtl/mgo_detect.sv
rtl/chk/mgo_detect_chk.sv
rtl/chk/mgo_detect_dc_chk.sv
rtl/chk/mgo_detect_bind.sv
dv/unit/detect/tb_detect.sv
