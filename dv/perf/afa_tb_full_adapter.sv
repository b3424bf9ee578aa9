// Full-size adapter with its testbench link adapter, packet source and sink

module afa_tb_full_adapter
  import afa_pkg::*;
  import afa_tb_pattern_pkg::*;
#(
    parameter int unsigned LINKS  = SIZE_FULL.links,
    parameter int unsigned STAGES = 6,
    parameter int unsigned SLOTS  = 4,
    parameter int unsigned SLOT_W = 1 + LINK_W + 5 + WORD_W + CELL_W,
    parameter int unsigned PROBES = 23
) (
    input logic clk,
    input logic pclk,
    input logic rst_n,
    input logic presetn,

    // Packets
    input  logic [   SLOTS-1:0][DESC_W-1:0] desc,
    output logic [         7:0]             desc_level,
    input  logic                            m_axis_tready,
    output logic [RECORD_W-1:0]             record,
    output logic [        63:0]             bytes_accepted,
    output logic [        31:0]             packets_accepted,
    output logic [        63:0]             bytes_delivered,
    output logic [        31:0]             packets_delivered,

    // Cells
    input  logic [ LINKS-1:0]             link_up,
    input  logic [ LINKS-1:0]             fabric_xoff,
    input  logic [ LINKS-1:0]             line_silent,
    input  logic [ LINKS-1:0]             line_idle,
    input  logic [ LINKS-1:0]             cut_allowed,
    output logic [ LINKS-1:0]             tx_start,
    output logic [ LINKS-1:0][       7:0] rx_ends,
    output logic [ LINKS-1:0]             line_pcs_ok,
    output logic [ SLOTS-1:0][SLOT_W-1:0] cell_out,
    input  logic [ SLOTS-1:0][SLOT_W-1:0] cell_in,
    output logic [      63:0]             summary,
    output logic [       7:0]             errors,
    output logic [      31:0]             error_info,
    output logic [PROBES-1:0][      31:0] rx_probe,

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
    output logic                  irq,

    // Receive stage counters
    output logic [STAGES-1:0][31:0] stage_probe
);

  logic                              s_tvalid;
  logic                              s_tready;
  logic [    CELL_W-1:0]             s_tdata;
  logic [CELL_BYTES-1:0]             s_tkeep;
  logic                              s_tlast;
  logic [          31:0]             s_tuser;
  logic                              m_tvalid;
  logic [    CELL_W-1:0]             m_tdata;
  logic [CELL_BYTES-1:0]             m_tkeep;
  logic                              m_tlast;
  logic [          31:0]             m_tuser;
  logic [     LINKS-1:0][WORD_W-1:0] tx_data;
  logic [     LINKS-1:0]             tx_ctrl;
  logic [     LINKS-1:0][WORD_W-1:0] rx_data;
  logic [     LINKS-1:0]             rx_ctrl;
  logic [     LINKS-1:0]             rx_valid;
  logic [     LINKS-1:0]             pcs_ok;
  logic [     LINKS-1:0]             rx_ready;
  logic [     LINKS-1:0]             adapter_xoff;
  logic [     SLOTS-1:0]             out_valid;

  afa_top #(
      .SZ(SIZE_FULL)
  ) u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tdata (s_tdata),
      .s_axis_tkeep (s_tkeep),
      .s_axis_tlast (s_tlast),
      .s_axis_tuser (s_tuser),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tkeep (m_tkeep),
      .m_axis_tlast (m_tlast),
      .m_axis_tuser (m_tuser),
      .link_tx_data (tx_data),
      .link_tx_ctrl (tx_ctrl),
      .link_rx_data (rx_data),
      .link_rx_ctrl (rx_ctrl),
      .link_rx_valid(rx_valid),
      .link_pcs_ok  (pcs_ok),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  afa_tb_packet_source #(
      .SLOTS(SLOTS)
  ) u_source (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc            (desc),
      .desc_level      (desc_level),
      .tvalid          (s_tvalid),
      .tready          (s_tready),
      .tdata           (s_tdata),
      .tkeep           (s_tkeep),
      .tlast           (s_tlast),
      .tuser           (s_tuser),
      .bytes_accepted  (bytes_accepted),
      .packets_accepted(packets_accepted)
  );

  afa_tb_packet_sink u_sink (
      .clk              (clk),
      .rst_n            (rst_n),
      .tvalid           (m_tvalid),
      .tready           (m_axis_tready),
      .tdata            (m_tdata),
      .tkeep            (m_tkeep),
      .tlast            (m_tlast),
      .tuser            (m_tuser),
      .record           (record),
      .bytes_delivered  (bytes_delivered),
      .packets_delivered(packets_delivered)
  );

  afa_tb_cell_link #(
      .LINKS(LINKS),
      .SLOTS(SLOTS)
  ) u_link (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_data     (tx_data),
      .tx_ctrl     (tx_ctrl),
      .rx_data     (rx_data),
      .rx_ctrl     (rx_ctrl),
      .rx_valid    (rx_valid),
      .pcs_ok      (pcs_ok),
      .link_up     (link_up),
      .fabric_xoff (fabric_xoff),
      .line_silent (line_silent),
      .line_idle   (line_idle),
      .cut_allowed (cut_allowed),
      .cell_out    (cell_out),
      .cell_in     (cell_in),
      .rx_ready    (rx_ready),
      .adapter_xoff(adapter_xoff),
      .tx_start    (tx_start),
      .rx_ends     (rx_ends),
      .errors      (errors),
      .error_info  (error_info)
  );

  // Summarize what the testbench polls every cycle
  always_comb begin
    for (int s = 0; s < SLOTS; s++) out_valid[s] = cell_out[s][0];
  end

  assign line_pcs_ok = pcs_ok;

  assign summary = {8'd0, errors != '0, record[0], 2'(0), out_valid, adapter_xoff, rx_ready};

  // Count where the receive arbiter waits
  logic [LINKS:0] held;
  logic [LINKS:0] control_taken;
  logic [LINKS-1:0] control_waiting;
  logic [5:0] control_presented;

  assign held = u_top.u_rxarb.source_valid & ~u_top.u_rxarb.source_ready;
  assign control_taken = u_top.u_rxarb.ctrl_source_valid & u_top.u_rxarb.ctrl_source_ready;
  assign control_presented = 6'($countones(u_top.u_rxarb.ctrl_source_valid));

  // Find links whose assembly holds a whole control cell behind a waiting one
  for (genvar link = 0; link < LINKS; link++) begin : g_waiting
    assign control_waiting[link] = u_top.g_link[link].g_used.u_link.u_asm.cell_full
        && u_top.g_link[link].g_used.u_link.u_asm.cell_is_ctrl;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_probe <= '0;
    end else begin
      rx_probe[0] <= rx_probe[0] + 32'(u_top.u_rxarb.data_grant != '0);
      rx_probe[1] <= rx_probe[1] + 32'(u_top.rx_data.valid && !u_top.rx_data.ready);
      rx_probe[2] <= rx_probe[2] + 32'(u_top.status_rx.valid && !u_top.status_rx.ready);
      rx_probe[3] <= rx_probe[3] + 32'(u_top.credit_rx.valid && !u_top.credit_rx.ready);
      rx_probe[4] <= rx_probe[4] + 32'($countones(held & u_top.u_rxarb.is_data));
      rx_probe[5] <= rx_probe[5] + 32'(control_presented);
      rx_probe[6] <= rx_probe[6] + 32'($countones(control_taken));
      rx_probe[7] <= rx_probe[7] + 32'($countones(u_top.u_rxarb.source_valid) + control_presented);
      rx_probe[8] <= rx_probe[8] + 32'(u_top.u_rxarb.data_request != '0 && u_top.u_rxarb.data_grant == '0);
      rx_probe[9] <= rx_probe[9] + 32'($countones(control_waiting));
      if (32'(control_presented) > rx_probe[10]) rx_probe[10] <= 32'(control_presented);
      if (32'($countones(control_waiting)) > rx_probe[11])
        rx_probe[11] <= 32'($countones(control_waiting));
      rx_probe[12] <= u_top.u_rxarb.status_drops + u_top.u_rxarb.credit_drops + u_top.u_rxarb.reach_drops;
      rx_probe[13] <= 32'(u_top.u_rxarb.status_peak);
      rx_probe[14] <= 32'(u_top.u_rxarb.credit_peak);
      rx_probe[15] <= 32'(u_top.u_rxarb.reach_peak);
      rx_probe[16] <= u_top.u_rxarb.status_drops;
      rx_probe[17] <= u_top.u_rxarb.credit_drops;
      rx_probe[19] <= rx_probe[19] + 32'(1);
      if (u_top.u_rxarb.credit_dropped != '0 && rx_probe[17] == '0) rx_probe[18] <= rx_probe[19];
      if (u_top.u_rxarb.status_dropped != '0 && rx_probe[16] == '0) rx_probe[20] <= rx_probe[19];
      if (u_top.u_rxarb.status_dropped != '0) rx_probe[21] <= rx_probe[19];
      if (u_top.u_rxarb.credit_dropped != '0) rx_probe[22] <= rx_probe[19];
    end
  end

  // Count the stalls of each receive stage behind the arbiter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_probe <= '0;
    end else begin
      stage_probe[0] <= stage_probe[0] + 32'(u_top.rdesc.valid && u_top.rdesc.ready);
      stage_probe[1] <= stage_probe[1] + 32'(u_top.rdesc.valid && !u_top.rdesc.ready);
      stage_probe[2] <= stage_probe[2] + 32'(u_top.rel.valid && !u_top.rel.ready);
      stage_probe[3] <= stage_probe[3] + 32'(u_top.reorder_hold);
      stage_probe[4] <= stage_probe[4] + 32'(u_top.m_axis_tvalid && !u_top.m_axis_tready);
      stage_probe[5] <= stage_probe[5] + 32'(u_top.u_rxarb.data_request == '0);
    end
  end

endmodule
