// Spray testbench wrapper

module afa_spray_tb
  import afa_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [             ADAPTER_W-1:0] adapter_id,
    input  logic                              mesh_mode,
    input  logic [             MAX_LINKS-1:0] active_links,
    input  logic [             SESSION_W-1:0] session,
    input  logic                              pick_valid,
    input  logic                              pick_mcast,
    input  logic [             ADAPTER_W-1:0] pick_dest,
    input  logic [                LINK_W-1:0] pick_mc_link,
    output logic [                LINK_W-1:0] pick_link,
    output logic [                     255:0] dest_ok,
    output logic [             MAX_LINKS-1:0] link_ok,
    output logic [             64*LINK_W-1:0] mc_bucket_link,
    input  logic                              icell_valid,
    input  logic [                CELL_W-1:0] icell_data,
    input  logic [$bits(afa_cell_meta_t)-1:0] icell_meta,
    input  logic [                LINK_W-1:0] icell_link,
    input  logic                              status_valid,
    output logic                              status_ready,
    input  logic [                WORD_W-1:0] status_header,
    input  logic [        CTRL_PAYLOAD_W-1:0] status_payload,
    output logic [             MAX_LINKS-1:0] data_valid,
    output logic [                WORD_W-1:0] data_header,
    output logic [                CELL_W-1:0] data_payload,
    output logic [             MAX_LINKS-1:0] ctrl_valid,
    output logic [                WORD_W-1:0] ctrl_header,
    input  logic [             MAX_LINKS-1:0] slot_release,
    input  logic [             MAX_LINKS-1:0] link_up,
    input  logic [             MAX_LINKS-1:0] ctrl_ready,
    input  logic [         256*MAX_LINKS-1:0] link_mask,
    output logic                              loop_valid,
    input  logic                              loop_ready,
    output logic [                WORD_W-1:0] loop_header,
    output logic [                CELL_W-1:0] loop_payload,
    input  logic                              reg_req,
    input  logic                              reg_write,
    input  logic [            REG_ADDR_W-1:0] reg_addr,
    input  logic [            REG_DATA_W-1:0] reg_wdata,
    output logic                              reg_ack,
    output logic [            REG_DATA_W-1:0] reg_rdata,
    output logic [               EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  logic [SIZE_SMALL.links-1:0] lane_data_valid;
  logic [SIZE_SMALL.links-1:0] lane_ctrl_valid;
  afa_pick_if pick ();
  afa_icell_if icell ();
  afa_ctl_if status_tx ();
  afa_ctl_if credit_tx ();
  afa_ctl_if reach_tx ();
  afa_ltx_if ltx[SIZE_SMALL.links] ();
  afa_txcell_if txcell ();
  afa_route_if route[SIZE_SMALL.links] ();
  afa_rxcell_if loopback ();
  afa_reg_if regs ();

  always_comb begin
    cfg              = '0;
    cfg.adapter_id   = adapter_id;
    cfg.mesh_mode    = mesh_mode;
    cfg.active_links = active_links;
    cfg.session      = session;
    cfg.running      = 1'b1;
  end

  // Pick and data lane
  assign pick.valid        = pick_valid;
  assign pick.mcast        = pick_mcast;
  assign pick.dest         = pick_dest;
  assign pick.mc_link      = pick_mc_link;
  assign pick_link         = pick.link;
  assign dest_ok           = pick.dest_ok;
  assign link_ok           = pick.link_ok;
  assign mc_bucket_link    = pick.mc_bucket_link;
  assign icell.valid       = icell_valid;
  assign icell.data        = icell_data;
  assign icell.meta        = afa_cell_meta_t'(icell_meta);
  assign icell.link        = icell_link;

  // Control sources, credit and reachability idle
  assign status_tx.valid   = status_valid;
  assign status_tx.header  = afa_header_t'(status_header);
  assign status_tx.payload = status_payload;
  assign status_tx.link    = '0;
  assign status_ready      = status_tx.ready;
  assign credit_tx.valid   = 1'b0;
  assign credit_tx.header  = '0;
  assign credit_tx.payload = '0;
  assign credit_tx.link    = '0;
  assign reach_tx.valid    = 1'b0;
  assign reach_tx.header   = '0;
  assign reach_tx.payload  = '0;
  assign reach_tx.link     = '0;

  // Links
  assign data_header       = txcell.data_header;
  assign data_payload      = txcell.data_payload;
  assign ctrl_header       = txcell.ctrl_header;

  always_comb begin
    data_valid = '0;
    ctrl_valid = '0;
    for (int l = 0; l < SIZE_SMALL.links; l++) begin
      data_valid[l] = lane_data_valid[l];
      ctrl_valid[l] = lane_ctrl_valid[l];
    end
  end

  for (genvar l = 0; l < SIZE_SMALL.links; l++) begin : g_lane
    assign lane_data_valid[l]  = ltx[l].data_valid;
    assign lane_ctrl_valid[l]  = ltx[l].ctrl_valid;
    assign ltx[l].slot_release = slot_release[l];
    assign ltx[l].up           = link_up[l];
    assign ltx[l].ctrl_ready   = ctrl_ready[l];
  end

  // Rows of the present links from the per-destination masks
  logic [SIZE_SMALL.links-1:0][255:0] link_rows;

  always_comb begin
    for (int l = 0; l < SIZE_SMALL.links; l++) begin
      for (int d = 0; d < 256; d++) link_rows[l][d] = link_mask[d*MAX_LINKS+l];
    end
  end

  for (genvar l = 0; l < SIZE_SMALL.links; l++) begin : g_route
    assign route[l].dests = link_rows[l];
  end

  assign loop_valid     = loopback.valid;
  assign loopback.ready = loop_ready;
  assign loop_header    = loopback.header;
  assign loop_payload   = loopback.payload;

  assign regs.req       = reg_req;
  assign regs.write     = reg_write;
  assign regs.addr      = reg_addr;
  assign regs.wdata     = reg_wdata;
  assign reg_ack        = regs.ack;
  assign reg_rdata      = regs.rdata;

  afa_spray #(
      .SZ(SIZE_SMALL)
  ) u_spray (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .pick     (pick.spray),
      .icell    (icell.sink),
      .status_tx(status_tx.sink),
      .credit_tx(credit_tx.sink),
      .reach_tx (reach_tx.sink),
      .ltx      (ltx),
      .txcell   (txcell.source),
      .route    (route),
      .loopback (loopback.source),
      .regs     (regs.unit),
      .events   (events)
  );

endmodule
