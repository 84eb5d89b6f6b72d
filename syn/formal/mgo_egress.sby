[tasks]
prove
bmc

[options]
timeout 900
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc boolector

[script]
read_slang -D FORMAL --top mgo_egress_formal mgo_pkg.sv mgo_fifo.sv mgo_egress.sv mgo_egress_env_chk.sv mgo_egress_order_chk.sv mgo_egress_formal.sv
prep -top mgo_egress_formal
setundef -undriven -anyseq
select -assert-count 52 t:$check r:FLAVOR=assert %i
select -assert-count 8 t:$check r:FLAVOR=assume %i

[files]
../../rtl/mgo_pkg.sv
../../rtl/mgo_fifo.sv
../../rtl/mgo_egress.sv
mgo_egress_env_chk.sv
mgo_egress_order_chk.sv
mgo_egress_formal.sv
