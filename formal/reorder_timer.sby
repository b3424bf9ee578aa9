[options]
mode bmc
depth 16

[engines]
smtbmc --nounroll --stbv bitwuzla

[script]
read_slang -D FORMAL --top afa_reorder_timer_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_timer.sv afa_reorder_timer_check.sv afa_reorder_timer_formal.sv fakeregfile_128x64.sv
prep -flatten -top afa_reorder_timer_formal

[files]
../rtl/afa_pkg.sv
../rtl/afa_reorder_pkg.sv
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
../rtl/afa_reorder_timer.sv
../rtl/check/afa_reorder_timer_check.sv
afa_reorder_timer_formal.sv
fakeregfile_128x64.sv
