[tasks]
order
order_reach
progress
progress_reach
expiry

[options]
order: mode bmc
order: depth 14
order: aigsmt bitwuzla
order_reach: mode cover
order_reach: depth 14
order_reach: skip 9
progress: mode bmc
progress: depth 38
progress: aigsmt bitwuzla
progress_reach: mode cover
progress_reach: depth 21
progress_reach: skip 9
expiry: mode bmc
expiry: depth 30
expiry: aigsmt bitwuzla

[engines]
order: abc bmc3
progress: abc bmc3
expiry: abc bmc3
order_reach: smtbmc bitwuzla
progress_reach: smtbmc bitwuzla

[script]
order: read_slang -D FORMAL --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_expiry_check.sv afa_reorder_slice_formal.sv
order_reach: read_slang -D FORMAL -D REACH --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_expiry_check.sv afa_reorder_slice_formal.sv
progress: read_slang -D FORMAL -D PROGRESS --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_expiry_check.sv afa_reorder_slice_formal.sv
expiry: read_slang -D FORMAL -D EXPIRY --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_expiry_check.sv afa_reorder_slice_formal.sv
progress_reach: read_slang -D FORMAL -D PROGRESS -D REACH --top afa_reorder_slice_formal afa_pkg.sv afa_reorder_pkg.sv afa_ram_1r1w.sv afa_ram_1r1w_check.sv afa_reorder_decide.sv afa_reorder_mcast.sv afa_reorder_store.sv afa_reorder_timer.sv afa_reorder_slice.sv afa_reorder_buffer_check.sv afa_reorder_slice_check.sv afa_reorder_expiry_check.sv afa_reorder_slice_formal.sv
prep -flatten -top afa_reorder_slice_formal
progress: chformal -assert -remove t:$check n:*.a_held_progress_proof %d
order: chformal -assert -remove n:*.a_expiry_decided_proof n:*.a_offer_taken_proof %u
expiry: chformal -assert -remove t:$check n:*.a_expiry_decided_proof n:*.a_offer_taken_proof %u %d
order_reach: chformal -cover -remove c:u_slice.*
progress_reach: chformal -cover -remove c:u_slice.*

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
../rtl/check/afa_reorder_expiry_check.sv
afa_reorder_slice_formal.sv
