// Egress credit scheduler

module afa_esched
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_ctl_if.sink status_rx,
    afa_ctl_if.source credit_tx,
    input logic [31:0] port_full,
    afa_peer_if.user peer,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
