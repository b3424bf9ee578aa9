rtl/afa_pkg.sv
rtl/if/afa_cevt_if.sv
rtl/if/afa_ctl_if.sv
rtl/if/afa_deq_if.sv
rtl/if/afa_group_if.sv
rtl/if/afa_head_if.sv
rtl/if/afa_pick_if.sv
rtl/if/afa_qevt_if.sv
rtl/if/afa_reach_if.sv
rtl/if/afa_aged_if.sv
rtl/if/afa_reg_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/check/afa_ram_1r1w_check.sv
rtl/afa_isched_pkg.sv
rtl/if/afa_issue_if.sv
rtl/afa_isched_wrr.sv
rtl/afa_isched_find.sv
rtl/afa_isched_credit.sv
rtl/afa_isched_queue.sv
rtl/afa_isched_age.sv
rtl/afa_isched_start.sv
rtl/afa_isched_mcast.sv
rtl/afa_isched_slots.sv
rtl/afa_isched_issue.sv
rtl/afa_isched.sv
dv/unit/isched/afa_isched_tb.sv
rtl/check/afa_isched_check.sv
rtl/check/afa_isched_credit_check.sv
rtl/check/afa_isched_bound_check.sv
rtl/check/afa_isched_mcast_check.sv
