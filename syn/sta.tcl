# Timing of the synthesized netlist at the slow corner

# Take settings from the environment
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set paths_per_unit $::env(STA_PATHS_PER_UNIT)
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Read cells, macros and netlist
read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [glob $libs/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib]] {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc syn/mgo.sdc

# Time data pins only.
# The reset tree has no buffers before placement, so recovery and removal would report the
# unbuffered fanout of the reset synchronizer. They are listed separately below.
set sta_recovery_removal_checks_enabled 0

# Check the constraints
puts "sta: checking constraints"
check_setup -verbose > $out/check_setup.txt
report_clock_properties > $out/clocks.txt

# Write the summary
puts "sta: summary"
set summary [open $out/timing_summary.txt w]
puts $summary "worst setup slack [format %.3f [worst_slack -max]] ns"
puts $summary "total negative setup slack [format %.3f [total_negative_slack -max]] ns"
puts $summary "worst hold slack [format %.3f [worst_slack -min]] ns (ideal clocks)"
close $summary

# Name the unit of a pin from its instance path
proc unit_of {name} {
  set parts [split $name /]
  if {[llength $parts] == 1} {
    return ports
  } elseif {[llength $parts] == 2} {
    return top
  }
  return [lindex $parts 0]
}

# Collect the worst path to every endpoint
puts "sta: collecting setup paths"
set ends [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -sort_by_slack]
array set worst {}
array set failing {}
array set total {}
array set listed {}
set endpoints [open $out/endpoints.txt w]
puts $endpoints [format "%10s  %-14s %-14s %s" slack start_unit end_unit endpoint]
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set end_pin [get_full_name [get_property $path_end endpoint]]
  set start_pin [get_full_name [get_property $path_end startpoint]]
  set unit [unit_of $end_pin]
  puts $endpoints [format "%10.3f  %-14s %-14s %s" $slack [unit_of $start_pin] $unit $end_pin]
  if {![info exists worst($unit)]} {
    set worst($unit) $slack
    set failing($unit) 0
    set total($unit) 0
    set listed($unit) {}
  }
  incr total($unit)
  if {$slack < 0} {
    incr failing($unit)
  }
  if {[llength $listed($unit)] < $paths_per_unit} {
    lappend listed($unit) [get_property $path_end endpoint]
  }
}
close $endpoints

# Report worst slack per unit
set units [open $out/units_timing.txt w]
puts $units [format "%-14s %10s %10s %10s" unit worst_ns failing endpoints]
foreach unit [lsort [array names worst]] {
  puts $units [format "%-14s %10.3f %10d %10d" $unit $worst($unit) $failing($unit) $total($unit)]
}
close $units

# Report the worst paths of every unit in full.
# Every report starts a new search, so the endpoints are kept as pins rather than path ends.
puts "sta: writing worst paths per unit"
set report $out/unit_paths.txt
set channel [open $report w]
close $channel
foreach unit [lsort [array names worst]] {
  set channel [open $report a]
  puts $channel "\n==== $unit ===="
  close $channel
  foreach end_pin $listed($unit) {
    report_checks -path_delay max -to $end_pin -fields {fanout cap slew} -digits 3 >> $report
  }
}

# List recovery and removal for later layout work
set sta_recovery_removal_checks_enabled 1
report_checks -path_group asynchronous -path_delay max -group_path_count 5 -digits 3 \
  > $out/recovery.txt
puts "sta: done, see $out/units_timing.txt"
