# Synthesis for IHP SG13G2
yosys -import

# Take settings from the environment
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set period_ps $::env(SYNTH_PERIOD_PS)
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set macro_libs [lsort [concat [glob $libs/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] \
  [glob $libs/sg13g2_sram/lib/RM_IHPSG13_2P_*_slow_1p08V_125C.lib]]]
set dont_use {-dont_use sg13g2_lgcp_1 -dont_use sg13g2_slgcp_1 -dont_use sg13g2_sighold -dont_use sg13g2_dfrbp_2}
set receiver mgo_rx_core
set defines {-D MGO_IHP_MACROS -D MGO_IHP_CELLS}

if {$top ne $receiver && $top ne "mgo_ofdmrx"} {
  error "SYNTH_TOP must be mgo_ofdmrx or $receiver"
}

# Read cells and macros as black boxes
proc read_libraries {} {
  global cell_lib macro_libs
  read_liberty -lib $cell_lib
  foreach lib $macro_libs {
    read_liberty -lib $lib
  }
}

# Map flops and logic of the current design for the clock period at the slow corner
proc map_cells {} {
  global cell_lib dont_use out period_ps

  # Name flops after their registers
  yosys rename -wire

  dfflibmap -liberty $cell_lib {*}$dont_use
  opt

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
}

# Check, report and write the current design
proc write_netlist {name} {
  global cell_lib macro_libs out
  tee -o $out/check_$name.txt check -mapped
  set stat_libs [list -liberty $cell_lib]
  foreach lib $macro_libs {
    lappend stat_libs -liberty $lib
  }
  tee -o $out/stat_$name.txt stat {*}$stat_libs
  write_verilog -noattr -noexpr -nohex -nodec $out/$name.v
}

# Count cells, flops and macros per module
proc count {sel} {
  set text [tee -q -s result.string select -count {*}$sel]
  regexp {(\d+) objects} $text -> n
  return $n
}

proc count_units {channel {skip {}}} {
  foreach module [lsort [tee -q -s result.string select -list-mod *]] {
    set module [string trim $module]
    if {$module eq "" || $module eq $skip || [string match {sg13g2_*} $module]
        || [string match {RM_IHPSG13_*} $module]} {
      continue
    }
    set cells [count [list $module/c:* $module/t:RM_IHPSG13_* %d $module/t:mgo_* %d]]
    set flops [count [list $module/t:sg13g2_dfrbp* $module/t:sg13g2_sdf* %u]]
    set macros [count [list $module/t:RM_IHPSG13_*]]
    puts $channel [format "%-48s %8d %8d %8d" $module $cells $flops $macros]
  }
}

set summary [open $out/units.txt w]
puts $summary [format "%-48s %8s %8s %8s" module cells flops macros]

# Synthesize one receiver
read_libraries
read_slang {*}$defines -f rtl/mgo_ofdmrx.f --top $receiver --keep-hierarchy
hierarchy -check -top $receiver

# Keep one module per unit of the receiver.
# The clock gates are left out so that their cells land in the receiver's own module.
select -none
select $receiver/c:u_* %M mgo_clock_gate* %d
setattr -mod -set keep_hierarchy 1
select -clear

# Map words, multipliers and adders.
# Resource sharing is off because its SAT search did not finish within 15 minutes on the
# fine timing correlators.
synth -top $receiver -flatten -booth -noshare -extra-map +/choices/kogge-stone.v -noabc
opt_clean -purge
map_cells
write_netlist $receiver
count_units $summary

# Synthesize the quad around four instances of the receiver netlist.
# The receivers are read as black boxes, so that the receiver is synthesized once and its
# netlist is instantiated four times. Nothing is optimized across a receiver's ports.
if {$top ne $receiver} {
  design -reset
  read_libraries
  read_slang {*}$defines -f rtl/mgo_ofdmrx.f --top $top --keep-hierarchy --blackboxed-module $receiver
  hierarchy -check -top $top
  synth -top $top -flatten -noabc
  opt_clean -purge
  map_cells
  write_netlist $top
  count_units $summary $receiver
}
close $summary
