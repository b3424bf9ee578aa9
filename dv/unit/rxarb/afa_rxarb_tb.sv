// Receive arbiter testbench wrapper

module afa_rxarb_tb
  import afa_pkg::*;
#(
    parameter bit LAYOUT_SIZE = 1'b0,
    localparam afa_size_t SZ = LAYOUT_SIZE ? SIZE_LAYOUT : SIZE_SMALL,
    localparam int unsigned LINKS = SZ.links
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            running,
    input  logic [           ADAPTER_W-1:0]                 adapter_id,
    input  logic [               LINKS-1:0]                 link_valid,
    output logic [               LINKS-1:0]                 link_ready,
    input  logic [        LINKS*WORD_W-1:0]                 link_header,
    input  logic [        LINKS*CELL_W-1:0]                 link_payload,
    input  logic [               LINKS-1:0]                 link_ctrl_valid,
    output logic [               LINKS-1:0]                 link_ctrl_ready,
    input  logic [        LINKS*WORD_W-1:0]                 link_ctrl_header,
    input  logic [LINKS*CTRL_PAYLOAD_W-1:0]                 link_ctrl_payload,
    output logic                                            hold,
    input  logic                                            loop_valid,
    output logic                                            loop_ready,
    input  logic [              WORD_W-1:0]                 loop_header,
    input  logic [              CELL_W-1:0]                 loop_payload,
    output logic                                            data_valid,
    input  logic                                            data_ready,
    output logic [              WORD_W-1:0]                 data_header,
    output logic [              CELL_W-1:0]                 data_payload,
    output logic [                     2:0]                 ctrl_valid,
    input  logic [                     2:0]                 ctrl_ready,
    output logic [            3*WORD_W-1:0]                 ctrl_header,
    output logic [    3*CTRL_PAYLOAD_W-1:0]                 ctrl_payload,
    output logic [            3*LINK_W-1:0]                 ctrl_link,
    output logic                                            seen_valid,
    output logic [           ADAPTER_W-1:0]                 seen_source,
    output logic                                            seen_epoch,
    input  logic                                            reorder_hold,
    input  logic [               LINKS-1:0][REG_DATA_W-1:0] link_rx_cells,
    input  logic [               LINKS-1:0]                 link_events,
    input  logic                                            reg_req,
    input  logic [          REG_ADDR_W-1:0]                 reg_addr,
    output logic                                            reg_ack,
    output logic [          REG_DATA_W-1:0]                 reg_rdata,
    output logic [             EVENT_W-1:0]                 events
);

  afa_cfg_t cfg;
  logic [LINKS-1:0] lane_hold;
  afa_lrx_if lrx[LINKS] ();
  afa_rxcell_if loopback ();
  afa_rxcell_if rx_data ();
  afa_ctl_if status_rx ();
  afa_ctl_if credit_rx ();
  afa_ctl_if reach_rx ();
  afa_peer_if peer ();
  afa_reg_if regs ();

  always_comb begin
    cfg            = '0;
    cfg.running    = running;
    cfg.adapter_id = adapter_id;
  end

  // Drive each link lane from its slice of the flat vectors
  for (genvar l = 0; l < LINKS; l++) begin : g_lane
    assign lrx[l].valid        = link_valid[l];
    assign lrx[l].header       = link_header[l*WORD_W+:WORD_W];
    assign lrx[l].payload      = link_payload[l*CELL_W+:CELL_W];
    assign lrx[l].ctrl_valid   = link_ctrl_valid[l];
    assign lrx[l].ctrl_header  = link_ctrl_header[l*WORD_W+:WORD_W];
    assign lrx[l].ctrl_payload = link_ctrl_payload[l*CTRL_PAYLOAD_W+:CTRL_PAYLOAD_W];
    assign link_ready[l]       = lrx[l].ready;
    assign link_ctrl_ready[l]  = lrx[l].ctrl_ready;
    assign lane_hold[l]        = lrx[l].hold;
  end
  assign hold             = &lane_hold;

  assign loopback.valid   = loop_valid;
  assign loopback.header  = loop_header;
  assign loopback.payload = loop_payload;
  assign loop_ready       = loopback.ready;

  assign data_valid       = rx_data.valid;
  assign rx_data.ready    = data_ready;
  assign data_header      = rx_data.header;
  assign data_payload     = rx_data.payload;

  // Control outputs in the order status, credit, reach
  assign ctrl_valid       = {reach_rx.valid, credit_rx.valid, status_rx.valid};
  assign status_rx.ready  = ctrl_ready[0];
  assign credit_rx.ready  = ctrl_ready[1];
  assign reach_rx.ready   = ctrl_ready[2];
  assign ctrl_header      = {reach_rx.header, credit_rx.header, status_rx.header};
  assign ctrl_payload     = {reach_rx.payload, credit_rx.payload, status_rx.payload};
  assign ctrl_link        = {reach_rx.link, credit_rx.link, status_rx.link};

  assign seen_valid       = peer.seen_valid;
  assign seen_source      = peer.seen_source;
  assign seen_epoch       = peer.seen_epoch;

  assign regs.req         = reg_req;
  assign regs.write       = 1'b0;
  assign regs.addr        = reg_addr;
  assign regs.wdata       = '0;
  assign reg_ack          = regs.ack;
  assign reg_rdata        = regs.rdata;

  afa_rxarb #(
      .SZ(SZ)
  ) u_rxarb (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .lrx            (lrx.arbiter),
      .loopback       (loopback.sink),
      .rx_data        (rx_data.source),
      .status_rx      (status_rx.source),
      .credit_rx      (credit_rx.source),
      .reach_rx       (reach_rx.source),
      .peer           (peer.observer),
      .reorder_hold   (reorder_hold),
      .link_rx_cells  (link_rx_cells),
      .link_tx_cells  ('0),
      .link_crc_errors('0),
      .link_down_count('0),
      .link_events    (link_events),
      .regs           (regs.unit),
      .events         (events)
  );

endmodule
