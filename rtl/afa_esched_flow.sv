// Egress flow table, status updates and grant updates

module afa_esched_flow
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned LIST_W = $clog2(SZ.ports * SZ.classes)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                [     IDLE_W-1:0]               idle_budget,
    input  logic                [    STAMP_W-1:0]               stamp,
    input  logic                [    STAMP_W-1:0]               resend_wait,
    input  logic                [SZ.adapters-1:0]               reachable,
    input  logic                                                status_valid,
    output logic                                                status_ready,
    input  afa_status_cell_t                                    status_cell,
    input  logic                                                lane_room,
    input  logic                                                cell_room,
    input  logic                                                pick_valid,
    input  logic                [     FLOW_W-1:0]               pick_flow,
    output logic                [      BANKS-1:0]               lane_push,
    output logic                [      BANKS-1:0][  FLOW_W-1:0] lane_flow,
    output logic                [      BANKS-1:0][  LIST_W-1:0] lane_list,
    output logic                                                reappend,
    output logic                [     FLOW_W-1:0]               reappend_flow,
    output logic                [     LIST_W-1:0]               reappend_list,
    output logic                                                bundle_valid,
    output logic                                                resend_backlog,
    output afa_credit_bundle_t                                  bundle,
    output logic                                                sweep_done,
    output logic                [            3:0]               adoptions,
    output logic                [            3:0]               resends,
    output logic                                                granted,
           afa_police_if.source                                 police,
    output logic                                                cut,
    input  logic                                                cut_allowed,
    output logic                                                cut_grant,
    output logic                                                held,
    output logic                [     IDLE_W-1:0]               idle_level,
    output logic                                                refund_valid,
    output logic                [            5:0]               refund_units,
    output logic                [      BANKS-1:0]               charge_valid,
    output logic                [      BANKS-1:0][  PORT_W-1:0] charge_port,
    output logic                [      BANKS-1:0][CHARGE_W-1:0] charge_units,
    input  logic                                                flow_start,
    input  logic                                                flow_write,
    input  logic                [     FLOW_W-1:0]               flow_index,
    input  logic                [           27:0]               flow_wdata,
    output logic                                                flow_done,
    output logic                [           31:0]               flow_rdata
);

  localparam int unsigned FLOWS = SZ.flows;
  localparam int unsigned ROWS = FLOWS / BANKS;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned CANDIDATES = 3;
  localparam logic [1:0] AS_READ = 2'd0;
  localparam logic [1:0] AS_RAISED = 2'd1;
  localparam logic [1:0] AS_ADOPTED = 2'd2;
  localparam int unsigned RESEND_COUNT_W = $clog2(RESEND_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [COUNT_W-1:0] requested;
    logic [COUNT_W-1:0] granted;
  } counts_t;

  // Flags by bank and row, kept in flops so reset clears them. A status lane only carries flows
  // of its own bank, so it reads one row of one bank.
  logic [BANKS-1:0][ROWS-1:0] flow_valid;
  logic [BANKS-1:0][ROWS-1:0] flow_synced;
  logic [BANKS-1:0][ROWS-1:0] in_list;

  // Sweep and register access
  logic [ROW_W-1:0] sweep_row;
  logic flow_pending;
  logic flow_read_issued;
  logic config_read_reg;

  // Bank ports
  logic accept;
  logic resend_room;
  logic [BANKS-1:0][FLOW_W-4:0] status_row;
  logic [BANKS-1:0] pick_read;
  logic [ROW_W-1:0] pick_row;
  logic [BANKS-1:0][ROW_W-1:0] config_row;
  afa_flow_config_t [BANKS-1:0] config_rdata;
  afa_flow_config_t [BANKS-1:0] pick_config;
  logic [BANKS-1:0] state_write;
  logic [BANKS-1:0][ROW_W-1:0] write_row;
  afa_flow_state_t [BANKS-1:0] state_wdata;
  logic [BANKS-1:0] grant_write;
  afa_flow_state_t [BANKS-1:0] status_current;
  afa_flow_state_t [BANKS-1:0] pick_current;
  logic [BANKS-1:0] grant_forward;
  afa_flow_state_t [BANKS-1:0] current;

  // Status stage
  logic apply_valid;
  logic [ADAPTER_W-1:0] apply_source;
  logic [SESSION_W-1:0] apply_session;
  afa_status_entry_t [BANKS-1:0] apply_entry;
  logic [BANKS-1:0] lane_ok;
  logic [BANKS-1:0] lane_adopt;
  logic [BANKS-1:0] lane_raise;
  logic [BANKS-1:0] lane_resend;
  logic [BANKS-1:0] lane_listed;
  logic [BANKS-1:0][FLOW_W-4:0] apply_row;
  logic [BANKS-1:0][FLOW_W-1:0] apply_flow;
  afa_flow_state_t [BANKS-1:0] applied;
  logic apply_reachable;
  logic [STAMP_W-1:0] apply_wait;
  afa_trip_pending_t apply_pending;
  logic [BANKS-1:0] sample_seen;
  logic [BANKS-1:0][TRIP_W-1:0] sample_steps;

  // Resend stage and queue
  logic [BANKS-1:0] resend_valid;
  logic [ADAPTER_W-1:0] resend_source;
  logic [SESSION_W-1:0] resend_session;
  logic [BANKS-1:0][VOQ_W-1:0] resend_voq;
  logic [BANKS-1:0][COUNT_W-1:0] resend_granted;
  afa_credit_bundle_t resend_bundle;
  logic resend_queued;
  logic resend_pop;
  afa_credit_bundle_t resend_head;
  logic [RESEND_COUNT_W-1:0] resend_count;

  // Grant stages
  logic decide_valid;
  logic [FLOW_W-1:0] decide_flow;
  logic [2:0] decide_bank;
  logic [ROW_W-1:0] decide_row;
  afa_flow_state_t decide_state;
  afa_status_entry_t decide_entry;
  logic decide_hit;
  logic [1:0] choice;
  logic [CANDIDATES-1:0][COUNT_W-1:0] option_requested;
  logic [CANDIDATES-1:0][COUNT_W-1:0] option_granted;
  logic [CANDIDATES-1:0] option_newer;
  logic [CANDIDATES-1:0][COUNT_W-1:0] option_over;
  logic [CANDIDATES-1:0] option_over_idle;
  logic [CANDIDATES-1:0] option_cut;
  logic [CANDIDATES-1:0][COUNT_W-1:0] option_ahead;
  logic [CANDIDATES-1:0] option_more;
  logic [CANDIDATES-1:0][COUNT_W-1:0] option_plus;
  logic decide_newer;
  logic [COUNT_W-1:0] over;
  logic over_idle;
  logic decide_ok;
  logic decide_cut;
  logic decide_hold;
  logic [COUNT_W-1:0] decide_ahead;
  logic decide_more;
  logic [COUNT_W-1:0] decide_plus;
  afa_flow_state_t decide_next;
  logic [IDLE_W-1:0] headroom;
  logic [IDLE_W-1:0] room;
  logic [IDLE_W-1:0] decide_idle;
  logic [IDLE_W-1:0] grant_idle;
  logic [IDLE_W-1:0] budget_limit;
  logic grant_valid;
  logic [FLOW_W-1:0] grant_flow;
  logic [2:0] grant_bank;
  logic [ROW_W-1:0] grant_row;
  logic grant_ok;
  logic grant_cut;
  logic grant_held;
  logic grant_live;
  logic grant_more;
  logic [COUNT_W-1:0] grant_plus;
  logic [5:0] decide_refund;
  logic [5:0] grant_refund;
  afa_flow_state_t grant_state;
  afa_flow_config_t grant_config;
  afa_flow_state_t grant_next;

  // Idle credit accounting
  logic [BANKS-1:0] idle_write;
  counts_t [BANKS-1:0] idle_old;
  counts_t [BANKS-1:0] idle_new;
  logic [BANKS-1:0][IDLE_W-1:0] idle_delta;
  logic [3:0][IDLE_W-1:0] idle_pair;
  logic [IDLE_W-1:0] idle_sum;
  logic [IDLE_W-1:0] idle_total;

  function automatic logic [ROW_W-1:0] row_of(input logic [FLOW_W-1:0] flow);
    return ROW_W'(flow >> 3);
  endfunction

  function automatic logic reaches(input logic [SZ.adapters-1:0] vector,
                                   input logic [ADAPTER_W-1:0] source);
    return 32'(source) < SZ.adapters && vector[source];
  endfunction

  // Clear the state rows after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_row  <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == ROW_W'(ROWS - 1)) sweep_done <= 1'b1;
    end
  end

  // Take a status in every cycle, beside picks and grants. Only a full lane of the lists or a
  // resend queue without room for the statuses in flight holds one back.
  assign resend_room = resend_count <= RESEND_COUNT_W'(RESEND_QUEUE_DEPTH - 3);
  assign status_ready = sweep_done && lane_room && resend_room;
  assign accept = status_valid && status_ready;
  assign config_read_reg = flow_pending && !flow_write && !flow_read_issued && !pick_valid;
  assign pick_row = row_of(pick_flow);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [3:0] distance;
    logic [2:0] offset;
    logic config_write;

    // Step to the next row when the bank comes before the first flow. The low bits of a lane's
    // flow are its bank number, so only the row needs an adder.
    assign distance = 4'(b) - {1'b0, status_cell.first_flow[2:0]};
    assign offset = distance[2:0];
    assign status_row[b] = status_cell.first_flow[FLOW_W-1:3] + (FLOW_W - 3)'(distance[3]);

    assign pick_read[b] = pick_valid && pick_flow[2:0] == 3'(b);
    assign config_row[b] = pick_valid ? pick_row : row_of(flow_index);
    assign config_write = flow_pending && flow_write && flow_index[2:0] == 3'(b);

    afa_esched_bank #(
        .ROWS(ROWS)
    ) u_state (
        .clk         (clk),
        .rst_n       (rst_n),
        .status_read (accept),
        .status_raddr(ROW_W'(status_row[b])),
        .status_rdata(status_current[b]),
        .pick_read   (pick_read[b]),
        .pick_raddr  (pick_row),
        .pick_rdata  (pick_current[b]),
        .status_write(state_write[b]),
        .status_waddr(write_row[b]),
        .status_wdata(state_wdata[b]),
        .grant_write (grant_write[b]),
        .grant_waddr (grant_row),
        .grant_wdata (grant_next)
    );

    // Configuration in two copies written together, one for the status lanes and one for the
    // pick and the register port
    afa_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(afa_flow_config_t))
    ) u_config (
        .clk  (clk),
        .read (accept),
        .raddr(ROW_W'(status_row[b])),
        .rdata(config_rdata[b]),
        .write(config_write),
        .waddr(row_of(flow_index)),
        .wdata(afa_flow_config_t'(flow_wdata[27:1]))
    );

    afa_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(afa_flow_config_t))
    ) u_pick_config (
        .clk  (clk),
        .read (pick_read[b] || (config_read_reg && flow_index[2:0] == 3'(b))),
        .raddr(config_row[b]),
        .rdata(pick_config[b]),
        .write(config_write),
        .waddr(row_of(flow_index)),
        .wdata(afa_flow_config_t'(flow_wdata[27:1]))
    );

    // Line up the status entries with the banks as they are taken. In the apply stage one offset
    // selected the entries of every bank, and its fanout reached the credit cell queue.
    always_ff @(posedge clk) begin
      if (accept) begin
        apply_row[b]   <= status_row[b];
        apply_entry[b] <= status_cell.entry[offset];
      end
    end

    assign apply_flow[b] = {apply_row[b], 3'(b)};

    // A grant written in the apply cycle comes first, so the status applies on the granted word
    assign grant_forward[b] = grant_live && grant_bank == 3'(b) && grant_row == ROW_W'(apply_row[b]);
    assign current[b] = grant_forward[b] ? grant_next : status_current[b];
  end

  // Register access to the flow entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_pending     <= 1'b0;
      flow_read_issued <= 1'b0;
      flow_done        <= 1'b0;
      flow_rdata       <= '0;
    end else begin
      flow_done <= 1'b0;
      if (flow_start) flow_pending <= 1'b1;
      if (flow_pending) begin
        if (flow_write) begin
          flow_pending <= 1'b0;
          flow_done    <= 1'b1;
        end else if (flow_read_issued) begin
          flow_pending <= 1'b0;
          flow_read_issued <= 1'b0;
          flow_done <= 1'b1;
          flow_rdata <= {
            4'd0, pick_config[flow_index[2:0]], flow_valid[flow_index[2:0]][row_of(flow_index)]
          };
        end else if (config_read_reg) begin
          flow_read_issued <= 1'b1;
        end
      end
    end
  end

  // Status stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) apply_valid <= 1'b0;
    else apply_valid <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      apply_source    <= status_cell.source;
      apply_session   <= status_cell.session;
      apply_reachable <= reaches(reachable, status_cell.source);
    end
  end

  afa_esched_trip #(
      .SOURCES(SZ.adapters)
  ) u_trip (
      .clk          (clk),
      .rst_n        (rst_n),
      .resend_wait  (resend_wait),
      .lookup       (accept),
      .lookup_source(status_cell.source),
      .wait_steps   (apply_wait),
      .pending      (apply_pending),
      .sample_valid (apply_valid),
      .sample_source(apply_source),
      .sample_seen  (sample_seen),
      .sample_steps (sample_steps)
  );

  // Apply one status entry per bank
  for (genvar b = 0; b < BANKS; b++) begin : g_apply
    logic leaving;

    assign lane_ok[b] = apply_valid && (32'(apply_flow[b]) < FLOWS) &&
        flow_valid[b][ROW_W'(apply_row[b])] && config_rdata[b].source == apply_source;

    // A flow that its grant takes off the list in this cycle is listed again by the status
    assign leaving = grant_valid && !reappend && grant_bank == 3'(b) &&
        grant_row == ROW_W'(apply_row[b]);
    assign lane_listed[b] = in_list[b][ROW_W'(apply_row[b])] && !leaving;

    afa_esched_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .stamp       (stamp),
        .lane_valid  (lane_ok[b]),
        .entry       (apply_entry[b]),
        .session     (apply_session),
        .reachable   (apply_reachable),
        .wait_steps  (apply_wait),
        .pending     (apply_pending),
        .synced      (flow_synced[b][ROW_W'(apply_row[b])]),
        .listed      (lane_listed[b]),
        .current     (current[b]),
        .port        (config_rdata[b].port),
        .adopt       (lane_adopt[b]),
        .raise       (lane_raise[b]),
        .resend      (lane_resend[b]),
        .sample_seen (sample_seen[b]),
        .sample_steps(sample_steps[b]),
        .applied     (applied[b]),
        .push        (lane_push[b]),
        .charge_valid(charge_valid[b]),
        .charge_port (charge_port[b]),
        .charge_units(charge_units[b])
    );

    assign lane_flow[b] = apply_flow[b];
    assign lane_list[b] = LIST_W'({config_rdata[b].port, config_rdata[b].tclass});
  end

  // Grant decision, one cycle after the pick read the flow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
      grant_valid  <= 1'b0;
    end else begin
      decide_valid <= pick_valid;
      grant_valid  <= decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) decide_flow <= pick_flow;
  end

  assign decide_bank  = decide_flow[2:0];
  assign decide_row   = row_of(decide_flow);
  assign decide_state = pick_current[decide_bank];
  assign decide_entry = apply_entry[decide_bank];

  // A status applied to the flow in the decision cycle comes first. The decision is worked out
  // on the counts as read, as raised by the status and as adopted from it, and the status lane
  // chooses one late.
  assign decide_hit   = lane_ok[decide_bank] && ROW_W'(apply_row[decide_bank]) == decide_row;

  always_comb begin
    choice = AS_READ;
    if (decide_hit && lane_adopt[decide_bank]) choice = AS_ADOPTED;
    else if (decide_hit && lane_raise[decide_bank]) choice = AS_RAISED;
  end

  assign option_requested[AS_READ] = decide_state.requested;
  assign option_granted[AS_READ] = decide_state.granted;
  assign option_requested[AS_RAISED] = decide_entry.enqueued;
  assign option_granted[AS_RAISED] = decide_state.granted;
  assign option_requested[AS_ADOPTED] = decide_entry.enqueued;
  assign option_granted[AS_ADOPTED] = decide_entry.credit;

  // Cut the credit to R - G when its idle part would pass the budget. The headroom already
  // counts every grant decided two or more cycles ago, and the grant of the previous cycle is
  // taken off here, so closely spaced grants cannot pass the budget together.
  assign room = (headroom > grant_idle) ? headroom - grant_idle : '0;

  for (genvar k = 0; k < CANDIDATES; k++) begin : g_option
    assign option_newer[k] = count_newer(option_requested[k], option_granted[k]);
    assign option_over[k] = option_granted[k] - option_requested[k] + COUNT_W'(CREDIT_UNITS);
    assign option_over_idle[k] = (option_over[k] != '0) && !option_over[k][COUNT_W-1];
    assign option_cut[k] = option_over_idle[k] && (IDLE_W'(option_over[k]) > room);
    assign option_ahead[k] = option_requested[k] - option_granted[k];
    assign option_more[k] = count_newer(
        option_requested[k], option_granted[k] + COUNT_W'(CREDIT_UNITS)
    );
    assign option_plus[k] = option_granted[k] + COUNT_W'(CREDIT_UNITS);
  end

  assign decide_newer = option_newer[choice];
  assign over = option_over[choice];
  assign over_idle = option_over_idle[choice];
  assign decide_cut = option_cut[choice];
  assign decide_ahead = option_ahead[choice];
  assign decide_more = option_more[choice];
  assign decide_plus = option_plus[choice];
  assign decide_next = decide_hit ? applied[decide_bank] : decide_state;

  // Grant only to a source the control lane can reach now, so no credit is counted that cannot
  // leave
  assign decide_ok = decide_valid && flow_valid[decide_bank][decide_row] && decide_newer && reaches(
      reachable, pick_config[decide_bank].source
  );

  assign decide_idle = (decide_ok && over_idle && !decide_cut) ?
      IDLE_W'(over) + IDLE_W'(MAX_PKT_UNITS) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_limit <= '0;
      headroom <= '0;
      grant_idle <= '0;
    end else begin
      budget_limit <= (idle_budget > IDLE_W'(MAX_PKT_UNITS)) ?
          idle_budget - IDLE_W'(MAX_PKT_UNITS) : '0;
      if (idle_total + grant_idle >= budget_limit) headroom <= '0;
      else headroom <= budget_limit - idle_total - grant_idle;
      grant_idle <= decide_valid ? decide_idle : '0;
    end
  end

  // Hold a cut grant while the port has no cut token. The flow goes to the back of its list and
  // the port waits for its next token, so held flows take the tokens in list order and a flow
  // that keeps asking for a few units cannot starve another.
  assign decide_hold = decide_cut && !cut_allowed;

  // Charge a grant for the requested part only, the pick took a whole credit
  assign decide_refund = (!decide_ok || decide_hold) ? 6'(CREDIT_UNITS) :
      (decide_ahead >= COUNT_W'(CREDIT_UNITS)) ? '0 : 6'(CREDIT_UNITS) - 6'(decide_ahead);

  always_ff @(posedge clk) begin
    grant_flow <= decide_flow;
    grant_refund <= decide_refund;
    grant_ok <= decide_ok && !decide_hold;
    grant_held <= decide_ok && decide_hold;
    grant_cut <= decide_cut;
    grant_config <= pick_config[decide_bank];
    grant_state <= decide_next;
    grant_more <= decide_more;
    grant_plus <= decide_plus;
  end

  assign grant_bank = grant_flow[2:0];
  assign grant_row  = row_of(grant_flow);

  // A grant becomes the probe when no older credit is awaited. G + 32 was added in the decision
  // stage, because a status in this cycle reads the word.
  always_comb begin
    grant_next = grant_state;
    grant_next.granted = grant_cut ? grant_state.requested : grant_plus;
    grant_next.grant_time = stamp;
    if (!grant_state.armed) begin
      grant_next.armed = 1'b1;
      grant_next.probe = grant_next.granted;
      grant_next.probe_time = stamp;
    end
  end

  // Whether the flow stays backlogged is worked out a cycle early, because reappend runs into
  // the list tails and the link RAM address in the list block
  assign grant_live = grant_valid && grant_ok;
  assign cut_grant = grant_live && grant_cut;
  assign held = grant_valid && grant_held;
  assign reappend = (grant_live && !grant_cut && grant_more) || held;
  assign reappend_flow = grant_flow;
  assign reappend_list = LIST_W'({grant_config.port, grant_config.tclass});

  // Write back the status and the grant through their own ports
  for (genvar b = 0; b < BANKS; b++) begin : g_write
    assign grant_write[b] = grant_live && grant_bank == 3'(b);

    always_comb begin
      if (!sweep_done) begin
        state_write[b] = 1'b1;
        write_row[b]   = sweep_row;
        state_wdata[b] = '0;
      end else begin
        state_write[b] = lane_ok[b];
        write_row[b]   = ROW_W'(apply_row[b]);
        state_wdata[b] = applied[b];
      end
    end

    // A grant's own change of the sum is counted by grant_idle
    always_ff @(posedge clk) begin
      if (!rst_n) idle_write[b] <= 1'b0;
      else idle_write[b] <= sweep_done && lane_ok[b];
    end

    always_ff @(posedge clk) begin
      idle_old[b] <= '{current[b].requested, current[b].granted};
      idle_new[b] <= '{applied[b].requested, applied[b].granted};
    end
  end

  // Register resends before they queue. The resend rule ends a long path from the flow read.
  always_ff @(posedge clk) begin
    if (!rst_n) resend_valid <= '0;
    else resend_valid <= lane_resend;
  end

  always_ff @(posedge clk) begin
    if (apply_valid) begin
      resend_source  <= apply_source;
      resend_session <= apply_session;
      for (int b = 0; b < BANKS; b++) begin
        resend_voq[b]     <= config_rdata[b].voq;
        resend_granted[b] <= applied[b].granted;
      end
    end
  end

  assign resend_bundle = '{
          source: resend_source,
          session: resend_session,
          valid: resend_valid,
          voq: resend_voq,
          granted: resend_granted
      };

  // Resends wait for a cycle without a grant entry, because both use the bank positions of one
  // cell. Picks stop while two bundles wait, so a cycle without a grant follows two cycles later.
  afa_ebuf_fifo #(
      .DEPTH(RESEND_QUEUE_DEPTH),
      .WIDTH($bits(afa_credit_bundle_t))
  ) u_resend (
      .clk  (clk),
      .rst_n(rst_n),
      .push (|resend_valid),
      .wdata(resend_bundle),
      .pop  (resend_pop),
      .valid(resend_queued),
      .rdata(resend_head),
      .count(resend_count)
  );

  assign resend_pop = resend_queued && !grant_live && cell_room;
  assign resend_backlog = resend_count >= RESEND_COUNT_W'(2);

  // Credit entries, a grant at the bank position of its flow or the resends of one status
  always_comb begin
    bundle = '0;
    if (grant_live) begin
      bundle.source = grant_config.source;
      bundle.session = grant_state.session;
      bundle.valid[grant_bank] = 1'b1;
      bundle.voq[grant_bank] = grant_config.voq;
      bundle.granted[grant_bank] = grant_next.granted;
    end else if (resend_pop) begin
      bundle = resend_head;
    end
  end

  assign bundle_valid = |bundle.valid;

  // Shaper returns
  assign refund_valid = grant_valid;
  assign refund_units = grant_refund;

  // Flow flags, each bank written by its own status lane, the grant and the register port. A
  // status lists a flow that its grant takes off in the same cycle, so the status mark comes
  // after the grant's, and the register write comes last so it wins over both.
  for (genvar b = 0; b < BANKS; b++) begin : g_flag
    logic grant_leave;
    logic register_write;

    assign grant_leave = grant_valid && !reappend && grant_bank == 3'(b);
    assign register_write = flow_pending && flow_write && flow_index[2:0] == 3'(b);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flow_valid[b]  <= '0;
        flow_synced[b] <= '0;
        in_list[b]     <= '0;
      end else begin
        if (lane_adopt[b]) flow_synced[b][ROW_W'(apply_row[b])] <= 1'b1;
        if (grant_leave) in_list[b][grant_row] <= 1'b0;
        if (lane_push[b]) in_list[b][ROW_W'(apply_row[b])] <= 1'b1;
        if (register_write) begin
          flow_valid[b][row_of(flow_index)]  <= flow_wdata[0];
          flow_synced[b][row_of(flow_index)] <= 1'b0;
        end
      end
    end
  end

  // Sum the status changes over three stages, grants join in one
  for (genvar b = 0; b < BANKS; b++) begin : g_idle
    always_ff @(posedge clk) begin
      if (!rst_n) idle_delta[b] <= '0;
      else if (idle_write[b]) begin
        idle_delta[b] <= idle_of(idle_new[b].requested, idle_new[b].granted) -
            idle_of(idle_old[b].requested, idle_old[b].granted);
      end else idle_delta[b] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_pair  <= '0;
      idle_sum   <= '0;
      idle_total <= '0;
    end else begin
      for (int i = 0; i < 4; i++) idle_pair[i] <= idle_delta[2*i] + idle_delta[2*i+1];
      idle_sum   <= idle_pair[0] + idle_pair[1] + idle_pair[2] + idle_pair[3];
      idle_total <= idle_total + idle_sum + grant_idle;
    end
  end

  assign idle_level = idle_total;

  // Report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adoptions           <= '0;
      resends             <= '0;
      granted             <= 1'b0;
      cut                 <= 1'b0;
      police.grant        <= 1'b0;
      police.adopt        <= '0;
      police.config_write <= 1'b0;
    end else begin
      adoptions           <= 4'($countones(lane_adopt));
      resends             <= resend_pop ? 4'($countones(resend_head.valid)) : '0;
      granted             <= grant_live;
      cut                 <= grant_live && grant_cut;
      police.grant        <= grant_live;
      police.adopt        <= sweep_done ? lane_adopt : '0;
      police.config_write <= flow_pending && flow_write;
    end
  end

  // Report grants, adoptions and FLOW writes to the egress admission
  always_ff @(posedge clk) begin
    police.grant_flow <= grant_flow;
    police.grant_units <= grant_cut ? 6'(grant_state.requested - grant_state.granted) :
        6'(CREDIT_UNITS);
    police.adopt_flow <= apply_flow;
    police.config_flow <= flow_index;
    police.config_valid <= flow_wdata[0];
    police.config_source <= flow_wdata[8:1];
    police.config_port <= flow_wdata[24:20];
    police.config_class <= flow_wdata[27:25];
  end

endmodule
