// Aedicule-FA fabric adapter

module afa_top
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // Packet ingress
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic [    CELL_W-1:0] s_axis_tdata,
    input  logic [CELL_BYTES-1:0] s_axis_tkeep,
    input  logic                  s_axis_tlast,
    input  logic [          31:0] s_axis_tuser,

    // Packet egress
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic [    CELL_W-1:0] m_axis_tdata,
    output logic [CELL_BYTES-1:0] m_axis_tkeep,
    output logic                  m_axis_tlast,
    output logic [          31:0] m_axis_tuser,

    // Fabric links
    output logic [SZ.links-1:0][WORD_W-1:0] link_tx_data,
    output logic [SZ.links-1:0]             link_tx_ctrl,
    input  logic [SZ.links-1:0][WORD_W-1:0] link_rx_data,
    input  logic [SZ.links-1:0]             link_rx_ctrl,
    input  logic [SZ.links-1:0]             link_rx_valid,
    input  logic [SZ.links-1:0]             link_pcs_ok,

    // Configuration and status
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

  // Shared state
  afa_cfg_t    cfg;
  afa_inject_t inject;

  // Unit boundaries
  afa_enq_if enq ();
  afa_adm_if adm ();
  afa_qevt_if qevt ();
  afa_head_if head ();
  afa_deq_if deq ();
  afa_icell_if icell ();
  afa_pick_if pick ();
  afa_cevt_if cevt ();
  afa_group_if group ();
  afa_ctl_if status_tx ();
  afa_ctl_if credit_tx ();
  afa_ctl_if reach_tx ();
  afa_ctl_if status_rx ();
  afa_ctl_if credit_rx ();
  afa_ctl_if reach_rx ();
  afa_ltx_if ltx[SZ.links] ();
  afa_txcell_if txcell ();
  afa_lrx_if lrx[SZ.links] ();
  afa_rxcell_if rx_data ();
  afa_rxcell_if loopback ();
  afa_peer_if peer ();
  afa_reach_if reach ();
  afa_route_if route[SZ.links] ();
  afa_aged_if aged ();
  afa_rdesc_if rdesc ();
  afa_rel_if rel ();
  afa_police_if police ();

  // Register windows
  afa_reg_if regs_pkt_in ();
  afa_reg_if regs_ibuf ();
  afa_reg_if regs_req ();
  afa_reg_if regs_isched ();
  afa_reg_if regs_spray ();
  afa_reg_if regs_link ();
  afa_reg_if regs_reach ();
  afa_reg_if regs_reorder ();
  afa_reg_if regs_ebuf ();
  afa_reg_if regs_esched ();

  // Interrupt sources
  logic [ EVENT_W-1:0]                 events_pkt_in;
  logic [ EVENT_W-1:0]                 events_ibuf;
  logic [ EVENT_W-1:0]                 events_req;
  logic [ EVENT_W-1:0]                 events_isched;
  logic [ EVENT_W-1:0]                 events_spray;
  logic [ EVENT_W-1:0]                 events_link;
  logic [ EVENT_W-1:0]                 events_reach;
  logic [ EVENT_W-1:0]                 events_reorder;
  logic [ EVENT_W-1:0]                 events_ebuf;
  logic [ EVENT_W-1:0]                 events_esched;

  logic [SZ.links-1:0]                 link_events;
  logic [SZ.links-1:0][REG_DATA_W-1:0] link_rx_cells;
  logic [SZ.links-1:0][REG_DATA_W-1:0] link_tx_cells;
  logic [SZ.links-1:0][REG_DATA_W-1:0] link_crc_errors;
  logic [SZ.links-1:0][REG_DATA_W-1:0] link_down_count;
  logic                                reorder_hold;
  logic [        31:0]                 port_full;

  // Packet ingress
  afa_pkt_in #(
      .SZ(SZ)
  ) u_pkt_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .aged         (aged.admission),
      .adm          (adm.requester),
      .enq          (enq.source),
      .regs         (regs_pkt_in.unit),
      .events       (events_pkt_in)
  );

  // Ingress buffer
  afa_ibuf #(
      .SZ(SZ)
  ) u_ibuf (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .inject(inject),
      .enq   (enq.sink),
      .adm   (adm.responder),
      .qevt  (qevt.source),
      .head  (head.source),
      .deq   (deq.sink),
      .icell (icell.source),
      .regs  (regs_ibuf.unit),
      .events(events_ibuf)
  );

  // Status requests
  afa_req #(
      .SZ(SZ)
  ) u_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .qevt     (qevt.sink),
      .cevt     (cevt.sink),
      .group    (group.keeper),
      .reach    (reach.user),
      .status_tx(status_tx.source),
      .regs     (regs_req.unit),
      .events   (events_req)
  );

  // Ingress scheduler
  afa_isched #(
      .SZ(SZ)
  ) u_isched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .qevt     (qevt.sink),
      .head     (head.sink),
      .deq      (deq.source),
      .pick     (pick.scheduler),
      .credit_rx(credit_rx.sink),
      .cevt     (cevt.source),
      .group    (group.user),
      .reach    (reach.user),
      .aged     (aged.scheduler),
      .regs     (regs_isched.unit),
      .events   (events_isched)
  );

  // Link choice and cell build
  afa_spray #(
      .SZ(SZ)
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
      .regs     (regs_spray.unit),
      .events   (events_spray)
  );

  // Fabric links
  for (genvar index = 0; index < MAX_LINKS; index++) begin : g_link
    if (index < SZ.links) begin : g_used
      afa_link #(
          .SZ        (SZ),
          .LINK_INDEX(index)
      ) u_link (
          .clk              (clk),
          .rst_n            (rst_n),
          .cfg              (cfg),
          .tx_word          (link_tx_data[index]),
          .tx_ctrl          (link_tx_ctrl[index]),
          .rx_word          (link_rx_data[index]),
          .rx_ctrl          (link_rx_ctrl[index]),
          .rx_valid         (link_rx_valid[index]),
          .pcs_ok           (link_pcs_ok[index]),
          .cell_data_valid  (ltx[index].data_valid),
          .cell_data_header (txcell.data_header),
          .cell_data_payload(txcell.data_payload),
          .cell_ctrl_valid  (ltx[index].ctrl_valid),
          .cell_ctrl_header (txcell.ctrl_header),
          .cell_ctrl_payload(txcell.ctrl_payload),
          .slot_release     (ltx[index].slot_release),
          .up               (ltx[index].up),
          .ctrl_ready       (ltx[index].ctrl_ready),
          .rx_cell_valid    (lrx[index].valid),
          .rx_cell_ready    (lrx[index].ready),
          .rx_cell_header   (lrx[index].header),
          .rx_cell_payload  (lrx[index].payload),
          .rx_ctrl_valid    (lrx[index].ctrl_valid),
          .rx_ctrl_ready    (lrx[index].ctrl_ready),
          .rx_ctrl_header   (lrx[index].ctrl_header),
          .rx_ctrl_payload  (lrx[index].ctrl_payload),
          .hold             (lrx[index].hold),
          .rx_cells         (link_rx_cells[index]),
          .tx_cells         (link_tx_cells[index]),
          .crc_errors       (link_crc_errors[index]),
          .down_count       (link_down_count[index]),
          .link_event       (link_events[index])
      );
    end
  end

  // Receive arbiter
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
      .link_tx_cells  (link_tx_cells),
      .link_crc_errors(link_crc_errors),
      .link_down_count(link_down_count),
      .link_events    (link_events),
      .regs           (regs_link.unit),
      .events         (events_link)
  );

  // Reachability and peers
  afa_reach #(
      .SZ(SZ)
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
      .regs    (regs_reach.unit),
      .events  (events_reach)
  );

  // Reordering
  afa_reorder #(
      .SZ(SZ)
  ) u_reorder (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .rdesc (rdesc.sink),
      .rel   (rel.source),
      .peer  (peer.user),
      .hold  (reorder_hold),
      .regs  (regs_reorder.unit),
      .events(events_reorder)
  );

  // Egress buffer
  afa_ebuf #(
      .SZ(SZ)
  ) u_ebuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .inject       (inject),
      .rx_data      (rx_data.sink),
      .rdesc        (rdesc.source),
      .rel          (rel.sink),
      .police       (police.sink),
      .port_full    (port_full),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .regs         (regs_ebuf.unit),
      .events       (events_ebuf)
  );

  // Egress credit scheduler
  afa_esched #(
      .SZ(SZ)
  ) u_esched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .status_rx(status_rx.sink),
      .credit_tx(credit_tx.source),
      .port_full(port_full),
      .out_beat (m_axis_tvalid && m_axis_tready),
      .out_last (m_axis_tlast),
      .out_keep (m_axis_tkeep),
      .out_user (afa_m_tuser_t'(m_axis_tuser)),
      .peer     (peer.user),
      .reach    (reach.user),
      .police   (police.source),
      .regs     (regs_esched.unit),
      .events   (events_esched)
  );

  // Registers, bridge and interrupts
  afa_csr #(
      .SZ(SZ)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .pclk          (pclk),
      .presetn       (presetn),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg),
      .inject        (inject),
      .regs_pkt_in   (regs_pkt_in.host),
      .regs_ibuf     (regs_ibuf.host),
      .regs_req      (regs_req.host),
      .regs_isched   (regs_isched.host),
      .regs_spray    (regs_spray.host),
      .regs_link     (regs_link.host),
      .regs_reach    (regs_reach.host),
      .regs_reorder  (regs_reorder.host),
      .regs_ebuf     (regs_ebuf.host),
      .regs_esched   (regs_esched.host),
      .events_pkt_in (events_pkt_in),
      .events_ibuf   (events_ibuf),
      .events_req    (events_req),
      .events_isched (events_isched),
      .events_spray  (events_spray),
      .events_link   (events_link),
      .events_reach  (events_reach),
      .events_reorder(events_reorder),
      .events_ebuf   (events_ebuf),
      .events_esched (events_esched)
  );

endmodule
