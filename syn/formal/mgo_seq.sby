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
read_slang -D FORMAL --top mgo_seq_formal mgo_pkg.sv mgo_seq.sv mgo_clock_gate.sv mgo_seq_flow_chk.sv mgo_seq_flow_bind.sv mgo_seq_formal.sv
prep -top mgo_seq_formal
setundef -undriven -anyseq
select -assert-count 11 t:$check r:FLAVOR=assert %i

[files]
../../rtl/mgo_pkg.sv
../../rtl/mgo_seq.sv
mgo_clock_gate.sv
mgo_seq_flow_chk.sv
mgo_seq_flow_bind.sv
mgo_seq_formal.sv
