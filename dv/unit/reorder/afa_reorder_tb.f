rtl/afa_pkg.sv
rtl/if/afa_rdesc_if.sv
rtl/if/afa_rel_if.sv
rtl/if/afa_peer_if.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_reorder_pkg.sv
rtl/afa_reorder_store.sv
rtl/afa_reorder_decide.sv
rtl/afa_reorder_timer.sv
rtl/afa_reorder_mcast.sv
rtl/afa_reorder_slice.sv
rtl/afa_reorder.sv
dv/unit/reorder/afa_reorder_tb.sv
rtl/check/afa_reorder_buffer_check.sv
rtl/check/afa_reorder_slice_check.sv
rtl/check/afa_reorder_expiry_check.sv
rtl/check/afa_reorder_timer_check.sv
rtl/check/afa_reorder_check.sv
