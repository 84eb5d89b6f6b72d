[tasks]
bmc
bmc_small

[options]
timeout 900
mode bmc
depth 12

[engines]
smtbmc boolector

[script]
read_slang -D FORMAL --top mgo_egress_formal mgo_pkg.sv mgo_fifo.sv mgo_egress.sv mgo_egress_order_chk.sv mgo_egress_formal.sv
prep -top mgo_egress_formal
setundef -undriven -anyseq
select -assert-count 5 t:$check r:FLAVOR=assert %i

[files]
bmc: ../../rtl/mgo_pkg.sv
bmc_small: ../../build/formal/pkg/mgo_pkg.sv
../../rtl/mgo_fifo.sv
../../rtl/mgo_egress.sv
mgo_egress_order_chk.sv
mgo_egress_formal.sv
