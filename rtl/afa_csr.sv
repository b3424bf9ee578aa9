// Registers and APB bridge

module afa_csr
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [REG_DATA_W-1:0] pwdata,
    input logic [3:0] pstrb,
    output logic pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic pslverr,
    output logic irq,
    output afa_cfg_t cfg,
    output afa_inject_t inject,
    afa_reg_if.host regs_pkt_in,
    afa_reg_if.host regs_ibuf,
    afa_reg_if.host regs_req,
    afa_reg_if.host regs_isched,
    afa_reg_if.host regs_spray,
    afa_reg_if.host regs_link,
    afa_reg_if.host regs_reach,
    afa_reg_if.host regs_reorder,
    afa_reg_if.host regs_ebuf,
    afa_reg_if.host regs_esched,
    input logic [EVENT_W-1:0] events_pkt_in,
    input logic [EVENT_W-1:0] events_ibuf,
    input logic [EVENT_W-1:0] events_req,
    input logic [EVENT_W-1:0] events_isched,
    input logic [EVENT_W-1:0] events_spray,
    input logic [EVENT_W-1:0] events_link,
    input logic [EVENT_W-1:0] events_reach,
    input logic [EVENT_W-1:0] events_reorder,
    input logic [EVENT_W-1:0] events_ebuf,
    input logic [EVENT_W-1:0] events_esched
);

endmodule
