// afa_csr unit testbench wrapper

module afa_csr_tb
  import afa_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     pclk,
    input  logic                     presetn,
    input  logic [   APB_ADDR_W-1:0] paddr,
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [   REG_DATA_W-1:0] pwdata,
    input  logic [              3:0] pstrb,
    output logic                     pready,
    output logic [   REG_DATA_W-1:0] prdata,
    output logic                     pslverr,
    output logic                     irq,
    output logic                     cfg_enable,
    output logic                     cfg_running,
    output logic                     cfg_mesh_mode,
    output logic [    ADAPTER_W-1:0] cfg_adapter_id,
    output logic [      ADAPTER_W:0] cfg_system_size,
    output logic [    MAX_LINKS-1:0] cfg_active_links,
    output logic [              2:0] cfg_plane_count,
    output logic [              3:0] cfg_class_count,
    output logic [    SESSION_W-1:0] cfg_session,
    output logic [             15:0] cfg_refresh_cycles,
    output logic [             15:0] cfg_gap_timeout_cycles,
    output logic [             19:0] cfg_open_timeout_cycles,
    output logic [             15:0] cfg_skew_hold_cycles,
    output logic [             19:0] cfg_link_up_cycles,
    output logic [             19:0] cfg_reach_timeout_cycles,
    output logic [             23:0] cfg_age_out_cycles,
    output logic [              3:0] cfg_pack_hold_cycles,
    output logic                     inject_arm,
    output logic [              2:0] inject_target,
    output logic                     inject_double_bit,
    output logic [              9:0] unit_req,
    output logic [              9:0] unit_write,
    output logic [10*REG_ADDR_W-1:0] unit_addr,
    output logic [10*REG_DATA_W-1:0] unit_wdata,
    input  logic [              9:0] unit_ack,
    input  logic [10*REG_DATA_W-1:0] unit_rdata,
    input  logic [   10*EVENT_W-1:0] unit_events
);

  afa_cfg_t    cfg;
  afa_inject_t inject;
  afa_reg_if regs[10] ();

  for (genvar index = 0; index < 10; index++) begin : g_unit
    assign unit_req[index]                          = regs[index].req;
    assign unit_write[index]                        = regs[index].write;
    assign unit_addr[index*REG_ADDR_W+:REG_ADDR_W]  = regs[index].addr;
    assign unit_wdata[index*REG_DATA_W+:REG_DATA_W] = regs[index].wdata;
    assign regs[index].ack                          = unit_ack[index];
    assign regs[index].rdata                        = unit_rdata[index*REG_DATA_W+:REG_DATA_W];
  end

  assign cfg_enable               = cfg.enable;
  assign cfg_running              = cfg.running;
  assign cfg_mesh_mode            = cfg.mesh_mode;
  assign cfg_adapter_id           = cfg.adapter_id;
  assign cfg_system_size          = cfg.system_size;
  assign cfg_active_links         = cfg.active_links;
  assign cfg_plane_count          = cfg.plane_count;
  assign cfg_class_count          = cfg.class_count;
  assign cfg_session              = cfg.session;
  assign cfg_refresh_cycles       = cfg.refresh_cycles;
  assign cfg_gap_timeout_cycles   = cfg.gap_timeout_cycles;
  assign cfg_open_timeout_cycles  = cfg.open_timeout_cycles;
  assign cfg_skew_hold_cycles     = cfg.skew_hold_cycles;
  assign cfg_link_up_cycles       = cfg.link_up_cycles;
  assign cfg_reach_timeout_cycles = cfg.reach_timeout_cycles;
  assign cfg_age_out_cycles       = cfg.age_out_cycles;
  assign cfg_pack_hold_cycles     = cfg.pack_hold_cycles;
  assign inject_arm               = inject.arm;
  assign inject_target            = inject.target;
  assign inject_double_bit        = inject.double_bit;

  afa_csr #(
      .SZ(SIZE_SMALL)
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
      .regs_pkt_in   (regs[0].host),
      .regs_ibuf     (regs[1].host),
      .regs_req      (regs[2].host),
      .regs_isched   (regs[3].host),
      .regs_spray    (regs[4].host),
      .regs_link     (regs[5].host),
      .regs_reach    (regs[6].host),
      .regs_reorder  (regs[7].host),
      .regs_ebuf     (regs[8].host),
      .regs_esched   (regs[9].host),
      .events_pkt_in (unit_events[0*EVENT_W+:EVENT_W]),
      .events_ibuf   (unit_events[1*EVENT_W+:EVENT_W]),
      .events_req    (unit_events[2*EVENT_W+:EVENT_W]),
      .events_isched (unit_events[3*EVENT_W+:EVENT_W]),
      .events_spray  (unit_events[4*EVENT_W+:EVENT_W]),
      .events_link   (unit_events[5*EVENT_W+:EVENT_W]),
      .events_reach  (unit_events[6*EVENT_W+:EVENT_W]),
      .events_reorder(unit_events[7*EVENT_W+:EVENT_W]),
      .events_ebuf   (unit_events[8*EVENT_W+:EVENT_W]),
      .events_esched (unit_events[9*EVENT_W+:EVENT_W])
  );

endmodule
