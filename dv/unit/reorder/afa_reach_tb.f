rtl/afa_pkg.sv
rtl/if/afa_ctl_if.sv
rtl/if/afa_ltx_if.sv
rtl/if/afa_peer_if.sv
rtl/if/afa_reach_if.sv
rtl/if/afa_route_if.sv
rtl/if/afa_reg_if.sv
rtl/afa_reach.sv
dv/unit/reorder/afa_reach_tb.sv
rtl/check/afa_reach_check.sv
