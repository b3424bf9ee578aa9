# Gates per module before mapping

yosys -import

set unit $::env(AFA_UNIT)
set top [expr {$unit eq "top" ? "afa_top" : "afa_$unit"}]
puts "stat: reading $top at SIZE_$::env(AFA_SIZE)"

# Read the memory macros as black boxes
foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
  read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}

set slang_args [list -D SYNTHESIS --keep-hierarchy --ignore-assertions -f rtl/afa_top.f \
  --top $top -G SZ=afa_pkg::SIZE_$::env(AFA_SIZE)]
if { $top ne "afa_top" } {
  lappend slang_args --allow-toplevel-iface-ports
}
read_slang {*}$slang_args
hierarchy -check -top $top

# Map to simple gates with no ABC, keeping every module
puts "stat: mapping to gates"
synth -run :fine -nofsm
memory_map
opt -full
techmap
opt -fast
tee -q -o $::env(STAT_FILE) stat

# List the largest modules
set stream [open $::env(STAT_FILE)]
set sizes {}
set module {}
while { [gets $stream line] >= 0 } {
  if { [regexp {^=== (.*) ===$} $line -> name] } {
    set module $name
  } elseif { $module ne {} && [regexp {^\s+([0-9]+)\s+cells$} $line -> count] } {
    lappend sizes [list $module $count]
    set module {}
  }
}
close $stream
foreach entry [lrange [lsort -integer -decreasing -index 1 $sizes] 0 11] {
  puts [format "stat: %8d gates  %s" [lindex $entry 1] [lindex $entry 0]]
}
puts "stat: wrote $::env(STAT_FILE)"
