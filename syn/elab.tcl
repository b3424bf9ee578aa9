# Elaborate the design and check the netlist

# Read the memory macros as black boxes
proc read_macros {} {
  set macro_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  foreach macro {fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
    yosys read_liberty -lib $macro_dir/$macro.lib
  }
}

# Elaborate the full-size build and look for latches
puts "elab: afa_top at SIZE_FULL"
read_macros
yosys read_slang -f rtl/afa_top.f --top afa_top
yosys hierarchy -check -top afa_top
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys tee -q -o build/elab_stat_full.txt stat -top afa_top

# Check every net of a flattened reduced build
proc check_flat {size} {
  puts "elab: afa_top at SIZE_$size, flattened"
  yosys design -reset
  read_macros
  yosys read_slang -f rtl/afa_top.f --top afa_top -G SZ=afa_pkg::SIZE_$size
  yosys hierarchy -check -top afa_top
  yosys proc
  yosys flatten
  yosys opt_clean
  yosys check -assert
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  yosys tee -q -o build/elab_stat_[string tolower $size].txt stat -top afa_top
}

# Check the reduced builds flat, because the full-size check takes ten minutes
check_flat SMALL
check_flat LAYOUT
