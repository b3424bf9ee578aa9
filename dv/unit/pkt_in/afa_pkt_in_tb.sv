// afa_pkt_in unit testbench wrapper

module afa_pkt_in_tb
  import afa_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   running,
    input  logic [            3:0] pack_hold_cycles,
    input  logic [            3:0] class_count,
    input  logic [           15:0] aged_adapters,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [     CELL_W-1:0] s_axis_tdata,
    input  logic [ CELL_BYTES-1:0] s_axis_tkeep,
    input  logic                   s_axis_tlast,
    input  logic [           31:0] s_axis_tuser,
    output logic                   query_valid,
    output logic                   query_mcast,
    output logic [      VOQ_W-1:0] query_voq,
    input  logic                   answer_valid,
    input  logic                   answer_over_limit,
    input  logic                   free_low,
    input  logic [     IBUF_W-1:0] free_spare,
    output logic                   enq_valid,
    input  logic                   enq_ready,
    output logic [     CELL_W-1:0] enq_data,
    output logic                   enq_mcast,
    output logic [      VOQ_W-1:0] enq_voq,
    output logic [  ADAPTER_W-1:0] enq_dest,
    output logic [ MC_GROUP_W-1:0] enq_mc_group,
    output logic [     PORT_W-1:0] enq_port,
    output logic [    CLASS_W-1:0] enq_tclass,
    output logic                   enq_sop,
    output logic                   enq_eop,
    output logic                   enq_poison,
    output logic [      LEN_W-1:0] enq_length,
    output logic [   OFFSET_W-1:0] enq_offset2,
    output logic [   OFFSET_W-1:0] enq_offset3,
    output logic [           31:0] enq_crc32,
    output logic [PKT_UNITS_W-1:0] enq_pkt_units,
    input  logic                   reg_req,
    input  logic                   reg_write,
    input  logic [ REG_ADDR_W-1:0] reg_addr,
    input  logic [ REG_DATA_W-1:0] reg_wdata,
    output logic                   reg_ack,
    output logic [ REG_DATA_W-1:0] reg_rdata,
    output logic [    EVENT_W-1:0] events
);

  afa_cfg_t cfg;
  afa_adm_if adm ();
  afa_enq_if enq ();
  afa_reg_if regs ();
  afa_aged_if aged ();

  always_comb begin
    cfg                  = '0;
    cfg.enable           = running;
    cfg.running          = running;
    cfg.pack_hold_cycles = pack_hold_cycles;
    cfg.class_count      = class_count;
  end

  assign aged.dest             = 256'(aged_adapters);

  assign query_valid           = adm.query_valid;
  assign query_mcast           = adm.query_mcast;
  assign query_voq             = adm.query_voq;
  assign adm.answer_valid      = answer_valid;
  assign adm.answer_over_limit = answer_over_limit;
  assign adm.free_low          = free_low;
  assign adm.free_spare        = free_spare;

  assign enq_valid             = enq.valid;
  assign enq.ready             = enq_ready;
  assign enq_data              = enq.data;
  assign enq_mcast             = enq.meta.mcast;
  assign enq_voq               = enq.meta.voq;
  assign enq_dest              = enq.meta.dest;
  assign enq_mc_group          = enq.meta.mc_group;
  assign enq_port              = enq.meta.port;
  assign enq_tclass            = enq.meta.tclass;
  assign enq_sop               = enq.meta.sop;
  assign enq_eop               = enq.meta.eop;
  assign enq_poison            = enq.meta.poison;
  assign enq_length            = enq.meta.length;
  assign enq_offset2           = enq.meta.offset2;
  assign enq_offset3           = enq.meta.offset3;
  assign enq_crc32             = enq.meta.crc32;
  assign enq_pkt_units         = enq.meta.pkt_units;

  assign regs.req              = reg_req;
  assign regs.write            = reg_write;
  assign regs.addr             = reg_addr;
  assign regs.wdata            = reg_wdata;
  assign reg_ack               = regs.ack;
  assign reg_rdata             = regs.rdata;

  afa_pkt_in #(
      .SZ(SIZE_SMALL)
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
      .regs         (regs.unit),
      .events       (events)
  );

endmodule
