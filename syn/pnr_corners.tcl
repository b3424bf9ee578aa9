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

# Write the bound of each clock crossing and the synchronizer inputs left untimed
if { [llength [get_clocks -quiet pclk]] == 0 } {
  puts $out "Clock crossings none"
} else {
  puts $out [format "Clock crossings, bound %.0f ps" [get_property [get_clocks clk] period]]
  foreach {from to} {clk pclk pclk clk} {
    foreach corner {WC BC} {
      foreach {check delay} {setup max hold min} {
        set path_ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
          -path_delay $delay -corner $corner -sort_by_slack -group_path_count 100000 \
          -endpoint_path_count 1 -unique_paths_to_endpoint]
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
        set row "$from to $to corner $corner $check endpoints [llength $path_ends]"
        puts $out "crossing $row failing $failing worst $worst"
        puts "pnr-corners: crossing $row, $failing failing, worst $worst ps"
      }
    }
  }

  # Count the input flops of each synchronizer and the crossing paths still timed into them
  foreach {from name pattern} {
    clk acknowledge *u_ack_sync.meta*
    clk running *u_running_sync.meta*
    clk core_reset *u_rst_sync.meta*
    pclk request *u_req_sync.meta*
  } {
    set cells [get_cells -hierarchical -quiet $pattern]
    set timed 0
    foreach cell $cells {
      set path_ends [find_timing_paths -from [get_clocks $from] -to $cell -path_delay max \
        -corner WC -group_path_count 1 -endpoint_path_count 1]
      incr timed [llength $path_ends]
    }
    puts $out "synchronizer $name cells [llength $cells] timed $timed"
    puts "pnr-corners: synchronizer $name, [llength $cells] cells, $timed timed from $from"
  }
}
close $out
