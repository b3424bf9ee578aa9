// Reachability table

module afa_reach
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_ctl_if.sink reach_rx,
    afa_ctl_if.source reach_tx,
    afa_ltx_if.monitor links,
    afa_peer_if.keeper peer,
    afa_reach_if.keeper reach,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
