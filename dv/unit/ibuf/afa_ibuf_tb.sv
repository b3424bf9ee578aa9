// Ingress buffer testbench wrapper

module afa_ibuf_tb
  import afa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       inject_arm,
    input logic [2:0] inject_target,
    input logic       inject_double,

    input  logic                              enq_valid,
    output logic                              enq_ready,
    input  logic [                CELL_W-1:0] enq_data,
    input  logic [$bits(afa_cell_meta_t)-1:0] enq_meta,

    input  logic              adm_query_valid,
    input  logic              adm_query_mcast,
    input  logic [ VOQ_W-1:0] adm_query_voq,
    output logic              adm_answer_valid,
    output logic              adm_answer_over_limit,
    output logic              adm_free_low,
    output logic [IBUF_W-1:0] adm_free_spare,

    output logic                   qevt_valid,
    output logic                   qevt_mcast,
    output logic [      VOQ_W-1:0] qevt_voq,
    output logic                   qevt_sop,
    output logic                   qevt_eop,
    output logic [            2:0] qevt_cell_units,
    output logic [PKT_UNITS_W-1:0] qevt_pkt_units,
    output logic [    COUNT_W-1:0] qevt_enqueued,
    output logic                   qevt_ahead,

    output logic                   head_valid,
    output logic                   head_mcast,
    output logic [      VOQ_W-1:0] head_voq,
    output logic [PKT_UNITS_W-1:0] head_pkt_units,
    output logic [ MC_GROUP_W-1:0] head_mc_group,
    output logic [PKT_COUNT_W-1:0] head_number,

    input  logic              deq_valid,
    output logic              deq_ready,
    input  logic [       1:0] deq_op,
    input  logic              deq_mcast,
    input  logic [ VOQ_W-1:0] deq_voq,
    input  logic [LINK_W-1:0] deq_link,
    output logic              deq_flushed,
    input  logic              deq_walk,
    input  logic              deq_by_buffer,
    input  logic [IBUF_W-1:0] deq_buffer,
    output logic              deq_walked,
    output logic [IBUF_W-1:0] deq_walked_buffer,
    output logic              deq_walked_eop,

    output logic                              icell_valid,
    output logic [                CELL_W-1:0] icell_data,
    output logic [$bits(afa_cell_meta_t)-1:0] icell_meta,
    output logic [                LINK_W-1:0] icell_link,

    input  logic                  regs_req,
    input  logic                  regs_write,
    input  logic [REG_ADDR_W-1:0] regs_addr,
    input  logic [REG_DATA_W-1:0] regs_wdata,
    output logic                  regs_ack,
    output logic [REG_DATA_W-1:0] regs_rdata,

    output logic [EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  afa_inject_t inject;

  afa_enq_if enq ();
  afa_adm_if adm ();
  afa_qevt_if qevt ();
  afa_head_if head ();
  afa_deq_if deq ();
  afa_icell_if icell ();
  afa_reg_if regs ();

  assign cfg = '0;
  assign inject = '{
          arm: inject_arm,
          target: afa_inject_target_e'(inject_target),
          double_bit: inject_double
      };

  assign enq.valid = enq_valid;
  assign enq.data = enq_data;
  assign enq.meta = enq_meta;
  assign enq_ready = enq.ready;

  assign adm.query_valid = adm_query_valid;
  assign adm.query_mcast = adm_query_mcast;
  assign adm.query_voq = adm_query_voq;
  assign adm_answer_valid = adm.answer_valid;
  assign adm_answer_over_limit = adm.answer_over_limit;
  assign adm_free_low = adm.free_low;
  assign adm_free_spare = adm.free_spare;

  assign qevt_valid = qevt.valid;
  assign qevt_mcast = qevt.mcast;
  assign qevt_voq = qevt.voq;
  assign qevt_sop = qevt.sop;
  assign qevt_eop = qevt.eop;
  assign qevt_cell_units = qevt.cell_units;
  assign qevt_pkt_units = qevt.pkt_units;
  assign qevt_enqueued = qevt.enqueued;
  assign qevt_ahead = qevt.ahead;

  assign head_valid = head.valid;
  assign head_mcast = head.mcast;
  assign head_voq = head.voq;
  assign head_pkt_units = head.pkt_units;
  assign head_mc_group = head.mc_group;
  assign head_number = head.number;

  assign deq.valid = deq_valid;
  assign deq.op = afa_deq_op_e'(deq_op);
  assign deq.mcast = deq_mcast;
  assign deq.voq = deq_voq;
  assign deq.link = deq_link;
  assign deq.walk = deq_walk;
  assign deq.by_buffer = deq_by_buffer;
  assign deq.buffer = deq_buffer;
  assign deq_walked = deq.walked;
  assign deq_walked_buffer = deq.walked_buffer;
  assign deq_walked_eop = deq.walked_eop;
  assign deq_ready = deq.ready;
  assign deq_flushed = deq.flushed;

  assign icell_valid = icell.valid;
  assign icell_data = icell.data;
  assign icell_meta = icell.meta;
  assign icell_link = icell.link;

  assign regs.req = regs_req;
  assign regs.write = regs_write;
  assign regs.addr = regs_addr;
  assign regs.wdata = regs_wdata;
  assign regs_ack = regs.ack;
  assign regs_rdata = regs.rdata;

  afa_ibuf #(
      .SZ(SIZE_SMALL)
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
      .regs  (regs.unit),
      .events(events)
  );

endmodule
