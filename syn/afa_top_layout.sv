// Layout-size top for lint

module afa_top_layout
  import afa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    CELL_W-1:0] s_axis_tdata,
    input  logic [CELL_BYTES-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic [          31:0] s_axis_tuser,

    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [    CELL_W-1:0] m_axis_tdata,
    output logic [CELL_BYTES-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic [          31:0] m_axis_tuser,

    output logic [SIZE_LAYOUT.links-1:0][WORD_W-1:0] link_tx_data,
    output logic [SIZE_LAYOUT.links-1:0]             link_tx_ctrl,
    input  logic [SIZE_LAYOUT.links-1:0][WORD_W-1:0] link_rx_data,
    input  logic [SIZE_LAYOUT.links-1:0]             link_rx_ctrl,
    input  logic [SIZE_LAYOUT.links-1:0]             link_rx_valid,
    input  logic [SIZE_LAYOUT.links-1:0]             link_pcs_ok,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [REG_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic                  pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic                  pslverr,
    output logic                  irq
);

  afa_top #(.SZ(SIZE_LAYOUT)) u_top (.*);

endmodule
