// Egress buffer testbench wrapper

module afa_ebuf_tb
  import afa_pkg::*;
#(
    parameter bit FULL_SIZE = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            inject_arm,
    input  logic [                     2:0] inject_target,
    input  logic                            inject_double,
    input  logic                            rx_valid,
    output logic                            rx_ready,
    input  logic [              WORD_W-1:0] rx_header,
    input  logic [              CELL_W-1:0] rx_payload,
    output logic                            rdesc_valid,
    input  logic                            rdesc_ready,
    output logic [              EBUF_W-1:0] rdesc_buffer,
    output logic [$bits(afa_rx_meta_t)-1:0] rdesc_meta,
    input  logic                            rel_valid,
    output logic                            rel_ready,
    input  logic [                     1:0] rel_op,
    input  logic                            rel_has_buffer,
    input  logic [              EBUF_W-1:0] rel_buffer,
    input  logic [           CONTEXT_W-1:0] rel_context,
    input  logic [$bits(afa_rx_meta_t)-1:0] rel_meta,
    input  logic                            police_grant,
    input  logic [              FLOW_W-1:0] police_grant_flow,
    input  logic [                     5:0] police_grant_units,
    input  logic                            police_adopt,
    input  logic [              FLOW_W-1:0] police_adopt_flow,
    input  logic                            police_config,
    input  logic [              FLOW_W-1:0] police_config_flow,
    input  logic                            police_config_valid,
    input  logic [           ADAPTER_W-1:0] police_config_source,
    input  logic [              PORT_W-1:0] police_config_port,
    input  logic [             CLASS_W-1:0] police_config_class,
    output logic [                    31:0] port_full,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic [              CELL_W-1:0] m_axis_tdata,
    output logic [          CELL_BYTES-1:0] m_axis_tkeep,
    output logic                            m_axis_tlast,
    output logic [                    31:0] m_axis_tuser,
    input  logic                            reg_req,
    input  logic                            reg_write,
    input  logic [          REG_ADDR_W-1:0] reg_addr,
    input  logic [          REG_DATA_W-1:0] reg_wdata,
    output logic                            reg_ack,
    output logic [          REG_DATA_W-1:0] reg_rdata,
    output logic [             EVENT_W-1:0] events
);

  afa_rxcell_if rx_data ();
  afa_rdesc_if rdesc ();
  afa_rel_if rel ();
  afa_police_if police ();
  afa_reg_if regs ();
  afa_cfg_t cfg;
  afa_inject_t inject;

  assign cfg = '0;
  assign inject = '{
          arm: inject_arm,
          target: afa_inject_target_e'(inject_target),
          double_bit: inject_double
      };

  assign rx_data.valid = rx_valid;
  assign rx_data.header = afa_header_t'(rx_header);
  assign rx_data.payload = rx_payload;
  assign rx_ready = rx_data.ready;

  assign rdesc_valid = rdesc.valid;
  assign rdesc.ready = rdesc_ready;
  assign rdesc_buffer = rdesc.buffer;
  assign rdesc_meta = rdesc.meta;

  assign rel.valid = rel_valid;
  assign rel.op = afa_rel_op_e'(rel_op);
  assign rel.has_buffer = rel_has_buffer;
  assign rel.buffer = rel_buffer;
  assign rel.context_id = rel_context;
  assign rel.meta = afa_rx_meta_t'(rel_meta);
  assign rel_ready = rel.ready;

  // Drive the flow table's reports, an adoption in the bank of its flow
  assign police.grant = police_grant;
  assign police.grant_flow = police_grant_flow;
  assign police.grant_units = police_grant_units;
  always_comb begin
    police.adopt = '0;
    police.adopt[police_adopt_flow[2:0]] = police_adopt;
    for (int b = 0; b < 8; b++) police.adopt_flow[b] = police_adopt_flow;
  end
  assign police.config_write = police_config;
  assign police.config_flow = police_config_flow;
  assign police.config_valid = police_config_valid;
  assign police.config_source = police_config_source;
  assign police.config_port = police_config_port;
  assign police.config_class = police_config_class;

  assign regs.req = reg_req;
  assign regs.write = reg_write;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  afa_ebuf #(
      .SZ(FULL_SIZE ? SIZE_FULL : SIZE_SMALL)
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
      .regs         (regs.unit),
      .events       (events)
  );

endmodule
