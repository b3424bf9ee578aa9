# Pins of each unit built alone

yosys -import

# Read the memory macros as black boxes
proc read_macros {} {
  foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
    read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
  }
}

# Take the port and port bit counts of one module from stat
proc port_counts {top} {
  set report [tee -q -s result.string stat $top]
  set ports [regexp -inline {([0-9]+) +ports\n} $report]
  set bits [regexp -inline {([0-9]+) +port bits} $report]
  if { $ports eq {} || $bits eq {} } {
    error "ports: no port counts in the stat report of $top"
  }
  return [list [lindex $ports 1] [lindex $bits 1]]
}

set table [open $::env(PORTS_FILE) w]
puts $table [format "%-14s %-7s %8s %10s" unit size ports "port bits"]

# Read each unit alone with its interface ports flattened, as the flow does
foreach design $::env(PORT_DESIGNS) {
  lassign [split $design :] unit size
  set top afa_$unit
  puts "ports: reading $top at SIZE_$size"
  design -reset
  read_macros
  read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports -f rtl/afa_top.f \
    --top $top -G SZ=afa_pkg::SIZE_$size
  hierarchy -check -top $top
  lassign [port_counts $top] ports bits
  set line [format "%-14s %-7s %8d %10d" $top $size $ports $bits]
  puts "ports: $line"
  puts $table $line
}

close $table
puts "ports: wrote $::env(PORTS_FILE)"
