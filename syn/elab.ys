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
