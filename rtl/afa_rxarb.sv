// Receive arbiter

module afa_rxarb
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_lrx_if.arbiter lrx,
    afa_rxcell_if.sink loopback,
    afa_rxcell_if.source rx_data,
    afa_ctl_if.source status_rx,
    afa_ctl_if.source credit_rx,
    afa_ctl_if.source reach_rx,
    afa_peer_if.observer peer,
    input logic reorder_hold,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_rx_cells,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_tx_cells,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_crc_errors,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_down_count,
    input logic [MAX_LINKS-1:0] link_events,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
