// Egress buffer

module afa_ebuf
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    input afa_inject_t inject,
    afa_rxcell_if.sink rx_data,
    afa_rdesc_if.source rdesc,
    afa_rel_if.sink rel,
    output logic [31:0] port_full,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [CELL_W-1:0] m_axis_tdata,
    output logic [CELL_BYTES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [31:0] m_axis_tuser,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
