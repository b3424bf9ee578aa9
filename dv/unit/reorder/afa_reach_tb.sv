// Reachability unit testbench wrapper

module afa_reach_tb
  import afa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                 mesh_mode,
    input logic [ADAPTER_W-1:0] adapter_id,
    input logic [MAX_LINKS-1:0] active_links,
    input logic [         15:0] refresh_cycles,
    input logic [         19:0] reach_timeout_cycles,

    // Received reachability cells
    input  logic                      rx_valid,
    output logic                      rx_ready,
    input  logic [CTRL_PAYLOAD_W-1:0] rx_payload,
    input  logic [        LINK_W-1:0] rx_link,

    // Transmitted beacons
    output logic                             tx_valid,
    input  logic                             tx_ready,
    output afa_header_t                      tx_header,
    output logic        [CTRL_PAYLOAD_W-1:0] tx_payload,
    output logic        [        LINK_W-1:0] tx_link,

    input logic [MAX_LINKS-1:0] links_up,

    // Observed cells and peer state
    input  logic                        seen_valid,
    input  logic [       ADAPTER_W-1:0] seen_source,
    input  logic                        seen_epoch,
    output logic [256*GENERATION_W-1:0] peer_generation,
    output logic [               255:0] peer_epoch,

    // Reachability
    output logic [256*MAX_LINKS-1:0] link_mask,
    output logic [            255:0] reachable,

    // Register window
    input  logic                  reg_req,
    input  logic [REG_ADDR_W-1:0] reg_addr,
    output logic                  reg_ack,
    output logic [REG_DATA_W-1:0] reg_rdata,

    output logic [EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  afa_ctl_if reach_rx ();
  afa_ctl_if reach_tx ();
  afa_ltx_if ltx[SIZE_SMALL.links] ();
  afa_peer_if peer ();
  afa_reach_if reach ();
  afa_route_if route[SIZE_SMALL.links] ();
  afa_reg_if regs ();

  // Configuration
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.running = 1'b1;
    cfg.mesh_mode = mesh_mode;
    cfg.adapter_id = adapter_id;
    cfg.active_links = active_links;
    cfg.session = 8'h01;
    cfg.refresh_cycles = refresh_cycles;
    cfg.reach_timeout_cycles = reach_timeout_cycles;
  end

  // Flat ports
  always_comb begin
    reach_rx.header = '0;
    reach_rx.header.cell_type = CELL_REACH;
  end

  assign reach_rx.valid = rx_valid;
  assign reach_rx.payload = rx_payload;
  assign reach_rx.link = rx_link;
  assign rx_ready = reach_rx.ready;

  assign tx_valid = reach_tx.valid;
  assign reach_tx.ready = tx_ready;
  assign tx_header = reach_tx.header;
  assign tx_payload = reach_tx.payload;
  assign tx_link = reach_tx.link;

  for (genvar l = 0; l < SIZE_SMALL.links; l++) begin : g_up
    assign ltx[l].up = links_up[l];
  end

  assign peer.seen_valid = seen_valid;
  assign peer.seen_source = seen_source;
  assign peer.seen_epoch = seen_epoch;
  assign peer_generation = peer.generation;
  assign peer_epoch = peer.epoch;

  // Show the rows as per-destination link masks
  logic [SIZE_SMALL.links-1:0][255:0] link_rows;

  for (genvar l = 0; l < SIZE_SMALL.links; l++) begin : g_route
    assign link_rows[l] = route[l].dests;
  end

  always_comb begin
    link_mask = '0;
    for (int l = 0; l < SIZE_SMALL.links; l++) begin
      for (int d = 0; d < 256; d++) link_mask[d*MAX_LINKS+l] = link_rows[l][d];
    end
  end
  assign reachable = reach.reachable;

  assign regs.req = reg_req;
  assign regs.write = 1'b0;
  assign regs.addr = reg_addr;
  assign regs.wdata = '0;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  afa_reach #(
      .SZ(SIZE_SMALL)
  ) u_reach (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .reach_rx(reach_rx.sink),
      .reach_tx(reach_tx.source),
      .links   (ltx),
      .peer    (peer.keeper),
      .reach   (reach.keeper),
      .route   (route),
      .regs    (regs.unit),
      .events  (events)
  );

endmodule
