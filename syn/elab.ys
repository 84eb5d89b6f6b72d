# Elaboration checks
proc

# Find latches outside the clock gate.
# read_slang flattens the design, so gate latches are told apart by their source file.
log -header "Latches outside mgo_clock_gate"
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$_DLATCH_* %u t:$_DLATCHSR_* %u a:src=*/mgo_clock_gate.sv:* %d

# Find loops, undriven and multiply driven nets
log -header "Combinational loops, undriven and multiply driven nets"
flatten
opt_clean
check -assert

# Find logic on asynchronous resets outside the reset wrapper.
# A glitch from a decode would reset the flops behind it, so every asynchronous reset must come from a
# flop, a port or mgo_reset_sync. The cone of each reset net is walked through combinational cells only,
# which stops it at flops and ports. read_slang writes the flops as $aldff with a constant load value.
log -header "Asynchronous resets from flops, ports and mgo_reset_sync only"
select -set async_reset_flops t:$adff t:$adffe t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$adlatch t:$dlatchsr %u %u %u %u %u %u %u
select -set async_reset_nets @async_reset_flops %ci1:+$adff,$adffe,$adlatch[ARST]:+$aldff,$aldffe[ALOAD,AD]:+$dffsr,$dffsre,$dlatchsr[SET,CLR] w:* %i
select -set async_reset_logic @async_reset_nets %cie* w:* %d
select -set async_reset_decode @async_reset_logic a:src=*/mgo_reset_sync.sv:* %d
printattrs @async_reset_decode
select -assert-none @async_reset_decode

# Find x constants, which read_slang uses for variables that nothing drives.
# Mux inputs that are x are dropped first, because latch inference and reads past the end
# of an array leave them there.
log -header "Variables without a driver"
bmuxmap
pmuxtree
opt_expr -mux_undef
setundef -anyseq
select -assert-none t:$anyseq

log -header "Elaboration checks passed"
stat
