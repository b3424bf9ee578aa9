[tasks]
order
progress

[options]
mode bmc
order: depth 25
progress: depth 33

[engines]
order: smtbmc --nounroll bitwuzla
progress: abc bmc3

[script]
order: read_slang -D FORMAL --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_slice_formal.sv
progress: read_slang -D FORMAL -D PROGRESS --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_slice_formal.sv
prep -flatten -top afa_reorder_slice_formal

[files]
../rtl/afa_pkg.sv
../rtl/afa_reorder_pkg.sv
../rtl/lib/afa_ram_1r1w.sv
../rtl/check/afa_ram_1r1w_check.sv
../rtl/afa_reorder_decide.sv
../rtl/afa_reorder_mcast.sv
../rtl/afa_reorder_store.sv
../rtl/afa_reorder_timer.sv
../rtl/afa_reorder_slice.sv
../rtl/check/afa_reorder_buffer_check.sv
../rtl/check/afa_reorder_slice_check.sv
afa_reorder_slice_formal.sv
