// VOQ status requests

module afa_req
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only identity, mode, session, running and the refresh time are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Start, end and packet length of an enqueue do not matter for status
    afa_qevt_if.sink qevt,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_cevt_if.sink cevt,
    afa_group_if.keeper group,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only reachability is used, not the link masks
    afa_reach_if.user reach,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_ctl_if.source status_tx,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned VOQ_IW = $clog2(SZ.voqs);
  localparam int unsigned GROUPS = SZ.voqs / 8;
  localparam int unsigned GROUP_IW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PRIORITY_DEPTH = 4;
  localparam int unsigned PRIORITY_IW = $clog2(PRIORITY_DEPTH);
  localparam int unsigned PACE_W = 17;

  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_SENT = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_PRIORITY_SENT = 16'h0001;
  localparam logic [3:0] TABLE_GROUP = 4'h1;

  localparam int unsigned EVENT_PRIORITY_FULL = 0;

  // Group table
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0][ADAPTER_W-1:0] group_dest;
  logic [GROUPS-1:0][FLOW_W-1:0] group_first_flow;

  // Registered count events
  logic enqueue_valid;
  logic [VOQ_IW-1:0] enqueue_voq;
  logic [COUNT_W-1:0] enqueue_count;
  logic credit_valid;
  logic credit_flushed;
  logic [VOQ_IW-1:0] credit_voq;
  logic [COUNT_W-1:0] credit_count;
  logic [GROUP_IW-1:0] enqueue_group;
  logic [GROUP_IW-1:0] credit_group;

  // Per-group and per-VOQ flags
  logic [GROUPS-1:0] changed;
  logic [SZ.voqs-1:0] outstanding;
  logic [GROUPS-1:0] outstanding_group;
  logic [GROUPS-1:0] priority_used;

  // Priority queue
  logic [PRIORITY_DEPTH-1:0][GROUP_IW-1:0] priority_group;
  logic [PRIORITY_IW-1:0] priority_read;
  logic [PRIORITY_IW-1:0] priority_write;
  logic [PRIORITY_IW:0] priority_count;
  logic priority_push;
  logic priority_pop;
  logic priority_dropped;
  logic idle_to_backlogged;

  // Paced scanner
  logic [PACE_W-1:0] pace;
  logic [PACE_W-1:0] pace_next;
  logic [PACE_W-1:0] refresh;
  logic [GROUP_IW:0] visits_owed;
  logic visit_due;
  logic [GROUP_IW-1:0] scan_group;
  logic scan_visit;

  // Build request
  logic build_room;
  logic build_valid;
  logic [GROUP_IW-1:0] build_group;
  logic build_from_priority;
  logic build_done;
  logic [GROUP_IW-1:0] build_done_group;
  logic [7:0] build_outstanding;
  logic status_sent;
  logic [REG_DATA_W-1:0] status_sent_count;
  logic [REG_DATA_W-1:0] priority_sent_count;

  // Register the count events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_valid <= 1'b0;
      credit_valid  <= 1'b0;
    end else begin
      enqueue_valid <= qevt.valid && !qevt.mcast && 32'(qevt.voq) < SZ.voqs;
      credit_valid  <= cevt.valid && 32'(cevt.voq) < SZ.voqs;
    end
  end

  always_ff @(posedge clk) begin
    enqueue_voq <= VOQ_IW'(qevt.voq);
    enqueue_count <= qevt.enqueued;
    credit_voq <= VOQ_IW'(cevt.voq);
    credit_flushed <= cevt.flushed;
    credit_count <= cevt.credit;
  end

  assign enqueue_group = GROUP_IW'(enqueue_voq[VOQ_IW-1:3]);
  assign credit_group  = GROUP_IW'(credit_voq[VOQ_IW-1:3]);

  // In mesh mode the adapter reaches itself through the loopback lane
  logic [255:0] reachable;

  assign reachable = reach.reachable | ((cfg.mesh_mode ? 256'(1) : 256'(0)) << cfg.adapter_id);

  // A destination is served only while the adapter runs and reaches it
  function automatic logic sendable(input logic [GROUP_IW-1:0] index);
    return cfg.running && group_valid[index] && reachable[group_dest[index]];
  endfunction

  always_comb begin
    for (int g = 0; g < GROUPS; g++) outstanding_group[g] = |outstanding[8*g+:8];
  end

  // Pace the scanner at GROUPS visits per refresh period
  assign refresh   = (cfg.refresh_cycles == '0) ? PACE_W'(1) : PACE_W'(cfg.refresh_cycles);
  assign pace_next = pace + PACE_W'(GROUPS);
  assign visit_due = pace_next >= refresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace <= '0;
      visits_owed <= '0;
    end else begin
      pace <= visit_due ? pace_next - refresh : pace_next;
      if (visit_due && !scan_visit && visits_owed != (GROUP_IW + 1)'(GROUPS))
        visits_owed <= visits_owed + 1'b1;
      else if (!visit_due && scan_visit) visits_owed <= visits_owed - 1'b1;
    end
  end

  // The scanner goes first, so every group is visited on time
  assign scan_visit   = build_room && visits_owed != '0;
  assign priority_pop = build_room && !scan_visit && priority_count != '0;

  always_comb begin
    build_from_priority = priority_pop;
    build_group = priority_pop ? priority_group[priority_read] : scan_group;
    if (priority_pop) build_valid = sendable(build_group);
    else
      build_valid = scan_visit && sendable(
        scan_group
      ) && (changed[scan_group] || outstanding_group[scan_group]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) scan_group <= '0;
    else if (scan_visit) scan_group <= scan_group + GROUP_IW'(1);
  end

  // An enqueue into a VOQ with no credit outstanding queues its group once per period
  assign idle_to_backlogged = enqueue_valid && !outstanding[enqueue_voq]
      && group_valid[enqueue_group] && !priority_used[enqueue_group];
  assign priority_push = idle_to_backlogged && priority_count != (PRIORITY_IW + 1)'(PRIORITY_DEPTH);
  assign priority_dropped = idle_to_backlogged && !priority_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_read  <= '0;
      priority_write <= '0;
      priority_count <= '0;
    end else begin
      if (priority_push) priority_write <= priority_write + PRIORITY_IW'(1);
      if (priority_pop) priority_read <= priority_read + PRIORITY_IW'(1);
      priority_count <= priority_count + (PRIORITY_IW + 1)'(priority_push)
          - (PRIORITY_IW + 1)'(priority_pop);
    end
  end

  always_ff @(posedge clk) if (priority_push) priority_group[priority_write] <= enqueue_group;

  // Update the flags, a set in the same cycle wins over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      changed <= '0;
      outstanding <= '0;
      priority_used <= '0;
    end else begin
      if (build_valid) changed[build_group] <= 1'b0;
      if (enqueue_valid) changed[enqueue_group] <= 1'b1;
      if (credit_valid) changed[credit_group] <= 1'b1;

      // A flush raises C to E, so nothing is outstanding
      if (build_done) outstanding[8*build_done_group+:8] <= build_outstanding;
      if (credit_valid && credit_flushed) outstanding[credit_voq] <= 1'b0;
      if (enqueue_valid) outstanding[enqueue_voq] <= 1'b1;

      if (scan_visit) priority_used[scan_group] <= 1'b0;
      if (idle_to_backlogged) priority_used[enqueue_group] <= 1'b1;
    end
  end

  afa_req_build #(
      .SZ(SZ)
  ) u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .adapter_id       (cfg.adapter_id),
      .session          (cfg.session),
      .enqueued_write   (enqueue_valid),
      .enqueued_voq     (enqueue_voq),
      .enqueued_value   (enqueue_count),
      .credit_write     (credit_valid),
      .credit_voq       (credit_voq),
      .credit_value     (credit_count),
      .build_valid      (build_valid),
      .build_group      (build_group),
      .build_dest       (group_dest[build_group]),
      .build_first_flow (group_first_flow[build_group]),
      .build_room       (build_room),
      .build_done       (build_done),
      .build_done_group (build_done_group),
      .build_outstanding(build_outstanding),
      .status_tx        (status_tx),
      .status_sent      (status_sent)
  );

  // Export the group table
  always_comb begin
    group.valid = '0;
    group.dest  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group.valid[g] = group_valid[g];
      group.dest[g]  = group_dest[g];
    end
  end

  // Count cells and raise events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_sent_count <= '0;
      priority_sent_count <= '0;
      events <= '0;
    end else begin
      if (status_sent) status_sent_count <= status_sent_count + 1'b1;
      if (build_valid && build_from_priority) priority_sent_count <= priority_sent_count + 1'b1;
      events <= '0;
      events[EVENT_PRIORITY_FULL] <= priority_dropped;
    end
  end

  // Serve the register window
  logic group_access;
  logic [GROUP_IW-1:0] access_group;

  assign group_access = regs.addr[15:12] == TABLE_GROUP && regs.addr[11:0] < 12'(GROUPS);
  assign access_group = GROUP_IW'(regs.addr[11:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.rdata <= '0;
      group_valid <= '0;
      group_dest <= '0;
      group_first_flow <= '0;
    end else begin
      regs.ack <= regs.req && !regs.ack;
      if (regs.req && !regs.ack) begin
        regs.rdata <= '0;
        if (regs.write) begin
          if (group_access) begin
            group_valid[access_group] <= regs.wdata[0];
            group_dest[access_group] <= regs.wdata[8:1];
            group_first_flow[access_group] <= regs.wdata[19:9];
          end
        end else if (group_access) begin
          regs.rdata <= REG_DATA_W'({
            group_first_flow[access_group], group_dest[access_group], group_valid[access_group]
          });
        end else if (regs.addr == ADDR_STATUS_SENT) begin
          regs.rdata <= status_sent_count;
        end else if (regs.addr == ADDR_PRIORITY_SENT) begin
          regs.rdata <= priority_sent_count;
        end
      end
    end
  end

endmodule
