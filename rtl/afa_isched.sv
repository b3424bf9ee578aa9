// Ingress credit scheduler

module afa_isched
  import afa_pkg::*;
  import afa_isched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only identity, mode, session, running, the age-out time and the skew hold are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_qevt_if.sink qevt,
    afa_head_if.sink head,
    afa_deq_if.source deq,
    afa_pick_if.scheduler pick,
    afa_ctl_if.sink credit_rx,
    afa_cevt_if.source cevt,
    afa_group_if.user group,
    afa_reach_if.user reach,
    afa_aged_if.scheduler aged,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned VOQ_IW = $clog2(SZ.voqs);
  localparam int unsigned EOPS_W = 16;

  localparam logic [REG_ADDR_W-1:0] ADDR_CLASS_WEIGHT = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_MC_WEIGHT = 16'h0001;
  localparam logic [REG_ADDR_W-1:0] ADDR_CELLS_SENT = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] ADDR_CREDITS_ACCEPTED = 16'h0011;
  localparam logic [REG_ADDR_W-1:0] ADDR_CREDITS_IGNORED = 16'h0012;
  localparam logic [REG_ADDR_W-1:0] ADDR_FLUSHES = 16'h0013;
  localparam logic [REG_ADDR_W-1:0] ADDR_ABANDONED_CELLS = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] ADDR_FORFEITS = 16'h0015;
  localparam logic [REG_ADDR_W-1:0] ADDR_FORFEITS_CANCELLED = 16'h0016;
  localparam logic [REG_ADDR_W-1:0] ADDR_FORFEITED_UNITS = 16'h0017;
  localparam logic [3:0] TABLE_CREDIT = 4'h1;
  localparam logic [3:0] TABLE_DEQUEUED = 4'h2;

  localparam int unsigned EVENT_ABANDON = 0;
  localparam int unsigned EVENT_FLUSH = 1;
  localparam int unsigned EVENT_SESSION = 2;

  // Registers
  logic [7:0][3:0] class_weight;
  logic [3:0] mc_weight;
  logic [REG_DATA_W-1:0] cells_sent_count;
  logic [REG_DATA_W-1:0] credits_accepted_count;
  logic [REG_DATA_W-1:0] credits_ignored_count;
  logic [REG_DATA_W-1:0] flushes_count;
  logic [REG_DATA_W-1:0] abandoned_count;
  logic [REG_DATA_W-1:0] forfeits_count;
  logic [REG_DATA_W-1:0] forfeits_cancelled_count;
  logic [REG_DATA_W-1:0] forfeited_units_count;

  // Credit lane
  logic credit_write_valid;
  logic [VOQ_IW-1:0] credit_write_voq;
  logic [COUNT_W-1:0] credit_write_value;
  logic credit_wake_valid;
  logic [VOQ_IW-1:0] credit_wake_voq;
  logic credit_accepted;
  logic credit_ignored;
  logic credit_session_mismatch;
  logic forfeit_applied;
  logic forfeit_cancelled;
  logic [COUNT_W-1:0] forfeit_units;

  // Arrival lane
  logic arrival_write_valid;
  logic [VOQ_IW-1:0] arrival_write_voq;
  logic [COUNT_W-1:0] arrival_write_enqueued;
  logic [EOPS_W-1:0] arrival_write_eops;
  afa_isched_ring_t arrival_write_ring;
  logic arrive_valid;
  logic [VOQ_IW-1:0] arrive_voq;
  logic arrive_sop;
  logic arrive_eop;
  logic [PKT_UNITS_W-1:0] arrive_units;
  logic [COUNT_W-1:0] arrive_enqueued;
  logic [EOPS_W-1:0] arrive_eops;
  afa_isched_ring_t arrive_ring;
  logic arrive_ahead;

  // Table reads of the start pipeline
  logic table_read;
  logic [VOQ_IW-1:0] table_voq;
  logic [COUNT_W-1:0] table_credit;
  logic [COUNT_W-1:0] table_enqueued;
  logic [EOPS_W-1:0] table_enq_eops;
  afa_isched_ring_t table_arrived;
  logic [COUNT_W-1:0] table_dequeued;
  logic [EOPS_W-1:0] table_deq_eops;
  logic sched_write_valid;
  logic [VOQ_IW-1:0] sched_write_voq;
  logic [COUNT_W-1:0] sched_write_dequeued;
  logic [EOPS_W-1:0] sched_write_eops;

  // Start to slots
  logic head_valid;
  logic head_mcast;
  logic [VOQ_IW-1:0] head_voq;
  logic [PKT_UNITS_W-1:0] head_units;
  logic [MC_GROUP_W-1:0] head_group;
  logic [PKT_COUNT_W-1:0] head_number;
  logic alloc_valid;
  logic [VOQ_IW-1:0] alloc_voq;
  logic [ADAPTER_W-1:0] alloc_dest;
  logic [COUNT_W-1:0] alloc_dequeued;
  logic [EOPS_W-1:0] alloc_deq_eops;
  logic [COUNT_W-1:0] alloc_enqueued;
  logic [EOPS_W-1:0] alloc_enq_eops;
  logic alloc_known;
  logic [PKT_UNITS_W-1:0] alloc_units;
  afa_isched_ring_t alloc_ring;
  logic [COUNT_W-1:0] alloc_credit;
  logic alloc_accept;
  logic alloc_standby;
  logic [SZ.voqs-1:0] stream_waiting;
  logic flush_op_valid;
  logic [VOQ_IW-1:0] flush_op_voq;
  logic [COUNT_W-1:0] flush_op_enqueued;
  logic [EOPS_W-1:0] flush_op_eops;
  logic flush_slot_busy;
  logic retire_valid;
  logic [VOQ_IW-1:0] retire_voq;
  logic [ADAPTER_W-1:0] retire_dest;
  logic retire_more;
  logic retire_empty;
  logic retire_standby;
  logic retire_handover;
  logic flush_done_valid;
  logic [VOQ_IW-1:0] flush_done_voq;
  logic [COUNT_W-1:0] flush_done_enqueued;
  logic flush_done_more;

  // Age-out
  logic [255:0] reachable;
  logic [255:0] dest_aged;
  logic [255:0] dest_startable;
  logic flush_request_valid;
  logic [VOQ_IW-1:0] flush_request_voq;
  logic flush_request_ready;

  // Register lookups and counters
  logic lookup_request;
  logic [VOQ_IW-1:0] lookup_request_voq;
  logic lookup_table_dequeued;
  logic lookup_done;
  logic [COUNT_W-1:0] lookup_credit;
  logic [COUNT_W-1:0] lookup_dequeued;
  logic cell_sent;
  logic cell_abandoned;
  logic abandon_started;
  logic voq_flushed;

  // In mesh mode the adapter reaches itself through the loopback lane
  always_ff @(posedge clk) begin
    if (!rst_n) reachable <= '0;
    else reachable <= reach.reachable | ((cfg.mesh_mode ? 256'(1) : 256'(0)) << cfg.adapter_id);
  end

  afa_isched_credit #(
      .SZ(SZ)
  ) u_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .session          (cfg.session),
      .credit_rx        (credit_rx),
      .cevt             (cevt),
      .flush_valid      (flush_done_valid),
      .flush_voq        (flush_done_voq),
      .flush_enqueued   (flush_done_enqueued),
      .forfeit_valid    (group.forfeit_valid && 32'(group.forfeit_voq) < SZ.voqs),
      .forfeit_voq      (VOQ_IW'(group.forfeit_voq)),
      .forfeit_enqueued (group.forfeit_enqueued),
      .enqueue_valid    (qevt.valid && !qevt.mcast),
      .enqueue_voq      (VOQ_IW'(qevt.voq)),
      .lookup_read      (table_read),
      .lookup_voq       (table_voq),
      .lookup_credit    (table_credit),
      .last_write_valid (credit_write_valid),
      .last_write_voq   (credit_write_voq),
      .last_write_credit(credit_write_value),
      .wake_valid       (credit_wake_valid),
      .wake_voq         (credit_wake_voq),
      .accepted         (credit_accepted),
      .ignored          (credit_ignored),
      .session_mismatch (credit_session_mismatch),
      .forfeit_applied  (forfeit_applied),
      .forfeit_cancelled(forfeit_cancelled),
      .forfeit_units    (forfeit_units)
  );

  afa_isched_queue #(
      .SZ    (SZ),
      .EOPS_W(EOPS_W)
  ) u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .qevt               (qevt),
      .lookup_read        (table_read),
      .lookup_voq         (table_voq),
      .lookup_enqueued    (table_enqueued),
      .lookup_eops        (table_enq_eops),
      .lookup_ring        (table_arrived),
      .last_write_valid   (arrival_write_valid),
      .last_write_voq     (arrival_write_voq),
      .last_write_enqueued(arrival_write_enqueued),
      .last_write_eops    (arrival_write_eops),
      .last_write_ring    (arrival_write_ring),
      .arrive_valid       (arrive_valid),
      .arrive_voq         (arrive_voq),
      .arrive_sop         (arrive_sop),
      .arrive_eop         (arrive_eop),
      .arrive_units       (arrive_units),
      .arrive_enqueued    (arrive_enqueued),
      .arrive_eops        (arrive_eops),
      .arrive_ahead       (arrive_ahead),
      .arrive_ring        (arrive_ring)
  );

  afa_isched_age #(
      .SZ(SZ)
  ) u_age (
      .clk                (clk),
      .rst_n              (rst_n),
      .age_out_cycles     (cfg.age_out_cycles),
      .running            (cfg.running),
      .reachable          (reachable),
      .group              (group),
      .arrive_valid       (arrive_valid),
      .arrive_voq         (arrive_voq),
      .dest_aged          (dest_aged),
      .dest_startable     (dest_startable),
      .flush_request_valid(flush_request_valid),
      .flush_request_voq  (flush_request_voq),
      .flush_request_ready(flush_request_ready)
  );

  assign aged.dest = dest_aged;

  afa_isched_start #(
      .SZ    (SZ),
      .EOPS_W(EOPS_W)
  ) u_start (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .class_weight          (class_weight),
      .group                 (group),
      .head                  (head),
      .dest_startable        (dest_startable),
      .head_valid            (head_valid),
      .head_mcast            (head_mcast),
      .head_voq              (head_voq),
      .head_units            (head_units),
      .head_group            (head_group),
      .head_number           (head_number),
      .arrive_valid          (arrive_valid),
      .arrive_voq            (arrive_voq),
      .arrive_sop            (arrive_sop),
      .arrive_eop            (arrive_eop),
      .arrive_enqueued       (arrive_enqueued),
      .arrive_eops           (arrive_eops),
      .arrive_ring           (arrive_ring),
      .credit_wake_valid     (credit_wake_valid),
      .credit_wake_voq       (credit_wake_voq),
      .retire_valid          (retire_valid),
      .retire_voq            (retire_voq),
      .retire_dest           (retire_dest),
      .retire_more           (retire_more),
      .retire_empty          (retire_empty),
      .retire_standby        (retire_standby),
      .retire_handover       (retire_handover),
      .flush_done_valid      (flush_done_valid),
      .flush_done_voq        (flush_done_voq),
      .flush_done_more       (flush_done_more),
      .flush_request_valid   (flush_request_valid),
      .flush_request_voq     (flush_request_voq),
      .flush_request_ready   (flush_request_ready),
      .flush_slot_busy       (flush_slot_busy),
      .lookup_request        (lookup_request),
      .lookup_request_voq    (lookup_request_voq),
      .lookup_done           (lookup_done),
      .lookup_credit         (lookup_credit),
      .lookup_dequeued       (lookup_dequeued),
      .table_read            (table_read),
      .table_voq             (table_voq),
      .table_credit          (table_credit),
      .table_enqueued        (table_enqueued),
      .table_enq_eops        (table_enq_eops),
      .table_arrived         (table_arrived),
      .table_dequeued        (table_dequeued),
      .table_deq_eops        (table_deq_eops),
      .credit_write_valid    (credit_write_valid),
      .credit_write_voq      (credit_write_voq),
      .credit_write_value    (credit_write_value),
      .arrival_write_valid   (arrival_write_valid),
      .arrival_write_voq     (arrival_write_voq),
      .arrival_write_enqueued(arrival_write_enqueued),
      .arrival_write_eops    (arrival_write_eops),
      .arrival_write_ring    (arrival_write_ring),
      .sched_write_valid     (sched_write_valid),
      .sched_write_voq       (sched_write_voq),
      .sched_write_dequeued  (sched_write_dequeued),
      .sched_write_eops      (sched_write_eops),
      .alloc_valid           (alloc_valid),
      .alloc_voq             (alloc_voq),
      .alloc_dest            (alloc_dest),
      .alloc_dequeued        (alloc_dequeued),
      .alloc_deq_eops        (alloc_deq_eops),
      .alloc_enqueued        (alloc_enqueued),
      .alloc_enq_eops        (alloc_enq_eops),
      .alloc_known           (alloc_known),
      .alloc_units           (alloc_units),
      .alloc_ring            (alloc_ring),
      .alloc_credit          (alloc_credit),
      .alloc_accept          (alloc_accept),
      .alloc_standby         (alloc_standby),
      .stream_waiting        (stream_waiting),
      .flush_op_valid        (flush_op_valid),
      .flush_op_voq          (flush_op_voq),
      .flush_op_enqueued     (flush_op_enqueued),
      .flush_op_eops         (flush_op_eops)
  );

  afa_issue_if #(
      .VOQ_IW(VOQ_IW),
      .EOPS_W(EOPS_W)
  ) issue ();

  afa_isched_slots #(
      .SZ    (SZ),
      .EOPS_W(EOPS_W)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue             (issue.slots),
      .group             (group),
      .reachable         (reachable),
      .dest_aged         (dest_aged),
      .dest_ok           (pick.dest_ok),
      .stream_waiting    (stream_waiting),
      .alloc_valid       (alloc_valid),
      .alloc_voq         (alloc_voq),
      .alloc_dest        (alloc_dest),
      .alloc_dequeued    (alloc_dequeued),
      .alloc_deq_eops    (alloc_deq_eops),
      .alloc_enqueued    (alloc_enqueued),
      .alloc_enq_eops    (alloc_enq_eops),
      .alloc_known       (alloc_known),
      .alloc_units       (alloc_units),
      .alloc_ring        (alloc_ring),
      .alloc_credit      (alloc_credit),
      .alloc_accept      (alloc_accept),
      .alloc_standby     (alloc_standby),
      .arrive_valid      (arrive_valid),
      .arrive_voq        (arrive_voq),
      .arrive_eop        (arrive_eop),
      .arrive_units      (arrive_units),
      .arrive_enqueued   (arrive_enqueued),
      .arrive_eops       (arrive_eops),
      .arrive_ahead      (arrive_ahead),
      .credit_write_valid(credit_write_valid),
      .credit_write_voq  (credit_write_voq),
      .credit_write_value(credit_write_value),
      .head_valid        (head_valid),
      .head_mcast        (head_mcast),
      .head_voq          (head_voq),
      .head_units        (head_units),
      .head_number       (head_number),
      .retire_valid      (retire_valid),
      .retire_voq        (retire_voq),
      .retire_dest       (retire_dest),
      .retire_more       (retire_more),
      .retire_empty      (retire_empty),
      .retire_standby    (retire_standby),
      .retire_handover   (retire_handover),
      .abandon_started   (abandon_started)
  );

  afa_isched_issue #(
      .SZ    (SZ),
      .EOPS_W(EOPS_W)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .class_weight       (class_weight),
      .mc_weight          (mc_weight),
      .mc_settle_cycles   (cfg.skew_hold_cycles),
      .mc_event_valid     (qevt.valid && qevt.mcast),
      .mc_event_class     (qevt.voq[2:0]),
      .mc_event_eop       (qevt.eop),
      .head_valid         (head_valid),
      .head_mcast         (head_mcast),
      .head_class         (head_voq[2:0]),
      .head_group         (head_group),
      .issue              (issue.issue),
      .pick               (pick),
      .deq                (deq),
      .arrive_valid       (arrive_valid),
      .arrive_voq         (arrive_voq),
      .arrive_enqueued    (arrive_enqueued),
      .arrive_eops        (arrive_eops),
      .flush_op_valid     (flush_op_valid),
      .flush_op_voq       (flush_op_voq),
      .flush_op_enqueued  (flush_op_enqueued),
      .flush_op_eops      (flush_op_eops),
      .flush_slot_busy    (flush_slot_busy),
      .flush_done_valid   (flush_done_valid),
      .flush_done_voq     (flush_done_voq),
      .flush_done_enqueued(flush_done_enqueued),
      .flush_done_more    (flush_done_more),
      .lookup_read        (table_read),
      .lookup_voq         (table_voq),
      .lookup_dequeued    (table_dequeued),
      .lookup_eops        (table_deq_eops),
      .last_write_valid   (sched_write_valid),
      .last_write_voq     (sched_write_voq),
      .last_write_dequeued(sched_write_dequeued),
      .last_write_eops    (sched_write_eops),
      .cell_sent          (cell_sent),
      .cell_abandoned     (cell_abandoned),
      .voq_flushed        (voq_flushed)
  );

  // Count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells_sent_count <= '0;
      credits_accepted_count <= '0;
      credits_ignored_count <= '0;
      flushes_count <= '0;
      abandoned_count <= '0;
      forfeits_count <= '0;
      forfeits_cancelled_count <= '0;
      forfeited_units_count <= '0;
    end else begin
      if (cell_sent) cells_sent_count <= cells_sent_count + 1'b1;
      if (credit_accepted) credits_accepted_count <= credits_accepted_count + 1'b1;
      if (credit_ignored) credits_ignored_count <= credits_ignored_count + 1'b1;
      if (voq_flushed) flushes_count <= flushes_count + 1'b1;
      if (cell_abandoned) abandoned_count <= abandoned_count + 1'b1;
      if (forfeit_applied) begin
        forfeits_count <= forfeits_count + 1'b1;
        forfeited_units_count <= forfeited_units_count + REG_DATA_W'(forfeit_units);
      end
      if (forfeit_cancelled) forfeits_cancelled_count <= forfeits_cancelled_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[EVENT_ABANDON] <= abandon_started;
      events[EVENT_FLUSH] <= voq_flushed;
      events[EVENT_SESSION] <= credit_session_mismatch;
    end
  end

  // Serve the register window, table reads go through the start pipeline
  logic table_access;
  logic table_in_range;

  assign table_access   = regs.addr[15:12] == TABLE_CREDIT || regs.addr[15:12] == TABLE_DEQUEUED;
  assign table_in_range = regs.addr[11:0] < 12'(SZ.voqs);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.rdata <= '0;
      lookup_request <= 1'b0;
      class_weight <= {8{4'd1}};
      mc_weight <= 4'd1;
    end else begin
      regs.ack <= 1'b0;
      if (lookup_done) begin
        lookup_request <= 1'b0;
        regs.ack <= 1'b1;
        regs.rdata <= REG_DATA_W'(lookup_table_dequeued ? lookup_dequeued : lookup_credit);
      end else if (regs.req && !regs.ack && !lookup_request) begin
        if (!regs.write && table_access && table_in_range) begin
          lookup_request <= 1'b1;
        end else begin
          regs.ack   <= 1'b1;
          regs.rdata <= '0;
          if (regs.write) begin
            if (regs.addr == ADDR_CLASS_WEIGHT) class_weight <= regs.wdata;
            if (regs.addr == ADDR_MC_WEIGHT) mc_weight <= regs.wdata[3:0];
          end else begin
            case (regs.addr)
              ADDR_CLASS_WEIGHT: regs.rdata <= class_weight;
              ADDR_MC_WEIGHT: regs.rdata <= REG_DATA_W'(mc_weight);
              ADDR_CELLS_SENT: regs.rdata <= cells_sent_count;
              ADDR_CREDITS_ACCEPTED: regs.rdata <= credits_accepted_count;
              ADDR_CREDITS_IGNORED: regs.rdata <= credits_ignored_count;
              ADDR_FLUSHES: regs.rdata <= flushes_count;
              ADDR_ABANDONED_CELLS: regs.rdata <= abandoned_count;
              ADDR_FORFEITS: regs.rdata <= forfeits_count;
              ADDR_FORFEITS_CANCELLED: regs.rdata <= forfeits_cancelled_count;
              ADDR_FORFEITED_UNITS: regs.rdata <= forfeited_units_count;
              default: regs.rdata <= '0;
            endcase
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req && !regs.ack && !lookup_request) begin
      lookup_request_voq <= VOQ_IW'(regs.addr[11:0]);
      lookup_table_dequeued <= regs.addr[15:12] == TABLE_DEQUEUED;
    end
  end

endmodule
