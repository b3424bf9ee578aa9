rtl/afa_pkg.sv
rtl/if/afa_ctl_if.sv
rtl/if/afa_peer_if.sv
rtl/if/afa_reach_if.sv
rtl/if/afa_reg_if.sv
rtl/if/afa_police_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_ebuf_fifo.sv
rtl/afa_isched_wrr.sv
rtl/afa_esched_pkg.sv
rtl/afa_esched_shaper.sv
rtl/afa_esched_return.sv
rtl/afa_esched_list.sv
rtl/afa_esched_trip.sv
rtl/afa_esched_bank.sv
rtl/afa_esched_lane.sv
rtl/afa_esched_flow.sv
rtl/afa_esched_cell.sv
rtl/afa_esched_regs.sv
rtl/afa_esched.sv
rtl/check/afa_esched_check.sv
rtl/check/afa_esched_list_check.sv
rtl/check/afa_esched_trip_check.sv
dv/unit/ebuf/afa_esched_tb.sv
