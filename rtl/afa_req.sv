// VOQ status requests

module afa_req
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_qevt_if.sink qevt,
    afa_cevt_if.sink cevt,
    afa_group_if.keeper group,
    afa_reach_if.user reach,
    afa_ctl_if.source status_tx,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
