rtl/afa_pkg.sv
rtl/if/afa_cevt_if.sv
rtl/if/afa_ctl_if.sv
rtl/if/afa_group_if.sv
rtl/if/afa_qevt_if.sv
rtl/if/afa_reach_if.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_req_build.sv
rtl/afa_req.sv
dv/unit/req/afa_req_tb.sv
rtl/check/afa_req_check.sv
