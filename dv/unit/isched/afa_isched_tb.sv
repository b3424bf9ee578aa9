// afa_isched unit testbench wrapper

module afa_isched_tb
  import afa_pkg::*;
#(
    parameter bit FULL_SIZE   = 1'b0,
    // Number the announcements of each VOQ here, and report no flush and no arrival within the
    // lookahead, for a stand-in buffer that announces every packet at the head
    parameter bit COUNT_HEADS = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [SESSION_W-1:0] session,
    input logic [23:0] age_out_cycles,
    input logic running,
    input logic mesh_mode,
    input logic [ADAPTER_W-1:0] adapter_id,
    input logic [15:0] skew_hold_cycles,

    input logic                   qevt_valid,
    input logic                   qevt_mcast,
    input logic [      VOQ_W-1:0] qevt_voq,
    input logic                   qevt_sop,
    input logic                   qevt_eop,
    input logic [            2:0] qevt_cell_units,
    input logic [PKT_UNITS_W-1:0] qevt_pkt_units,
    input logic [    COUNT_W-1:0] qevt_enqueued,
    input logic                   qevt_ahead,

    input logic                   head_valid,
    input logic                   head_mcast,
    input logic [      VOQ_W-1:0] head_voq,
    input logic [PKT_UNITS_W-1:0] head_pkt_units,
    input logic [ MC_GROUP_W-1:0] head_mc_group,
    input logic [PKT_COUNT_W-1:0] head_number,

    output logic              deq_valid,
    input  logic              deq_ready,
    output logic [       1:0] deq_op,
    output logic              deq_mcast,
    output logic [ VOQ_W-1:0] deq_voq,
    output logic [LINK_W-1:0] deq_link,
    input  logic              deq_flushed,
    output logic              deq_walk,
    output logic              deq_by_buffer,
    output logic [IBUF_W-1:0] deq_buffer,
    input  logic              deq_walked,
    input  logic [IBUF_W-1:0] deq_walked_buffer,
    input  logic              deq_walked_eop,

    input  logic [        255:0] dest_ok,
    input  logic [MAX_LINKS-1:0] link_ok,
    input  logic [64*LINK_W-1:0] mc_bucket_link,
    output logic                 pick_valid,
    output logic                 pick_mcast,
    output logic [ADAPTER_W-1:0] pick_dest,
    output logic [   LINK_W-1:0] pick_mc_link,
    output logic [   LINK_W-1:0] pick_link,

    input  logic                      credit_valid,
    output logic                      credit_ready,
    input  logic [CTRL_PAYLOAD_W-1:0] credit_payload,

    output logic               cevt_valid,
    output logic [  VOQ_W-1:0] cevt_voq,
    output logic [COUNT_W-1:0] cevt_credit,
    output logic [COUNT_W-1:0] cevt_forfeited,
    output logic               cevt_flushed,

    input logic [            255:0] group_valid,
    input logic [256*ADAPTER_W-1:0] group_dest,
    input logic                     forfeit_valid,
    input logic [        VOQ_W-1:0] forfeit_voq,
    input logic [      COUNT_W-1:0] forfeit_enqueued,
    input logic [            255:0] reachable,

    input  logic                  reg_req,
    input  logic                  reg_write,
    input  logic [REG_ADDR_W-1:0] reg_addr,
    input  logic [REG_DATA_W-1:0] reg_wdata,
    output logic                  reg_ack,
    output logic [REG_DATA_W-1:0] reg_rdata,

    output logic [EVENT_W-1:0] events,
    output logic [        5:0] link_count,

    // Slots in use and standby slots, read by the tests
    output logic [afa_isched_pkg::SLOTS-1:0] slots_valid,
    output logic [afa_isched_pkg::SLOTS-1:0] slots_standby
);

  localparam afa_size_t SZ = FULL_SIZE ? SIZE_FULL : SIZE_SMALL;

  assign link_count = 6'(SZ.links);

  afa_cfg_t cfg;
  afa_qevt_if qevt ();
  afa_head_if head ();
  afa_deq_if deq ();
  afa_pick_if pick ();
  afa_ctl_if credit_rx ();
  afa_cevt_if cevt ();
  afa_group_if group ();
  afa_reach_if reach ();
  afa_aged_if aged ();
  afa_reg_if regs ();

  always_comb begin
    cfg = '0;
    cfg.session = session;
    cfg.age_out_cycles = age_out_cycles;
    cfg.mesh_mode = mesh_mode;
    cfg.adapter_id = adapter_id;
    cfg.skew_hold_cycles = skew_hold_cycles;
    cfg.refresh_cycles = 16'd425;
    cfg.running = running;
    cfg.enable = running;
  end

  assign qevt.valid = qevt_valid;
  assign qevt.mcast = qevt_mcast;
  assign qevt.voq = qevt_voq;
  assign qevt.sop = qevt_sop;
  assign qevt.eop = qevt_eop;
  assign qevt.cell_units = qevt_cell_units;
  assign qevt.pkt_units = qevt_pkt_units;
  assign qevt.enqueued = qevt_enqueued;
  assign qevt.ahead = COUNT_HEADS ? 1'b0 : qevt_ahead;

  assign head.valid = head_valid;
  assign head.mcast = head_mcast;
  assign head.voq = head_voq;
  assign head.pkt_units = head_pkt_units;
  assign head.mc_group = head_mc_group;
  logic [SZ.voqs-1:0][PKT_COUNT_W-1:0] head_count;

  always_ff @(posedge clk) begin
    if (!rst_n) head_count <= '0;
    else if (head_valid && !head_mcast && 32'(head_voq) < SZ.voqs)
      head_count[head_voq] <= head_count[head_voq] + 1'b1;
  end

  assign head.number = COUNT_HEADS ? head_count[head_voq] : head_number;

  assign deq_valid = deq.valid;
  assign deq.ready = deq_ready;
  assign deq_op = deq.op;
  assign deq_mcast = deq.mcast;
  assign deq_voq = deq.voq;
  assign deq_link = deq.link;
  assign deq.flushed = COUNT_HEADS ? 1'b0 : deq_flushed;
  assign deq_walk = deq.walk;
  assign deq_by_buffer = deq.by_buffer;
  assign deq_buffer = deq.buffer;
  assign deq.walked = deq_walked;
  assign deq.walked_buffer = deq_walked_buffer;
  assign deq.walked_eop = deq_walked_eop;

  // Stand-in for the link choice, answered in the same cycle
  assign pick.dest_ok = dest_ok;
  assign pick.link_ok = link_ok;
  assign pick.mc_bucket_link = mc_bucket_link;
  assign pick.link = pick.mcast ? pick.mc_link : LINK_W'(pick.dest[2:0]);
  assign pick_valid = pick.valid;
  assign pick_mcast = pick.mcast;
  assign pick_dest = pick.dest;
  assign pick_mc_link = pick.mc_link;
  assign pick_link = pick.link;

  assign credit_rx.valid = credit_valid;
  assign credit_ready = credit_rx.ready;
  assign credit_rx.payload = credit_payload;
  assign credit_rx.link = '0;
  always_comb begin
    credit_rx.header = '0;
    credit_rx.header.cell_type = CELL_CREDIT;
    credit_rx.header.length = LEN_W'(64);
  end

  assign cevt_valid = cevt.valid;
  assign cevt_voq = cevt.voq;
  assign cevt_credit = cevt.credit;
  assign cevt_forfeited = cevt.forfeited;
  assign cevt_flushed = cevt.flushed;

  assign group.valid = group_valid;
  assign group.dest = group_dest;
  assign group.forfeit_valid = forfeit_valid;
  assign group.forfeit_voq = forfeit_voq;
  assign group.forfeit_enqueued = forfeit_enqueued;
  assign reach.reachable = reachable;

  assign regs.req = reg_req;
  assign regs.write = reg_write;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_ack = regs.ack;
  assign reg_rdata = regs.rdata;

  assign slots_valid = u_isched.u_slots.check_valid;
  assign slots_standby = u_isched.u_slots.check_held;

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
      .regs     (regs.unit),
      .events   (events)
  );

endmodule
