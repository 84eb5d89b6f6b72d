# Timing of the synthesized netlist at the slow corner

# Take settings from the environment
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
set paths_per_unit $::env(STA_PATHS_PER_UNIT)
set libs $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set receiver mgo_rx_core

# Read cells, macros and netlists
read_liberty $libs/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [lsort [concat [glob $libs/sg13g2_sram/lib/RM_IHPSG13_1P_*_bm_bist_slow_1p08V_125C.lib] \
    [glob $libs/sg13g2_sram/lib/RM_IHPSG13_2P_*_slow_1p08V_125C.lib]]] {
  read_liberty $lib
}
read_verilog $out/$receiver.v
if {$top ne $receiver} {
  read_verilog $out/$top.v
}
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

# Name the receiver and unit of a pin from its instance path.
# A pin of a receiver's own cells belongs to unit "receiver", a pin of the quad's own cells to
# unit "quad" and a port to unit "ports".
proc place_of {name} {
  global top receiver
  set parts [split $name /]
  set rx -
  if {$top ne $receiver && [llength $parts] > 1} {
    if {![regexp {^g_rx\[(\d+)\]\.u_rx_core$} [lindex $parts 0] -> index]} {
      return [list - quad]
    }
    set rx rx$index
    set parts [lrange $parts 1 end]
  }
  if {[llength $parts] == 1} {
    return [list - ports]
  } elseif {[llength $parts] == 2} {
    return [list $rx receiver]
  }
  return [list $rx [lindex $parts 0]]
}

# Collect the worst path to every endpoint
puts "sta: collecting setup paths"
set ends [find_timing_paths -path_delay max -group_path_count 10000000 -endpoint_path_count 1 \
  -sort_by_slack]
array set worst {}
array set failing {}
array set total {}
array set listed {}
set endpoints [open $out/endpoints.txt w]
puts $endpoints [format "%10s  %-4s %-12s %-4s %-12s %s" slack rx start_unit rx end_unit endpoint]
foreach path_end $ends {
  set slack [get_property $path_end slack]
  set end_pin [get_full_name [get_property $path_end endpoint]]
  set start_pin [get_full_name [get_property $path_end startpoint]]
  set place [place_of $end_pin]
  puts $endpoints [format "%10.3f  %-4s %-12s %-4s %-12s %s" $slack {*}[place_of $start_pin] {*}$place $end_pin]
  if {![info exists worst($place)]} {
    set worst($place) $slack
    set failing($place) 0
    set total($place) 0
    set listed($place) {}
  }
  incr total($place)
  if {$slack < 0} {
    incr failing($place)
  }
  if {[llength $listed($place)] < $paths_per_unit} {
    lappend listed($place) [get_property $path_end endpoint]
  }
}
close $endpoints

# Report worst slack per unit and receiver, and from and to the ports
set units [open $out/units_timing.txt w]
puts $units [format "%-14s %-4s %10s %10s %10s" unit rx worst_ns failing endpoints]
foreach place [lsort [array names worst]] {
  lassign $place rx unit
  puts $units [format "%-14s %-4s %10.3f %10d %10d" $unit $rx $worst($place) $failing($place) $total($place)]
}
foreach {label from_to} [list inputs [list -from [all_inputs]] outputs [list -to [all_outputs]]] {
  set paths [find_timing_paths -path_delay max {*}$from_to -group_path_count 1]
  if {[llength $paths] == 0} {
    error "no timed path [lindex $from_to 0] the $label"
  }
  puts $units [format "%-14s %-4s %10.3f" $label - [get_property [lindex $paths 0] slack]]
}
close $units

# Report the worst paths of every unit in full.
# Every report starts a new search, so the endpoints are kept as pins rather than path ends.
puts "sta: writing worst paths per unit"
set report $out/unit_paths.txt
set channel [open $report w]
close $channel
foreach place [lsort [array names worst]] {
  set channel [open $report a]
  puts $channel "\n==== [lindex $place 1] [lindex $place 0] ===="
  close $channel
  foreach end_pin $listed($place) {
    report_checks -path_delay max -to $end_pin -fields {fanout cap slew} -digits 3 >> $report
  }
}

# List recovery and removal for later layout work
set sta_recovery_removal_checks_enabled 1
report_checks -path_group asynchronous -path_delay max -group_path_count 5 -digits 3 \
  > $out/recovery.txt
puts "sta: done, see $out/units_timing.txt"
