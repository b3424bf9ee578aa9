# Final timing by corner

# Write the worst setup and hold slack of each corner after the final report. The flow's own
# metrics give the worst over both corners only.
# Load the final design when run alone, after the flow
if { [ord::get_db_block] == "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_spef [file join $::env(RESULTS_DIR) 6_final.spef]
}

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report w]
puts $out "Final timing by corner, clk [get_property [get_clocks clk] period] ps"
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]
    set worst {}
    set failing 0
    foreach path_end $path_ends {
      set slack [get_property $path_end slack]
      if { $worst == {} || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        incr failing
      }
    }
    if { $worst == {} } {
      set worst -
    } else {
      set worst [format %.1f $worst]
    }
    puts $out "corner $corner $check endpoints [llength $path_ends] failing $failing worst $worst"
    puts "pnr-corners: $corner $check, [llength $path_ends] endpoints, $failing failing, worst $worst ps"
  }
}
close $out
