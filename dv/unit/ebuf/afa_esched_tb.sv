// Egress credit scheduler testbench wrapper

module afa_esched_tb
  import afa_pkg::*;
#(
    parameter bit LAYOUT_SIZE = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      running,
    input  logic [     ADAPTER_W-1:0] adapter_id,
    input  logic [     SESSION_W-1:0] session,
    input  logic [              15:0] refresh_cycles,
    input  logic                      status_valid,
    output logic                      status_ready,
    input  logic [        WORD_W-1:0] status_header,
    input  logic [CTRL_PAYLOAD_W-1:0] status_payload,
    output logic                      credit_valid,
    input  logic                      credit_ready,
    output logic [        WORD_W-1:0] credit_header,
    output logic [CTRL_PAYLOAD_W-1:0] credit_payload,
    input  logic [              31:0] port_full,
    input  logic                      out_beat,
    input  logic                      out_last,
    input  logic [    CELL_BYTES-1:0] out_keep,
    input  logic [              31:0] out_user,
    input  logic [             255:0] reachable,
    input  logic                      reg_req,
    input  logic                      reg_write,
    input  logic [    REG_ADDR_W-1:0] reg_addr,
    input  logic [    REG_DATA_W-1:0] reg_wdata,
    output logic                      reg_ack,
    output logic [    REG_DATA_W-1:0] reg_rdata,
    output logic [       EVENT_W-1:0] events,
    output logic                      grant_decide,
    output logic                      status_apply,
    output logic                      police_grant,
    output logic [        FLOW_W-1:0] police_grant_flow,
    output logic [               5:0] police_grant_units,
    output logic [               7:0] police_adopt,
    output logic [      8*FLOW_W-1:0] police_adopt_flow,
    output logic                      police_config
);

  afa_ctl_if status_rx ();
  afa_ctl_if credit_tx ();
  afa_peer_if peer ();
  afa_reach_if reach ();
  afa_reg_if regs ();
  afa_police_if police ();
  afa_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.enable = running;
    cfg.running = running;
    cfg.adapter_id = adapter_id;
    cfg.session = session;
    cfg.refresh_cycles = refresh_cycles;
  end

  assign peer.generation = '0;
  assign peer.epoch = '0;

  assign reach.reachable = reachable;

  assign status_rx.valid = status_valid;
  assign status_rx.header = afa_header_t'(status_header);
  assign status_rx.payload = status_payload;
  assign status_rx.link = '0;
  assign status_ready = status_rx.ready;

  assign credit_valid = credit_tx.valid;
  assign credit_tx.ready = credit_ready;
  assign credit_header = credit_tx.header;
  assign credit_payload = credit_tx.payload;

  assign regs.req = reg_req;
  assign regs.write = reg_write;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  assign police_grant = police.grant;
  assign police_grant_flow = police.grant_flow;
  assign police_grant_units = police.grant_units;
  assign police_adopt = police.adopt;
  assign police_adopt_flow = police.adopt_flow;
  assign police_config = police.config_write;

  afa_esched #(
      .SZ(LAYOUT_SIZE ? SIZE_LAYOUT : SIZE_SMALL)
  ) u_esched (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .status_rx(status_rx.sink),
      .credit_tx(credit_tx.source),
      .port_full(port_full),
      .out_beat (out_beat),
      .out_last (out_last),
      .out_keep (out_keep),
      .out_user (afa_m_tuser_t'(out_user)),
      .peer     (peer.user),
      .reach    (reach.user),
      .police   (police.source),
      .regs     (regs.unit),
      .events   (events)
  );

  // Expose the grant decision and the status apply stage so tests can place one against the other
  assign grant_decide = u_esched.u_flow.decide_valid;
  assign status_apply = u_esched.u_flow.apply_valid;

endmodule
