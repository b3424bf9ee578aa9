// Egress reordering

module afa_reorder
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input afa_cfg_t cfg,
    afa_rdesc_if.sink rdesc,
    afa_rel_if.source rel,
    afa_peer_if.user peer,
    output logic hold,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

endmodule
