// Reorder unit testbench wrapper

module afa_reorder_tb
  import afa_pkg::*;
#(
    parameter bit FULL_SIZE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Timer settings
    input logic [15:0] gap_timeout_cycles,
    input logic [19:0] open_timeout_cycles,
    input logic [15:0] skew_hold_cycles,

    // Stored descriptors
    input  logic                      rdesc_valid,
    output logic                      rdesc_ready,
    input  logic         [EBUF_W-1:0] rdesc_buffer,
    input  afa_rx_meta_t              rdesc_meta,

    // Release decisions
    output logic                         rel_valid,
    input  logic                         rel_ready,
    output logic         [          1:0] rel_op,
    output logic                         rel_has_buffer,
    output logic         [   EBUF_W-1:0] rel_buffer,
    output logic         [CONTEXT_W-1:0] rel_context,
    output afa_rx_meta_t                 rel_meta,

    // Peer generations, three bits per source
    input logic [256*GENERATION_W-1:0] peer_generation,

    output logic hold,

    // Register window
    input  logic                  reg_req,
    input  logic                  reg_write,
    input  logic [REG_ADDR_W-1:0] reg_addr,
    input  logic [REG_DATA_W-1:0] reg_wdata,
    output logic                  reg_ack,
    output logic [REG_DATA_W-1:0] reg_rdata,

    output logic [EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  afa_rdesc_if rdesc ();
  afa_rel_if rel ();
  afa_peer_if peer ();
  afa_reg_if regs ();

  // Configuration
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.running = 1'b1;
    cfg.gap_timeout_cycles = gap_timeout_cycles;
    cfg.open_timeout_cycles = open_timeout_cycles;
    cfg.skew_hold_cycles = skew_hold_cycles;
  end

  // Flat ports
  assign rdesc.valid = rdesc_valid;
  assign rdesc.buffer = rdesc_buffer;
  assign rdesc.meta = rdesc_meta;
  assign rdesc_ready = rdesc.ready;

  assign rel_valid = rel.valid;
  assign rel.ready = rel_ready;
  assign rel_op = rel.op;
  assign rel_has_buffer = rel.has_buffer;
  assign rel_buffer = rel.buffer;
  assign rel_context = rel.context_id;
  assign rel_meta = rel.meta;

  assign peer.generation = peer_generation;
  assign peer.epoch = '0;
  assign peer.seen_valid = 1'b0;
  assign peer.seen_source = '0;
  assign peer.seen_epoch = 1'b0;

  assign regs.req = reg_req;
  assign regs.write = reg_write;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  afa_reorder #(
      .SZ(FULL_SIZE ? SIZE_FULL : SIZE_SMALL)
  ) u_reorder (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .rdesc (rdesc.sink),
      .rel   (rel.source),
      .peer  (peer.user),
      .hold  (hold),
      .regs  (regs.unit),
      .events(events)
  );

endmodule
