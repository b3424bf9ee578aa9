// Packet ingress and segmentation

module afa_pkt_in
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [CELL_W-1:0] s_axis_tdata,
    input logic [CELL_BYTES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [31:0] s_axis_tuser,
    afa_adm_if.requester adm,
    afa_enq_if.source enq,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
