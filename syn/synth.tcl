# Synthesis for IHP SG13G2
yosys -import

# Take settings from the environment
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set period_ps $::env(SYNTH_PERIOD_PS)
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macro_libs [lsort [glob $libs/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib]]
set dont_use {-dont_use sg13g2_lgcp_1 -dont_use sg13g2_slgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_dfrbp_2}

# Read cells and macros as black boxes
read_liberty -lib $cell_lib
foreach lib $macro_libs {
  read_liberty -lib $lib
}

# Read the design
read_slang -D MGO_IHP_MACROS -D MGO_IHP_CELLS -f rtl/mgo_ofdmrx.f --top $top --keep-hierarchy
hierarchy -check -top $top

# Keep one module per unit of the receiver.
# The clock gates are left out so that their cells land in the receiver's own module.
select -none
select mgo_rx_core*/c:u_* %M mgo_clock_gate* %d
setattr -mod -set keep_hierarchy 1
select -clear

# Map words, multipliers and adders.
# Resource sharing is off because its SAT search did not finish within 15 minutes on the
# fine timing correlators.
synth -top $top -flatten -booth -noshare -extra-map +/choices/kogge-stone.v -noabc
opt_clean -purge

# Name flops after their registers
yosys rename -wire

# Map flops
dfflibmap -liberty $cell_lib {*}$dont_use
opt

# Map logic for the clock period at the slow corner.
# The default script of abc, which starts with SAT sweeping, did not finish the pilot unit
# within 15 minutes, so it is replaced by delay-driven mapping, buffering and sizing.
setundef -zero
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr
set abc_script "+strash;&get -n;&dch;&nf {D};&put;buffer -c;topo;stime -c;upsize -c {D};dnsize -c {D};stime -p"
abc -liberty $cell_lib {*}$dont_use -constr $out/abc.constr -D $period_ps -script $abc_script
splitnets
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO

# Check and write
tee -o $out/check.txt check -mapped
set stat_libs [list -liberty $cell_lib]
foreach lib $macro_libs {
  lappend stat_libs -liberty $lib
}
tee -o $out/stat.txt stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v

# Count cells and flops per module
proc count {sel} {
  set text [tee -q -s result.string select -count {*}$sel]
  regexp {(\d+) objects} $text -> n
  return $n
}
set flop_types {t:sg13g2_dfrbp* t:sg13g2_sdf*}
set summary [open $out/units.txt w]
puts $summary [format "%-48s %8s %8s %8s" module cells flops macros]
foreach module [lsort [tee -q -s result.string select -list-mod *]] {
  set module [string trim $module]
  if {$module eq "" || [string match {sg13g2_*} $module] || [string match {RM_IHPSG13_*} $module]} {
    continue
  }
  set cells [count [list $module/c:* $module/t:RM_IHPSG13_* %d $module/t:mgo_* %d]]
  set flops [count [list $module/t:sg13g2_dfrbp* $module/t:sg13g2_sdf* %u]]
  set macros [count [list $module/t:RM_IHPSG13_*]]
  puts $summary [format "%-48s %8d %8d %8d" $module $cells $flops $macros]
}
close $summary
