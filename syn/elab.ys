# Elaborate the full-size design and check the netlist
read_slang -f rtl/afa_top.f --top afa_top
hierarchy -check -top afa_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top afa_top
