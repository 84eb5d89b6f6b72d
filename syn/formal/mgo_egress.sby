[tasks]
prove
prove_state split
prove_entries_0_7 split entries
prove_entries_8_15 split entries
prove_entries_16_23 split entries
prove_entries_24_31 split entries
bmc

[options]
timeout 900
prove: mode prove
prove: depth 1
split: mode prove
split: depth 1
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc bitwuzla
split: smtbmc bitwuzla
bmc: smtbmc boolector

[script]
read_slang -D FORMAL --top mgo_egress_formal mgo_pkg.sv mgo_sram_tp.sv mgo_fifo.sv mgo_egress.sv mgo_egress_env_chk.sv mgo_egress_order_chk.sv mgo_egress_formal.sv
prep -top mgo_egress_formal
setundef -undriven -anyseq
select -assert-count 53 t:$check r:FLAVOR=assert %i
select -assert-count 8 t:$check r:FLAVOR=assume %i
prove_state: select -set goals t:$check r:FLAVOR=assert %i n:*.f_tone_entry %d
prove_entries_0_7: select -set goals t:$check r:FLAVOR=assert %i n:*.g_entry?[01234567]?.f_tone_entry %i
prove_entries_8_15: select -set goals t:$check r:FLAVOR=assert %i n:*.g_entry?[89]?.f_tone_entry n:*.g_entry?1[012345]?.f_tone_entry %u %i
prove_entries_16_23: select -set goals t:$check r:FLAVOR=assert %i n:*.g_entry?1[6789]?.f_tone_entry n:*.g_entry?2[0123]?.f_tone_entry %u %i
prove_entries_24_31: select -set goals t:$check r:FLAVOR=assert %i n:*.g_entry?2[456789]?.f_tone_entry n:*.g_entry?3[01]?.f_tone_entry %u %i
split: chformal -delay 1 t:$check r:FLAVOR=assert %i @goals %d
split: chformal -assert2assume t:$check r:FLAVOR=assert %i @goals %d
prove_state: select -assert-count 21 t:$check r:FLAVOR=assert %i
prove_state: select -assert-count 40 t:$check r:FLAVOR=assume %i
entries: select -assert-count 8 t:$check r:FLAVOR=assert %i
entries: select -assert-count 53 t:$check r:FLAVOR=assume %i

[files]
../../rtl/mgo_pkg.sv
../../rtl/mgo_sram_tp.sv
../../rtl/mgo_fifo.sv
../../rtl/mgo_egress.sv
mgo_egress_env_chk.sv
mgo_egress_order_chk.sv
mgo_egress_formal.sv
