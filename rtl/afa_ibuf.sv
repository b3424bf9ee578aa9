// Ingress buffer

module afa_ibuf
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    input afa_inject_t inject,
    afa_enq_if.sink enq,
    afa_adm_if.responder adm,
    afa_qevt_if.source qevt,
    afa_head_if.source head,
    afa_deq_if.sink deq,
    afa_icell_if.source icell,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
