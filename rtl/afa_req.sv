// VOQ status requests

module afa_req
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only identity, mode, session, running, the refresh time and the forfeit time are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the end of packet and the cell units are used, start and length do not matter here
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
  localparam int unsigned STEP_W = 7;
  localparam logic [STEP_W-1:0] STATUS_STEP_RESET = STEP_W'(16);
  localparam int unsigned GAP_W = 8;
  localparam logic [GAP_W-1:0] STATUS_GAP_RESET = GAP_W'(32);

  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_SENT = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_PRIORITY_SENT = 16'h0001;
  localparam logic [REG_ADDR_W-1:0] ADDR_FORFEIT_REQUESTS = 16'h0002;
  localparam logic [REG_ADDR_W-1:0] ADDR_FORFEITS_DEFERRED = 16'h0003;
  localparam logic [REG_ADDR_W-1:0] ADDR_EARLY_SENT = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_STEP = 16'h0005;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_GAP = 16'h0006;
  localparam logic [3:0] TABLE_GROUP = 4'h1;

  localparam int unsigned EVENT_PRIORITY_FULL = 0;
  localparam int unsigned DORMANT_W = 8;

  // Group table, the first flows in a RAM
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0][ADAPTER_W-1:0] group_dest;
  logic [GROUPS-1:0] first_flow_set;
  logic first_flow_read;
  logic [GROUP_IW-1:0] first_flow_raddr;
  logic [FLOW_W-1:0] first_flow_rdata;
  logic first_flow_write;
  logic group_read;
  logic group_read_steal;
  logic group_read_armed;
  logic group_read_issued;

  // Registered count events
  logic enqueue_valid;
  logic [VOQ_IW-1:0] enqueue_voq;
  logic [COUNT_W-1:0] enqueue_count;
  logic enqueue_eop;
  logic [2:0] enqueue_units;
  logic credit_valid;
  logic credit_flushed;
  logic [VOQ_IW-1:0] credit_voq;
  logic [COUNT_W-1:0] credit_count;
  logic [COUNT_W-1:0] credit_forfeited;
  logic [GROUP_IW-1:0] enqueue_group;
  logic [GROUP_IW-1:0] credit_group;

  // Per-group and per-VOQ flags
  logic [GROUPS-1:0] changed;
  logic [SZ.voqs-1:0] outstanding;
  logic [GROUPS-1:0] outstanding_group;
  logic [GROUPS-1:0] priority_used;

  // Priority queue, shared by idle starts and early statuses
  logic [PRIORITY_DEPTH-1:0][GROUP_IW-1:0] priority_group;
  logic [PRIORITY_DEPTH-1:0] priority_early;
  logic [PRIORITY_IW-1:0] priority_read;
  logic [PRIORITY_IW-1:0] priority_write;
  logic [PRIORITY_IW:0] priority_count;
  logic priority_push;
  logic priority_pop;
  logic priority_dropped;
  logic idle_to_backlogged;

  // Backlog growth since each group's last status
  logic [STEP_W-1:0] status_step;
  logic [GROUPS-1:0][STEP_W-1:0] growth;
  logic [GROUPS-1:0] early_queued;
  logic [STEP_W:0] growth_sum;
  logic [STEP_W-1:0] growth_next;
  logic enqueue_built;
  logic early_request;
  logic early_push;
  logic early_stale;
  logic [GAP_W-1:0] status_gap;
  logic [GAP_W-1:0] gap_count;
  logic gap_tick;
  logic [GROUPS-1:0] recently_sent;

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
  logic [7:0][COUNT_W-1:0] build_enqueued;
  logic [7:0] build_surplus;
  logic status_sent;
  logic [REG_DATA_W-1:0] status_sent_count;
  logic [REG_DATA_W-1:0] priority_sent_count;
  logic [REG_DATA_W-1:0] early_sent_count;

  // Dormancy counts and forfeit requests
  logic [SZ.voqs-1:0] touched;
  logic [GROUPS-1:0] due;
  logic [GROUPS-1:0] dormant_written;
  logic open_valid;
  logic [VOQ_IW-1:0] open_voq;
  logic [1:0] last_enqueue_valid;
  logic [1:0][VOQ_IW-1:0] last_enqueue_voq;
  logic visit_valid;
  logic [GROUP_IW-1:0] visit_group;
  logic [7:0] visit_touched;
  logic decide_valid;
  logic [GROUP_IW-1:0] decide_group;
  logic [7:0] decide_touched;
  logic decide_built;
  logic [7:0] decide_surplus;
  logic [7:0][COUNT_W-1:0] decide_enqueued;
  logic [7:0][DORMANT_W-1:0] dormant_rdata;
  logic [7:0][DORMANT_W-1:0] decide_rdata;
  logic [7:0][DORMANT_W-1:0] dormant_old;
  logic [7:0][DORMANT_W-1:0] dormant_advanced;
  logic [7:0][DORMANT_W-1:0] dormant_new;
  logic [7:0] dormant;
  logic [7:0] recent;
  logic [7:0] candidate;
  logic [7:0] served;
  logic [7:0] deferred;
  logic pick_found;
  logic [2:0] pick_index;
  logic forfeit_request;
  logic [VOQ_IW-1:0] forfeit_request_voq;
  logic [COUNT_W-1:0] forfeit_request_enqueued;
  logic [REG_DATA_W-1:0] forfeit_requests_count;
  logic [REG_DATA_W-1:0] forfeits_deferred_count;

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
    enqueue_eop <= qevt.eop;
    enqueue_units <= qevt.cell_units;
    credit_voq <= VOQ_IW'(cevt.voq);
    credit_flushed <= cevt.flushed;
    credit_count <= cevt.credit;
    credit_forfeited <= cevt.forfeited;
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

  // The scanner goes first, so every group is visited on time. A register read of the group
  // table holds both back for one cycle, because it needs the read port of the first-flow RAM.
  assign scan_visit = build_room && visits_owed != '0 && !group_read_steal;
  assign priority_pop = build_room && !scan_visit && priority_count != '0 && !group_read_steal;

  // An early entry whose group was sent meanwhile is stale and skipped
  assign early_stale = priority_early[priority_read] && !early_queued[priority_group[priority_read]];

  always_comb begin
    build_from_priority = priority_pop;
    build_group = priority_pop ? priority_group[priority_read] : scan_group;
    if (priority_pop) build_valid = sendable(build_group) && !early_stale;
    else
      build_valid = scan_visit && sendable(
        scan_group
      ) && (changed[scan_group] || outstanding_group[scan_group] || due[scan_group]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) scan_group <= '0;
    else if (scan_visit) scan_group <= scan_group + GROUP_IW'(1);
  end

  // An enqueue into a VOQ with no credit outstanding queues its group once per period
  assign idle_to_backlogged = enqueue_valid && !outstanding[enqueue_voq]
      && group_valid[enqueue_group] && !priority_used[enqueue_group];
  assign priority_dropped = idle_to_backlogged
      && priority_count == (PRIORITY_IW + 1)'(PRIORITY_DEPTH);

  // A group that grew by STATUS_STEP units since its last status is queued for an early one at
  // the end of a packet. Checking only at packet ends keeps a jumbo packet to one early status.
  assign growth_sum = {1'b0, growth[enqueue_group]} + (STEP_W + 1)'(enqueue_units);
  assign growth_next = growth_sum[STEP_W] ? '1 : growth_sum[STEP_W-1:0];
  assign enqueue_built = build_valid && build_group == enqueue_group;
  assign early_request = enqueue_valid && enqueue_eop && status_step != '0
      && growth_next >= status_step && group_valid[enqueue_group] && !early_queued[enqueue_group]
      && !recently_sent[enqueue_group] && !enqueue_built && !idle_to_backlogged;

  // Allow a group one early status per STATUS_GAP cycles. A build marks the group and a
  // tick every STATUS_GAP cycles clears every mark, so a group that fills at line rate with small
  // packets does not spend its links on statuses. STATUS_GAP 0 ticks every cycle.
  assign gap_tick = gap_count == '0 || status_gap == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_count <= '0;
      recently_sent <= '0;
    end else begin
      if (status_gap == '0) gap_count <= '0;
      else gap_count <= gap_tick ? status_gap - 1'b1 : gap_count - 1'b1;
      if (gap_tick) recently_sent <= '0;
      if (build_valid) recently_sent[build_group] <= 1'b1;
    end
  end

  // Keep the last place for idle starts. An early status left out is asked again at the group's
  // next packet end, because its growth stays at or above the step.
  assign early_push = early_request && priority_count < (PRIORITY_IW + 1)'(PRIORITY_DEPTH - 1);
  assign priority_push = (idle_to_backlogged && !priority_dropped) || early_push;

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

  always_ff @(posedge clk) begin
    if (priority_push) begin
      priority_group[priority_write] <= enqueue_group;
      priority_early[priority_write] <= early_push;
    end
  end

  // Count growth per group. A build clears it, because the status includes an enqueue made in
  // the cycle the build reads its counts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      growth <= '0;
      early_queued <= '0;
    end else begin
      if (enqueue_valid) growth[enqueue_group] <= growth_next;
      if (build_valid) growth[build_group] <= '0;

      if (scan_visit) early_queued[scan_group] <= 1'b0;
      if (build_valid) early_queued[build_group] <= 1'b0;
      if (priority_push) early_queued[enqueue_group] <= 1'b1;
    end
  end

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

  // Track the one packet the ingress can have open, and the last two enqueues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      last_enqueue_valid <= '0;
    end else begin
      last_enqueue_valid <= {last_enqueue_valid[0], enqueue_valid};
      if (enqueue_valid && !enqueue_eop) open_valid <= 1'b1;
      else if (enqueue_valid && enqueue_voq == open_voq) open_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    last_enqueue_voq <= {last_enqueue_voq[0], enqueue_voq};
    if (enqueue_valid && !enqueue_eop) open_voq <= enqueue_voq;
  end

  // Mark enqueues between visits, a set in the same cycle wins over the clear of a visit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touched <= '0;
      visit_valid <= 1'b0;
    end else begin
      visit_valid <= scan_visit;
      if (scan_visit) touched[8*scan_group+:8] <= '0;
      if (enqueue_valid) touched[enqueue_voq] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_visit) begin
      visit_group   <= scan_group;
      visit_touched <= touched[8*scan_group+:8];
    end
  end

  // Dormancy counts, read at the visit and written back two cycles later. The scanner comes back
  // to a group only after visiting every other one, so there is no hazard on the write.
  afa_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(8 * DORMANT_W)
  ) u_dormant (
      .clk  (clk),
      .read (scan_visit),
      .raddr(scan_group),
      .rdata(dormant_rdata),
      .write(decide_valid),
      .waddr(decide_group),
      .wdata(dormant_new)
  );

  // Register the visit's counts, E and surplus from the status build
  always_ff @(posedge clk) begin
    if (!rst_n) decide_valid <= 1'b0;
    else decide_valid <= visit_valid;
  end

  always_ff @(posedge clk) begin
    decide_group <= visit_group;
    decide_touched <= visit_touched;
    decide_built <= build_done;
    decide_surplus <= build_surplus;
    decide_enqueued <= build_enqueued;
    decide_rdata <= dormant_rdata;
  end

  // E was read at the visit, so an enqueue from the visit to this cycle keeps the VOQ's credit
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic [VOQ_IW-1:0] voq;
      voq = VOQ_IW'({decide_group, 3'(i)});
      dormant_old[i] = dormant_written[decide_group] ? decide_rdata[i] : '0;
      dormant_advanced[i] = (dormant_old[i] >= cfg.idle_forfeit) ? cfg.idle_forfeit :
          dormant_old[i] + 1'b1;
      dormant[i] = cfg.idle_forfeit != '0 && !decide_touched[i]
          && dormant_advanced[i] == cfg.idle_forfeit;
      recent[i] = (enqueue_valid && enqueue_voq == voq)
          || (last_enqueue_valid[0] && last_enqueue_voq[0] == voq)
          || (last_enqueue_valid[1] && last_enqueue_voq[1] == voq);
      candidate[i] = dormant[i] && decide_built && decide_surplus[i] && !recent[i]
          && !(open_valid && open_voq == voq);
    end
  end

  // Forfeit one VOQ a visit, the lowest first
  always_comb begin
    pick_found = 1'b0;
    pick_index = '0;
    for (int i = 7; i >= 0; i--) begin
      if (candidate[i]) begin
        pick_found = 1'b1;
        pick_index = 3'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      served[i]   = decide_built && (!candidate[i] || pick_index == 3'(i));
      deferred[i] = dormant[i] && !served[i];
      if (decide_touched[i]) dormant_new[i] = '0;
      else if (dormant[i]) dormant_new[i] = deferred[i] ? cfg.idle_forfeit : '0;
      else dormant_new[i] = dormant_advanced[i];
    end
  end

  // Force the next visit's build while a VOQ could be dormant there
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
      dormant_written <= '0;
    end else if (decide_valid) begin
      dormant_written[decide_group] <= 1'b1;
      due[decide_group] <= 1'b0;
      for (int i = 0; i < 8; i++) begin
        if (cfg.idle_forfeit != '0 && {1'b0, dormant_new[i]} + 9'd1 >= {1'b0, cfg.idle_forfeit})
          due[decide_group] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) forfeit_request <= 1'b0;
    else forfeit_request <= decide_valid && pick_found;
  end

  always_ff @(posedge clk) begin
    forfeit_request_voq <= VOQ_IW'({decide_group, pick_index});
    forfeit_request_enqueued <= decide_enqueued[pick_index];
  end

  afa_req_build #(
      .SZ(SZ)
  ) u_build (
      .clk              (clk),
      .rst_n            (rst_n),
      .adapter_id       (cfg.adapter_id),
      .session          (cfg.session),
      .running          (cfg.running),
      .enqueued_write   (enqueue_valid),
      .enqueued_voq     (enqueue_voq),
      .enqueued_value   (enqueue_count),
      .credit_write     (credit_valid),
      .credit_voq       (credit_voq),
      .credit_value     (credit_count),
      .forfeited_value  (credit_forfeited),
      .build_valid      (build_valid),
      .build_group      (build_group),
      .build_dest       (group_dest[build_group]),
      .build_room       (build_room),
      .stage1_first_flow(first_flow_rdata),
      .build_done       (build_done),
      .build_done_group (build_done_group),
      .build_outstanding(build_outstanding),
      .build_enqueued   (build_enqueued),
      .build_surplus    (build_surplus),
      .status_tx        (status_tx),
      .status_sent      (status_sent)
  );

  // Export the group table and the forfeit requests
  always_comb begin
    group.valid = '0;
    group.dest  = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group.valid[g] = group_valid[g];
      group.dest[g]  = group_dest[g];
    end
  end

  assign group.forfeit_valid = forfeit_request;
  assign group.forfeit_voq = VOQ_W'(forfeit_request_voq);
  assign group.forfeit_enqueued = forfeit_request_enqueued;

  // Count cells and raise events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_sent_count <= '0;
      priority_sent_count <= '0;
      early_sent_count <= '0;
      forfeit_requests_count <= '0;
      forfeits_deferred_count <= '0;
      events <= '0;
    end else begin
      if (status_sent) status_sent_count <= status_sent_count + 1'b1;
      if (forfeit_request) forfeit_requests_count <= forfeit_requests_count + 1'b1;
      if (decide_valid)
        forfeits_deferred_count <= forfeits_deferred_count + REG_DATA_W'($countones(deferred));
      if (build_valid && build_from_priority) begin
        if (priority_early[priority_read]) early_sent_count <= early_sent_count + 1'b1;
        else priority_sent_count <= priority_sent_count + 1'b1;
      end
      events <= '0;
      events[EVENT_PRIORITY_FULL] <= priority_dropped;
    end
  end

  // Serve the register window
  logic group_access;
  logic [GROUP_IW-1:0] access_group;

  assign group_access = regs.addr[15:12] == TABLE_GROUP && regs.addr[11:0] < 12'(GROUPS);
  assign access_group = GROUP_IW'(regs.addr[11:0]);

  // A build reads the first flow when the status is sent. A register read takes the read port in a
  // cycle of its own, one cycle after the request and from a flop, to keep the register bus out of
  // the scan and priority pops.
  assign group_read = regs.req && !regs.ack && !regs.write && group_access;
  assign group_read_steal = group_read_armed && !group_read_issued;
  assign first_flow_read = build_valid || group_read_steal;
  assign first_flow_raddr = group_read_steal ? access_group : build_group;
  assign first_flow_write = regs.req && !regs.ack && regs.write && group_access;

  afa_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(FLOW_W)
  ) u_first_flow (
      .clk  (clk),
      .read (first_flow_read),
      .raddr(first_flow_raddr),
      .rdata(first_flow_rdata),
      .write(first_flow_write),
      .waddr(access_group),
      .wdata(regs.wdata[19:9])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.rdata <= '0;
      group_valid <= '0;
      group_dest <= '0;
      first_flow_set <= '0;
      group_read_armed <= 1'b0;
      group_read_issued <= 1'b0;
      status_step <= STATUS_STEP_RESET;
      status_gap <= STATUS_GAP_RESET;
    end else begin
      regs.ack <= regs.req && !regs.ack && (!group_read || group_read_issued);
      group_read_armed <= group_read && !group_read_armed && !group_read_issued;
      group_read_issued <= group_read_steal;
      if (regs.req && !regs.ack) begin
        regs.rdata <= '0;
        if (regs.write) begin
          if (group_access) begin
            group_valid[access_group] <= regs.wdata[0];
            group_dest[access_group] <= regs.wdata[8:1];
            first_flow_set[access_group] <= 1'b1;
          end else if (regs.addr == ADDR_STATUS_STEP) begin
            status_step <= regs.wdata[STEP_W-1:0];
          end else if (regs.addr == ADDR_STATUS_GAP) begin
            status_gap <= regs.wdata[GAP_W-1:0];
          end
        end else if (group_access) begin
          // Read the first flow as 0 until written after reset, because the RAM is not cleared
          regs.rdata <= REG_DATA_W'({
            first_flow_set[access_group] ? first_flow_rdata : FLOW_W'(0),
            group_dest[access_group],
            group_valid[access_group]
          });
        end else if (regs.addr == ADDR_STATUS_SENT) begin
          regs.rdata <= status_sent_count;
        end else if (regs.addr == ADDR_PRIORITY_SENT) begin
          regs.rdata <= priority_sent_count;
        end else if (regs.addr == ADDR_FORFEIT_REQUESTS) begin
          regs.rdata <= forfeit_requests_count;
        end else if (regs.addr == ADDR_FORFEITS_DEFERRED) begin
          regs.rdata <= forfeits_deferred_count;
        end else if (regs.addr == ADDR_EARLY_SENT) begin
          regs.rdata <= early_sent_count;
        end else if (regs.addr == ADDR_STATUS_STEP) begin
          regs.rdata <= REG_DATA_W'(status_step);
        end else if (regs.addr == ADDR_STATUS_GAP) begin
          regs.rdata <= REG_DATA_W'(status_gap);
        end
      end
    end
  end

endmodule
