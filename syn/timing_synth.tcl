# Synthesis timing by unit

# Print each step with the time since the start
set start_ms [clock milliseconds]
proc progress { message } {
  set seconds [expr {([clock milliseconds] - $::start_ms) / 1000.0}]
  puts [format "timing: %s at %.0f s" $message $seconds]
}

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc
progress "netlist loaded"

# Drop the buffers of synthesis and buffer again as layout will. ABC splits a net of high fanout
# into a serial chain of buffers (up to 1.2 ns on one path), which timing-driven global placement
# removes in the same way. It also leaves nets such as a macro address that drive hundreds of pins
# on one gate, whose slew alone costs up to 10 ns. Wires are not modelled before placement.
progress "removing synthesis buffers"
remove_buffers
progress "buffering"
repair_design -pre_placement
progress "buffered"

set corner WC
set report_dir $::env(REPORTS_DIR)
set units {pkt_in ibuf req isched spray link rxarb reach reorder ebuf esched csr}
set paths_per_unit 20

# A unit built alone owns every path
set design_unit [string range $::env(DESIGN_NAME) 4 end]
if { [lsearch -exact $units $design_unit] < 0 } {
  set design_unit top
}

# Drop the reset inputs from this report only. Until placement the reset nets drive every flop
# with no buffer tree, so their delay says nothing about the RTL.
set_false_path -from [get_ports -quiet {rst_n presetn}]

# Name the unit that owns a pin or port. A hierarchical netlist separates kept modules with a
# slash and flattened ones with a dot, so both read as a dot here.
proc unit_of { name } {
  set name [string map {\\ {} / .} $name]
  if { [regexp {^g_link\[[0-9]+\]\.g_used\.u_link\.} $name] } {
    return link
  }
  foreach unit $::units {
    if { [string match "u_${unit}.*" $name] } {
      return $unit
    }
  }
  return $::design_unit
}

proc pin_name { object } {
  return [string map {\\ {}} [get_full_name $object]]
}

# Collect the worst path to every endpoint
progress "finding paths at corner $corner"
set path_ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
  -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
progress "[llength $path_ends] endpoints found"

# Sort them into units by endpoint, or by startpoint for a top-level output
set total_negative 0
foreach unit [concat $units top] {
  set failing($unit) 0
  set worst($unit) {}
  set paths($unit) {}
}
foreach path_end $path_ends {
  set end_pin [get_property $path_end endpoint]
  set start [pin_name [get_property $path_end startpoint]]
  set end [pin_name $end_pin]
  set unit [unit_of $end]
  if { $unit == "top" } {
    set unit [unit_of $start]
  }
  set slack [get_property $path_end slack]
  if { $slack < 0 } {
    incr failing($unit)
    set total_negative [expr { $total_negative + $slack }]
  }
  if { [llength $paths($unit)] < $paths_per_unit } {
    lappend paths($unit) $end_pin
  }
  if { $worst($unit) == {} } {
    set worst($unit) [list $slack $start $end]
  }
}

# Write the summary
set summary [open $report_dir/timing_synth_summary.txt w]
puts $summary "Synthesis timing, corner $corner, clk [format %.0f [get_property [get_clocks clk] period]] ps"
puts $summary "Endpoints [llength $path_ends], worst slack\
  [format %.0f [get_property [lindex $path_ends 0] slack]] ps,\
  total negative slack [format %.0f $total_negative] ps"
puts $summary ""
puts $summary [format "%-8s %8s %10s  %s" unit failing slack_ps "worst path"]
foreach unit [concat $units top] {
  if { $worst($unit) == {} } {
    puts $summary [format "%-8s %8s %10s" $unit - -]
    continue
  }
  lassign $worst($unit) slack start end
  puts $summary [format "%-8s %8d %10.0f  %s -> %s" $unit $failing($unit) $slack $start $end]
}
close $summary

# Write the worst paths of each unit in full. Only the endpoint pins are kept from the search
# above, because each report_checks frees the path ends of the previous search.
foreach unit [concat $units top] {
  if { $paths($unit) == {} } {
    continue
  }
  set file $report_dir/timing_synth_$unit.txt
  progress "writing $file"
  set stream [open $file w]
  puts $stream "Worst paths into $unit, corner $corner"
  close $stream
  foreach end_pin $paths($unit) {
    report_checks -path_delay max -corner $corner -to $end_pin -format full \
      -fields {fanout cap slew} -digits 0 >> $file
  }
}
