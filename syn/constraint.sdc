# Aedicule-FA clocks and ports

# Core clock, 425 MHz
set clk_period 2353
create_clock -name clk -period $clk_period [get_ports clk]

# APB clock, 100 MHz, present on afa_top and afa_csr
set pclk_period 10000
set apb_names {presetn paddr psel penable pwrite pwdata pstrb pready prdata pslverr}
if { [llength [get_ports -quiet pclk]] > 0 } {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # Clock crossings
  #
  # The clocks are unrelated, so no edge of one can be timed against an edge of the other.
  # Bound every path between them to one clk period of data path instead, clock latency left
  # out. The bridge needs this although its fields are held: the request fields must reach the
  # core flops within about one pclk period and two clk periods of the request, the response
  # fields the APB flops within two pclk periods of the acknowledge, and the bits of each session
  # bus must arrive within one sample of each other.
  foreach {from to} {clk pclk pclk clk} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] \
      $clk_period -comment "crossing bound, handshake fields and session bus"
    set_min_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] 0 \
      -comment "crossing bound, handshake fields and session bus"
  }

  # Leave the first flop of each single-bit synchronizer untimed. Its input may change at any
  # point of the capturing clock, and the second flop absorbs the metastability.
  set apb_sync_cells [get_cells -hierarchical -quiet \
    {*u_ack_sync.meta* *u_running_sync.meta* *u_rst_sync.meta*}]
  set core_sync_cells [get_cells -hierarchical -quiet {*u_req_sync.meta*}]
  if { [llength $apb_sync_cells] > 0 } {
    set_false_path -from [get_clocks clk] -to $apb_sync_cells \
      -comment "synchronizer input, acknowledge running and core reset"
  }
  if { [llength $core_sync_cells] > 0 } {
    set_false_path -from [get_clocks pclk] -to $core_sync_cells \
      -comment "synchronizer input, request"
  }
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
