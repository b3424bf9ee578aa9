// Fabric link testbench wrapper

module afa_link_tb
  import afa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [              19:0] link_up_cycles,
    output logic [        WORD_W-1:0] tx_word,
    output logic                      tx_ctrl,
    input  logic [        WORD_W-1:0] rx_word,
    input  logic                      rx_ctrl,
    input  logic                      rx_valid,
    input  logic                      pcs_ok,
    input  logic                      cell_data_valid,
    input  logic [        WORD_W-1:0] cell_data_header,
    input  logic [        CELL_W-1:0] cell_data_payload,
    input  logic                      cell_ctrl_valid,
    input  logic [        WORD_W-1:0] cell_ctrl_header,
    input  logic [CTRL_PAYLOAD_W-1:0] cell_ctrl_payload,
    output logic                      slot_release,
    output logic                      up,
    output logic                      ctrl_ready,
    output logic                      rx_cell_valid,
    input  logic                      rx_cell_ready,
    output logic [        WORD_W-1:0] rx_cell_header,
    output logic [        CELL_W-1:0] rx_cell_payload,
    output logic                      rx_ctrl_valid,
    input  logic                      rx_ctrl_ready,
    output logic [        WORD_W-1:0] rx_ctrl_header,
    output logic [CTRL_PAYLOAD_W-1:0] rx_ctrl_payload,
    input  logic                      hold,
    output logic [    REG_DATA_W-1:0] rx_cells,
    output logic [    REG_DATA_W-1:0] tx_cells,
    output logic [    REG_DATA_W-1:0] crc_errors,
    output logic [    REG_DATA_W-1:0] down_count,
    output logic                      link_event,
    output logic [               8:0] fifo_occupancy
);

  afa_cfg_t    cfg;
  afa_header_t rx_header;
  afa_header_t ctrl_header;

  always_comb begin
    cfg = '0;
    cfg.link_up_cycles = link_up_cycles;
  end

  afa_link #(
      .SZ        (SIZE_SMALL),
      .LINK_INDEX(0)
  ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .tx_word          (tx_word),
      .tx_ctrl          (tx_ctrl),
      .rx_word          (rx_word),
      .rx_ctrl          (rx_ctrl),
      .rx_valid         (rx_valid),
      .pcs_ok           (pcs_ok),
      .cell_data_valid  (cell_data_valid),
      .cell_data_header (afa_header_t'(cell_data_header)),
      .cell_data_payload(cell_data_payload),
      .cell_ctrl_valid  (cell_ctrl_valid),
      .cell_ctrl_header (afa_header_t'(cell_ctrl_header)),
      .cell_ctrl_payload(cell_ctrl_payload),
      .slot_release     (slot_release),
      .up               (up),
      .ctrl_ready       (ctrl_ready),
      .rx_cell_valid    (rx_cell_valid),
      .rx_cell_ready    (rx_cell_ready),
      .rx_cell_header   (rx_header),
      .rx_cell_payload  (rx_cell_payload),
      .rx_ctrl_valid    (rx_ctrl_valid),
      .rx_ctrl_ready    (rx_ctrl_ready),
      .rx_ctrl_header   (ctrl_header),
      .rx_ctrl_payload  (rx_ctrl_payload),
      .hold             (hold),
      .rx_cells         (rx_cells),
      .tx_cells         (tx_cells),
      .crc_errors       (crc_errors),
      .down_count       (down_count),
      .link_event       (link_event)
  );

  assign rx_cell_header = rx_header;
  assign rx_ctrl_header = ctrl_header;

  // Expose the receive FIFO fill for the overflow test
  assign fifo_occupancy = 9'(u_link.occupancy);

endmodule
