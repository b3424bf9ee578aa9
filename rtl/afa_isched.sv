// Ingress credit scheduler

module afa_isched
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_qevt_if.sink qevt,
    afa_head_if.sink head,
    afa_deq_if.source deq,
    afa_pick_if.scheduler pick,
    afa_ctl_if.sink credit_rx,
    afa_cevt_if.source cevt,
    afa_group_if.user group,
    afa_reach_if.user reach,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
