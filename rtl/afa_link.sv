// Fabric link

module afa_link
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    parameter int unsigned LINK_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    output logic [WORD_W-1:0] tx_word,
    output logic tx_ctrl,
    input logic [WORD_W-1:0] rx_word,
    input logic rx_ctrl,
    input logic rx_valid,
    input logic pcs_ok,
    input logic cell_data_valid,
    input afa_header_t cell_data_header,
    input logic [CELL_W-1:0] cell_data_payload,
    input logic cell_ctrl_valid,
    input afa_header_t cell_ctrl_header,
    input logic [CTRL_PAYLOAD_W-1:0] cell_ctrl_payload,
    output logic slot_release,
    output logic up,
    output logic ctrl_ready,
    output logic rx_cell_valid,
    input logic rx_cell_ready,
    output afa_header_t rx_cell_header,
    output logic [CELL_W-1:0] rx_cell_payload,
    input logic hold,
    output logic [REG_DATA_W-1:0] rx_cells,
    output logic [REG_DATA_W-1:0] tx_cells,
    output logic [REG_DATA_W-1:0] crc_errors,
    output logic [REG_DATA_W-1:0] down_count,
    output logic link_event
);

endmodule
