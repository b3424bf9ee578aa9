// Link choice and cell build

module afa_spray
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_pick_if.spray pick,
    afa_icell_if.sink icell,
    afa_ctl_if.sink status_tx,
    afa_ctl_if.sink credit_tx,
    afa_ctl_if.sink reach_tx,
    afa_ltx_if.spray ltx,
    afa_reach_if.user reach,
    afa_rxcell_if.source loopback,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
