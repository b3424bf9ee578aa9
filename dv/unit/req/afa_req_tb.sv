// afa_req unit testbench wrapper

module afa_req_tb
  import afa_pkg::*;
#(
    parameter bit LAYOUT_SIZE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic [ADAPTER_W-1:0] adapter_id,
    input logic [SESSION_W-1:0] session,
    input logic [15:0] refresh_cycles,
    input logic [7:0] idle_forfeit,

    input logic               qevt_valid,
    input logic               qevt_mcast,
    input logic [  VOQ_W-1:0] qevt_voq,
    input logic [COUNT_W-1:0] qevt_enqueued,
    input logic               qevt_eop,
    input logic [        2:0] qevt_cell_units,

    input logic               cevt_valid,
    input logic [  VOQ_W-1:0] cevt_voq,
    input logic [COUNT_W-1:0] cevt_credit,
    input logic [COUNT_W-1:0] cevt_forfeited,
    input logic               cevt_flushed,

    input logic [255:0] reachable,

    output logic [            255:0] group_valid,
    output logic [256*ADAPTER_W-1:0] group_dest,
    output logic                     forfeit_valid,
    output logic [        VOQ_W-1:0] forfeit_voq,
    output logic [      COUNT_W-1:0] forfeit_enqueued,

    output logic                      status_valid,
    input  logic                      status_ready,
    output logic [             127:0] status_header,
    output logic [CTRL_PAYLOAD_W-1:0] status_payload,

    input  logic                  reg_req,
    input  logic                  reg_write,
    input  logic [REG_ADDR_W-1:0] reg_addr,
    input  logic [REG_DATA_W-1:0] reg_wdata,
    output logic                  reg_ack,
    output logic [REG_DATA_W-1:0] reg_rdata,

    output logic [EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  afa_qevt_if qevt ();
  afa_cevt_if cevt ();
  afa_group_if group ();
  afa_reach_if reach ();
  afa_ctl_if status_tx ();
  afa_reg_if regs ();

  always_comb begin
    cfg = '0;
    cfg.enable = running;
    cfg.running = running;
    cfg.adapter_id = adapter_id;
    cfg.session = session;
    cfg.refresh_cycles = refresh_cycles;
    cfg.idle_forfeit = idle_forfeit;
  end

  assign qevt.valid = qevt_valid;
  assign qevt.mcast = qevt_mcast;
  assign qevt.voq = qevt_voq;
  assign qevt.sop = 1'b1;
  assign qevt.eop = qevt_eop;
  assign qevt.cell_units = qevt_cell_units;
  assign qevt.pkt_units = '0;
  assign qevt.enqueued = qevt_enqueued;

  assign cevt.valid = cevt_valid;
  assign cevt.voq = cevt_voq;
  assign cevt.credit = cevt_credit;
  assign cevt.forfeited = cevt_forfeited;
  assign cevt.flushed = cevt_flushed;

  assign reach.reachable = reachable;
  assign group_valid = group.valid;
  assign group_dest = group.dest;
  assign forfeit_valid = group.forfeit_valid;
  assign forfeit_voq = group.forfeit_voq;
  assign forfeit_enqueued = group.forfeit_enqueued;

  assign status_valid = status_tx.valid;
  assign status_tx.ready = status_ready;
  assign status_header = status_tx.header;
  assign status_payload = status_tx.payload;

  assign regs.req = reg_req;
  assign regs.write = reg_write;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  localparam afa_size_t SZ = LAYOUT_SIZE ? SIZE_LAYOUT : SIZE_SMALL;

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
      .regs     (regs.unit),
      .events   (events)
  );

endmodule
