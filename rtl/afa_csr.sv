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

  localparam int unsigned UNIT_WINDOWS = 10;

  // Bridge between the clock domains
  logic                                    bridge_req;
  logic [  APB_ADDR_W-1:2]                 bridge_addr;
  logic                                    bridge_write;
  logic [  REG_DATA_W-1:0]                 bridge_wdata;
  logic [             3:0]                 bridge_strb;
  logic                                    bridge_ack;
  logic [  REG_DATA_W-1:0]                 bridge_rdata;
  logic                                    bridge_error;
  logic [   SESSION_W-1:0]                 session;

  // Unit windows, index = window - 1
  logic [UNIT_WINDOWS-1:0]                 unit_req;
  logic                                    unit_write;
  logic [  REG_ADDR_W-1:0]                 unit_addr;
  logic [  REG_DATA_W-1:0]                 unit_wdata;
  logic [UNIT_WINDOWS-1:0]                 unit_ack;
  logic [UNIT_WINDOWS-1:0][REG_DATA_W-1:0] unit_rdata;
  logic [UNIT_WINDOWS-1:0][   EVENT_W-1:0] unit_events;

  afa_csr_apb u_apb (
      .pclk        (pclk),
      .presetn     (presetn),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .bridge_req  (bridge_req),
      .bridge_addr (bridge_addr),
      .bridge_write(bridge_write),
      .bridge_wdata(bridge_wdata),
      .bridge_strb (bridge_strb),
      .bridge_ack  (bridge_ack),
      .bridge_rdata(bridge_rdata),
      .bridge_error(bridge_error),
      .core_rst_n  (rst_n),
      .core_running(cfg.running),
      .core_session(cfg.session),
      .session     (session)
  );

  afa_csr_core #(
      .SZ(SZ)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .bridge_req  (bridge_req),
      .bridge_addr (bridge_addr),
      .bridge_write(bridge_write),
      .bridge_wdata(bridge_wdata),
      .bridge_strb (bridge_strb),
      .bridge_ack  (bridge_ack),
      .bridge_rdata(bridge_rdata),
      .bridge_error(bridge_error),
      .session     (session),
      .unit_req    (unit_req),
      .unit_write  (unit_write),
      .unit_addr   (unit_addr),
      .unit_wdata  (unit_wdata),
      .unit_ack    (unit_ack),
      .unit_rdata  (unit_rdata),
      .unit_events (unit_events),
      .irq         (irq),
      .cfg         (cfg),
      .inject      (inject)
  );

  assign unit_events = {
    events_esched,
    events_ebuf,
    events_reorder,
    events_reach,
    events_link,
    events_spray,
    events_isched,
    events_req,
    events_ibuf,
    events_pkt_in
  };

  // Connect the unit windows
  assign regs_pkt_in.req = unit_req[WIN_PKT_IN-1];
  assign regs_pkt_in.write = unit_write;
  assign regs_pkt_in.addr = unit_addr;
  assign regs_pkt_in.wdata = unit_wdata;
  assign unit_ack[WIN_PKT_IN-1] = regs_pkt_in.ack;
  assign unit_rdata[WIN_PKT_IN-1] = regs_pkt_in.rdata;

  assign regs_ibuf.req = unit_req[WIN_IBUF-1];
  assign regs_ibuf.write = unit_write;
  assign regs_ibuf.addr = unit_addr;
  assign regs_ibuf.wdata = unit_wdata;
  assign unit_ack[WIN_IBUF-1] = regs_ibuf.ack;
  assign unit_rdata[WIN_IBUF-1] = regs_ibuf.rdata;

  assign regs_req.req = unit_req[WIN_REQ-1];
  assign regs_req.write = unit_write;
  assign regs_req.addr = unit_addr;
  assign regs_req.wdata = unit_wdata;
  assign unit_ack[WIN_REQ-1] = regs_req.ack;
  assign unit_rdata[WIN_REQ-1] = regs_req.rdata;

  assign regs_isched.req = unit_req[WIN_ISCHED-1];
  assign regs_isched.write = unit_write;
  assign regs_isched.addr = unit_addr;
  assign regs_isched.wdata = unit_wdata;
  assign unit_ack[WIN_ISCHED-1] = regs_isched.ack;
  assign unit_rdata[WIN_ISCHED-1] = regs_isched.rdata;

  assign regs_spray.req = unit_req[WIN_SPRAY-1];
  assign regs_spray.write = unit_write;
  assign regs_spray.addr = unit_addr;
  assign regs_spray.wdata = unit_wdata;
  assign unit_ack[WIN_SPRAY-1] = regs_spray.ack;
  assign unit_rdata[WIN_SPRAY-1] = regs_spray.rdata;

  assign regs_link.req = unit_req[WIN_LINK-1];
  assign regs_link.write = unit_write;
  assign regs_link.addr = unit_addr;
  assign regs_link.wdata = unit_wdata;
  assign unit_ack[WIN_LINK-1] = regs_link.ack;
  assign unit_rdata[WIN_LINK-1] = regs_link.rdata;

  assign regs_reach.req = unit_req[WIN_REACH-1];
  assign regs_reach.write = unit_write;
  assign regs_reach.addr = unit_addr;
  assign regs_reach.wdata = unit_wdata;
  assign unit_ack[WIN_REACH-1] = regs_reach.ack;
  assign unit_rdata[WIN_REACH-1] = regs_reach.rdata;

  assign regs_reorder.req = unit_req[WIN_REORDER-1];
  assign regs_reorder.write = unit_write;
  assign regs_reorder.addr = unit_addr;
  assign regs_reorder.wdata = unit_wdata;
  assign unit_ack[WIN_REORDER-1] = regs_reorder.ack;
  assign unit_rdata[WIN_REORDER-1] = regs_reorder.rdata;

  assign regs_ebuf.req = unit_req[WIN_EBUF-1];
  assign regs_ebuf.write = unit_write;
  assign regs_ebuf.addr = unit_addr;
  assign regs_ebuf.wdata = unit_wdata;
  assign unit_ack[WIN_EBUF-1] = regs_ebuf.ack;
  assign unit_rdata[WIN_EBUF-1] = regs_ebuf.rdata;

  assign regs_esched.req = unit_req[WIN_ESCHED-1];
  assign regs_esched.write = unit_write;
  assign regs_esched.addr = unit_addr;
  assign regs_esched.wdata = unit_wdata;
  assign unit_ack[WIN_ESCHED-1] = regs_esched.ack;
  assign unit_rdata[WIN_ESCHED-1] = regs_esched.rdata;

endmodule
