# Aedicule-FA clocks and ports

# Core clock, 425 MHz
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]

# APB clock, 100 MHz, present on afa_top and afa_csr
set pclk_period 10000
set apb_names {presetn paddr psel penable pwrite pwdata pstrb pready prdata pslverr}
if { [llength [get_ports -quiet pclk]] > 0 } {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # The clocks are unrelated. A signal crossing between them goes through an afa_sync two-flop
  # synchronizer, or is a request field held stable until its synchronized handshake returns, so
  # no path from one domain to the other is timed.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# Sort the ports into the two domains by name
proc port_base { port } {
  regsub {\[[0-9]+\]$} [string map {\\ {}} [get_full_name $port]] {} base
  return $base
}

set core_inputs {}
set core_outputs {}
set apb_inputs {}
set apb_outputs {}
foreach port [all_inputs] {
  set base [port_base $port]
  if { $base == "clk" || $base == "pclk" } {
    continue
  }
  if { [lsearch -exact $apb_names $base] >= 0 } {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if { [lsearch -exact $apb_names [port_base $port]] >= 0 } {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Port budgets as a fraction of the period
set io_max 0.2
set io_min 0.05

# Core ports
#
# Give the core inputs their budget as path delays into the clk domain, not as input delays.
# OpenSTA makes a search tag for every input delay, and the time to file each one grows with
# their number, so the first timing update of afa_rxarb (57,781 inputs) did not end in 30 minutes.
# The limits leave the logic exactly what input delays of io_max and io_min would.
set_max_delay -from $core_inputs -to [get_clocks clk] [expr {$clk_period * (1 - $io_max)}]
set_min_delay -from $core_inputs -to [get_clocks clk] [expr {-$clk_period * $io_min}]
set_output_delay -clock clk -max [expr {$clk_period * $io_max}] $core_outputs
set_output_delay -clock clk -min 0 $core_outputs

# APB ports
if { [llength $apb_inputs] > 0 } {
  set_input_delay -clock pclk -max [expr {$pclk_period * $io_max}] $apb_inputs
  set_input_delay -clock pclk -min [expr {$pclk_period * $io_min}] $apb_inputs
  set_output_delay -clock pclk -max [expr {$pclk_period * $io_max}] $apb_outputs
  set_output_delay -clock pclk -min 0 $apb_outputs
}
