--top-module tb_reset_sync
--timescale 1ns/100ps
rtl/mgo_reset_sync.sv
dv/unit/reset_sync/tb_reset_sync.sv
