// Ingress scheduler packets in progress and dequeue issue

module afa_isched_slots
  import afa_pkg::*;
  import afa_isched_pkg::*;
#(
    parameter  afa_size_t   SZ     = SIZE_FULL,
    parameter  int unsigned EOPS_W = 16,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs),
    localparam int unsigned GROUPS = SZ.voqs / 8
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0][3:0] class_weight,
    input logic [3:0] mc_weight,
    input logic [15:0] mc_settle_cycles,

    // Multicast enqueue events
    input logic       mc_event_valid,
    input logic [2:0] mc_event_class,
    input logic       mc_event_eop,

    afa_pick_if.scheduler pick,
    afa_deq_if.source deq,
    afa_group_if.user group,
    input logic [255:0] reachable,
    input logic [255:0] dest_aged,
    input logic [SZ.voqs-1:0] stream_waiting,

    // Slot allocation
    input  logic                               alloc_valid,
    input  logic             [     VOQ_IW-1:0] alloc_voq,
    input  logic             [  ADAPTER_W-1:0] alloc_dest,
    input  logic             [    COUNT_W-1:0] alloc_dequeued,
    input  logic             [     EOPS_W-1:0] alloc_deq_eops,
    input  logic             [    COUNT_W-1:0] alloc_enqueued,
    input  logic             [     EOPS_W-1:0] alloc_enq_eops,
    input  logic                               alloc_known,
    input  logic             [PKT_UNITS_W-1:0] alloc_units,
    input  afa_isched_ring_t                   alloc_ring,
    input  logic             [    COUNT_W-1:0] alloc_credit,
    output logic                               alloc_accept,

    // Arrivals, credits and announcements
    input logic                   arrive_valid,
    input logic [     VOQ_IW-1:0] arrive_voq,
    input logic                   arrive_eop,
    input logic [PKT_UNITS_W-1:0] arrive_units,
    input logic [    COUNT_W-1:0] arrive_enqueued,
    input logic [     EOPS_W-1:0] arrive_eops,
    input logic                   arrive_ahead,
    input logic                   credit_write_valid,
    input logic [     VOQ_IW-1:0] credit_write_voq,
    input logic [    COUNT_W-1:0] credit_write_value,
    input logic                   head_valid,
    input logic                   head_mcast,
    input logic [     VOQ_IW-1:0] head_voq,
    input logic [PKT_UNITS_W-1:0] head_units,
    input logic [ MC_GROUP_W-1:0] head_group,
    input logic [PKT_COUNT_W-1:0] head_number,

    // Flush operation
    input  logic               flush_op_valid,
    input  logic [ VOQ_IW-1:0] flush_op_voq,
    input  logic [COUNT_W-1:0] flush_op_enqueued,
    input  logic [ EOPS_W-1:0] flush_op_eops,
    output logic               flush_slot_busy,

    // Retire and flush completion
    output logic                 retire_valid,
    output logic [   VOQ_IW-1:0] retire_voq,
    output logic [ADAPTER_W-1:0] retire_dest,
    output logic                 retire_more,
    output logic                 retire_empty,
    output logic                 flush_done_valid,
    output logic [   VOQ_IW-1:0] flush_done_voq,
    output logic [  COUNT_W-1:0] flush_done_enqueued,
    output logic                 flush_done_more,

    // Dequeued count table
    input  logic               lookup_read,
    input  logic [ VOQ_IW-1:0] lookup_voq,
    output logic [COUNT_W-1:0] lookup_dequeued,
    output logic [ EOPS_W-1:0] lookup_eops,
    output logic               last_write_valid,
    output logic [ VOQ_IW-1:0] last_write_voq,
    output logic [COUNT_W-1:0] last_write_dequeued,
    output logic [ EOPS_W-1:0] last_write_eops,

    output logic cell_sent,
    output logic cell_abandoned,
    output logic abandon_started,
    output logic voq_flushed
);

  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_IW = $clog2(SLOTS);
  localparam int unsigned CELLS_W = 6;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned ENTRY_W = COUNT_W + EOPS_W;
  localparam logic [COUNT_W-1:0] FULL_CELL_UNITS = COUNT_W'(CELL_BYTES / UNIT_BYTES);
  localparam int unsigned NEED_W = PKT_UNITS_W + 1;

  typedef struct packed {
    logic                 valid;
    logic                 abandon;
    logic [VOQ_IW-1:0]    voq;
    logic [ADAPTER_W-1:0] dest;
    logic [COUNT_W-1:0]   dequeued;
    logic [EOPS_W-1:0]    deq_eops;
    logic [COUNT_W-1:0]   enqueued;
    logic [EOPS_W-1:0]    enq_eops;
    logic                 known;
    logic [CELLS_W-1:0]   total;
    logic [2:0]           last_units;
    logic [CELLS_W-1:0]   sent;
    logic                 between;
    logic [COUNT_W-1:0]   credit;
    afa_isched_ring_t     ring;
  } slot_t;

  typedef struct packed {
    afa_deq_op_e       op;
    logic              mcast;
    logic [VOQ_IW-1:0] voq;
    logic [LINK_W-1:0] link;
    logic              walk;
    logic              by_buffer;
    logic [IBUF_W-1:0] buffer;
  } deq_entry_t;

  typedef enum logic [2:0] {
    ISSUE_NONE,
    ISSUE_FLUSH,
    ISSUE_FLUSH_DONE,
    ISSUE_KILL,
    ISSUE_FREE,
    ISSUE_UNICAST,
    ISSUE_MCAST
  } issue_e;

  slot_t [SLOTS-1:0] slot;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic [SLOTS-1:0] check_valid;
  logic [SLOTS-1:0][VOQ_IW-1:0] check_voq;
  logic [SLOTS-1:0][ADAPTER_W-1:0] check_dest;
  logic [SLOTS-1:0] check_known_twice;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot status
  logic [SLOTS-1:0] slot_available;
  logic [SLOTS-1:0] slot_next_ok;
  logic [SLOTS-1:0] slot_eop;
  logic [SLOTS-1:0] slot_send_ok;
  logic [SLOTS-1:0] slot_free_ok;
  logic [SLOTS-1:0] slot_kill;
  logic [SLOTS-1:0] slot_unreachable;
  logic [SLOTS-1:0] slot_live;
  logic flush_conflict;

  // Next packet of each slot's VOQ
  logic [SLOTS-1:0][EOPS_W-1:0] look_index;
  logic [SLOTS-1:0][EOPS_W-1:0] look_complete;
  afa_isched_ring_t [SLOTS-1:0] ring_next;
  logic [SLOTS-1:0] look_known;
  logic [SLOTS-1:0][PKT_UNITS_W-1:0] look_units;
  logic [SLOTS-1:0] look_arrival;
  logic [SLOTS-1:0] take_known;
  logic [SLOTS-1:0][PKT_UNITS_W-1:0] take_units;
  logic [SLOTS-1:0][COUNT_W-1:0] margin;
  logic [SLOTS-1:0][COUNT_W-1:0] backlog;
  logic [SLOTS-1:0][2:0] spend;
  logic [SLOTS-1:0] next_present;
  logic [SLOTS-1:0] covers_next;
  logic [SLOTS-1:0] covers_maximum;
  logic [SLOTS-1:0] awaiting;
  logic [SLOTS-1:0] stream_shared;
  logic [SLOT_IW-1:0] share_index;
  logic share_found;
  logic [SLOTS-1:0] chain_ok;
  logic issue_chain;
  logic issue_retire;
  logic between_found;
  logic [SLOT_IW-1:0] between_index;
  logic [7:0] class_request;

  // Multicast lane
  logic mc_request;
  logic mc_walk;
  logic [2:0] mc_class;
  logic mc_send;
  logic mc_send_free;
  logic [IBUF_W-1:0] mc_buffer;
  logic [LINK_W-1:0] mc_link;
  logic mc_pick;

  // Issue choice
  logic deq_space;
  logic flush_held;
  logic flush_waiting;
  logic flush_report;
  logic flush_arrival_now;
  logic [VOQ_IW-1:0] flush_held_voq;
  logic [COUNT_W-1:0] flush_held_enqueued;
  logic [EOPS_W-1:0] flush_held_eops;
  logic flush_arrival;
  logic [COUNT_W-1:0] flush_enqueued;
  logic [EOPS_W-1:0] flush_eops;
  logic kill_found;
  logic [SLOT_IW-1:0] kill_index;
  logic free_found;
  logic [SLOT_IW-1:0] free_index;
  logic class_grant_valid;
  logic [2:0] class_grant;
  logic [7:0][SLOT_IW-1:0] class_index;
  logic unicast_found;
  logic [SLOT_IW-1:0] unicast_index;
  logic [SLOT_IW-1:0] slot_pointer;
  logic [1:0] lane_request;
  logic [1:0][3:0] lane_weight;
  logic lane_grant_valid;
  logic lane_grant;
  issue_e issue;
  logic [SLOT_IW-1:0] issue_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the identity and counts of the chosen slot are read here
  slot_t issue_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOTS-1:0][COUNT_W-1:0] next_dequeued;
  logic [SLOTS-1:0][EOPS_W-1:0] next_deq_eops;
  logic [COUNT_W-1:0] issue_dequeued;
  logic [EOPS_W-1:0] issue_deq_eops;
  logic [SLOT_IW-1:0] retire_index;
  logic retire_killed;
  logic retire_arrival;

  // Allocation
  logic spare_found;
  logic [SLOT_IW-1:0] spare_index;
  logic stream_busy;

  // Stage 1 and the dequeue FIFO
  logic stage1_valid;
  logic stage1_pick;
  afa_deq_op_e stage1_op;
  logic stage1_mcast;
  logic [VOQ_IW-1:0] stage1_voq;
  logic [ADAPTER_W-1:0] stage1_dest;
  logic [LINK_W-1:0] stage1_mc_link;
  logic stage1_walk;
  logic stage1_by_buffer;
  logic [IBUF_W-1:0] stage1_buffer;
  logic table_write;
  logic [VOQ_IW-1:0] table_write_voq;
  logic [COUNT_W-1:0] table_write_dequeued;
  logic [EOPS_W-1:0] table_write_eops;
  deq_entry_t [FIFO_DEPTH-1:0] fifo;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic fifo_push;
  logic fifo_pop;

  function automatic logic [2:0] last_cell_units(input logic [1:0] units_low);
    return (units_low == 2'd0) ? 3'd4 : {1'b0, units_low};
  endfunction

  function automatic logic [CELLS_W-1:0] packet_cells(input logic [PKT_UNITS_W-1:0] unit_count);
    return CELLS_W'((unit_count + PKT_UNITS_W'(3)) >> 2);
  endfunction

  // Find what each slot can do
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_available[s] = slot[s].enqueued != slot[s].dequeued;
      slot_next_ok[s] = slot[s].known || (slot[s].enq_eops == slot[s].deq_eops);
      slot_eop[s] = slot[s].known && (slot[s].sent + CELLS_W'(1) == slot[s].total);
      slot_unreachable[s] = !reachable[slot[s].dest];
      slot_live[s] = slot[s].valid && !slot[s].abandon;
      slot_kill[s] = slot[s].valid && dest_aged[slot[s].dest];
      slot_send_ok[s] = slot[s].valid && !slot[s].between && !slot[s].abandon && slot_available[s]
          && slot_next_ok[s] && pick.dest_ok[slot[s].dest];
      slot_free_ok[s] = slot[s].valid && !slot[s].between && slot[s].abandon && slot_available[s]
          && slot_next_ok[s];
    end
  end

  // Chaining
  //
  // A slot starts the next packet of its VOQ in the cycle it issues the last cell of the current
  // one, when C - Q after that cell covers the next packet's length, or a maximum packet, and no
  // other VOQ waits for the stream. The length comes from an end of packet arriving in that cycle
  // or from the slot's ring of lengths by packet number. The ring is copied at allocation and
  // written by every arrival within the lookahead and every announcement of the VOQ. The ingress
  // buffer tells each packet's length once it is within HEAD_LOOKAHEAD packets of its head, which
  // is further ahead than the round trip from an issue to the announcement it causes, so a backlog
  // of any depth keeps the ring ahead of the slot. A slot whose complete next packet is not in the
  // ring waits between packets, sending nothing, for its announcement. A waiting slot can still
  // chain a packet that arrives, and when no start is possible it retires in a cycle with no other
  // retire.

  // Look up the length of the packet being learned or the one after the current packet
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      look_index[s] = (slot[s].between || !slot[s].known) ? slot[s].deq_eops :
          slot[s].deq_eops + EOPS_W'(1);
      look_complete[s] = slot[s].enq_eops - look_index[s];
      look_known[s] = ring_hit(slot[s].ring, PKT_COUNT_W'(look_index[s]));
      look_units[s] = ring_units(slot[s].ring, look_index[s][AHEAD_W-1:0]);

      // Take the end of that packet arriving now at once, to save a cycle
      look_arrival[s] = arrive_valid && arrive_eop && arrive_voq == slot[s].voq
          && slot[s].enq_eops == look_index[s];
      take_known[s] = look_known[s] || look_arrival[s];
      take_units[s] = look_arrival[s] ? arrive_units : look_units[s];

      // Wait for the announcement of a complete next packet that fell out of the list
      awaiting[s] = look_complete[s] != '0 && !look_known[s] && !slot[s].abandon
          && !stream_shared[s];
    end
  end

  // Judge a start of the next packet against C - Q after the current one
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [NEED_W-1:0] need_next;
      logic [NEED_W-1:0] need_maximum;
      margin[s] = slot[s].credit - slot[s].dequeued;
      backlog[s] = slot[s].enqueued - slot[s].dequeued;
      spend[s] = slot[s].between ? 3'd0 : slot[s].last_units;
      need_next = NEED_W'(spend[s]) + NEED_W'(look_units[s]);
      need_maximum = NEED_W'(spend[s]) + NEED_W'(MAX_PKT_UNITS);
      next_present[s] = backlog[s] > COUNT_W'(spend[s]);
      covers_next[s] = !margin[s][COUNT_W-1] && margin[s] >= COUNT_W'(need_next);
      covers_maximum[s] = !margin[s][COUNT_W-1] && margin[s] >= COUNT_W'(need_maximum);
      chain_ok[s] = slot[s].valid && !slot[s].abandon && !stream_shared[s]
          && reachable[slot[s].dest] && !dest_aged[slot[s].dest] && next_present[s]
          && ((look_known[s] && covers_next[s]) || covers_maximum[s]);
    end
  end

  // Give way at the next packet boundary when another VOQ waits for the stream. One slot is
  // checked a cycle to keep the compare with every group's destination small, so a slot sees a
  // waiting VOQ within SLOTS cycles. A new slot starts clear of its previous owner's result.
  always_comb begin
    share_found = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group.dest[g] == slot[share_index].dest
          && stream_waiting[8*g+int'(slot[share_index].voq[2:0])]
          && VOQ_IW'(8 * g) != {slot[share_index].voq[VOQ_IW-1:3], 3'b000})
        share_found = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      share_index   <= '0;
      stream_shared <= '0;
    end else begin
      share_index <= share_index + SLOT_IW'(1);
      stream_shared[share_index] <= share_found;
      if (alloc_valid && alloc_accept) stream_shared[spare_index] <= 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      check_valid[s] = slot[s].valid;
      check_voq[s]   = slot[s].voq;
      check_dest[s]  = slot[s].dest;
    end
  end

  // Write arrivals within the lookahead and announcements into the ring. An arrival wins an entry
  // over an announcement in the same cycle, whose packet is then one lookahead older and done.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ring_next[s] = slot[s].ring;
      if (head_valid && !head_mcast && head_voq == slot[s].voq)
        ring_next[s] = ring_put(ring_next[s], head_number, head_units);
      if (arrive_valid && arrive_ahead && arrive_voq == slot[s].voq)
        ring_next[s] = ring_put(ring_next[s], PKT_COUNT_W'(arrive_eops - EOPS_W'(1)), arrive_units);
    end
  end

  // Expect no packet to be both announced and known from its arrival
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      check_known_twice[s] = slot[s].valid && head_valid && !head_mcast
          && head_voq == slot[s].voq && ring_hit(slot[s].ring, head_number);
    end
  end

  always_comb begin
    class_request = '0;
    for (int s = 0; s < SLOTS; s++) if (slot_send_ok[s]) class_request[slot[s].voq[2:0]] = 1'b1;
  end

  // Find the slot to kill or free, a spare slot and a busy stream
  always_comb begin
    kill_found = 1'b0;
    kill_index = '0;
    free_found = 1'b0;
    free_index = '0;
    spare_found = 1'b0;
    spare_index = '0;
    stream_busy = 1'b0;
    flush_conflict = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_kill[s]) begin
        kill_found = 1'b1;
        kill_index = SLOT_IW'(s);
      end
      if (slot_free_ok[s]) begin
        free_found = 1'b1;
        free_index = SLOT_IW'(s);
      end
      if (!slot[s].valid) begin
        spare_found = 1'b1;
        spare_index = SLOT_IW'(s);
      end
      if (slot[s].valid && slot[s].dest == alloc_dest && slot[s].voq[2:0] == alloc_voq[2:0])
        stream_busy = 1'b1;
      if (slot[s].valid && slot[s].voq == flush_held_voq) flush_conflict = 1'b1;
    end
  end

  // A VOQ whose flush is on its way through the ingress buffer takes no slot
  assign alloc_accept = spare_found && !stream_busy
      && !(flush_waiting && alloc_voq == flush_held_voq);

  // Choose the class by weight, then the stream round robin
  afa_isched_wrr #(
      .N(8),
      .WEIGHT_W(4)
  ) u_class_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (class_request),
      .weight     (class_weight),
      .advance    (issue == ISSUE_UNICAST),
      .grant_valid(class_grant_valid),
      .grant      (class_grant)
  );

  // Find every class's next stream at once, so the class choice only selects one
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      logic found_high;
      logic [SLOT_IW-1:0] first_high;
      logic [SLOT_IW-1:0] first_any;
      found_high = 1'b0;
      first_high = '0;
      first_any  = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (slot_send_ok[s] && slot[s].voq[2:0] == 3'(c)) begin
          first_any = SLOT_IW'(s);
          if (SLOT_IW'(s) >= slot_pointer) begin
            found_high = 1'b1;
            first_high = SLOT_IW'(s);
          end
        end
      end
      class_index[c] = found_high ? first_high : first_any;
    end
  end

  assign unicast_found = class_grant_valid;
  assign unicast_index = class_index[class_grant];

  // Weigh multicast against unicast
  afa_isched_mcast #(
      .SZ(SZ)
  ) u_mcast (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid  (mc_event_valid),
      .event_class  (mc_event_class),
      .event_eop    (mc_event_eop),
      .head_valid   (head_valid),
      .head_mcast   (head_mcast),
      .head_class   (head_voq[2:0]),
      .head_group   (head_group),
      .bucket_link  (pick.mc_bucket_link),
      .link_ok      (pick.link_ok),
      .settle_cycles(mc_settle_cycles),
      .request      (mc_request),
      .walk         (mc_walk),
      .walk_class   (mc_class),
      .send         (mc_send),
      .send_free    (mc_send_free),
      .send_buffer  (mc_buffer),
      .send_link    (mc_link),
      .granted      (issue == ISSUE_MCAST),
      .walked       (deq.walked),
      .walked_buffer(deq.walked_buffer),
      .walked_eop   (deq.walked_eop)
  );

  assign mc_pick = mc_send && !mc_send_free;
  assign lane_request = {mc_request, class_grant_valid && unicast_found};
  assign lane_weight = {mc_weight, 4'd1};

  afa_isched_wrr #(
      .N(2),
      .WEIGHT_W(4)
  ) u_lane_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lane_request),
      .weight     (lane_weight),
      .advance    (issue == ISSUE_UNICAST || issue == ISSUE_MCAST),
      .grant_valid(lane_grant_valid),
      .grant      (lane_grant)
  );

  // Choose the operation of this cycle
  assign deq_space = (32'(fifo_count) + 32'(stage1_valid)) < FIFO_DEPTH;

  always_comb begin
    issue = ISSUE_NONE;
    issue_index = '0;
    if (flush_report && flush_waiting) begin
      issue = ISSUE_FLUSH_DONE;
    end else if (kill_found) begin
      issue = ISSUE_KILL;
      issue_index = kill_index;
    end else if (deq_space) begin
      if (flush_held && !flush_conflict) begin
        issue = ISSUE_FLUSH;
      end else if (free_found) begin
        issue = ISSUE_FREE;
        issue_index = free_index;
      end else if (lane_grant_valid) begin
        if (lane_grant) begin
          issue = ISSUE_MCAST;
        end else begin
          issue = ISSUE_UNICAST;
          issue_index = unicast_index;
        end
      end
    end
  end

  assign issue_slot = slot[issue_index];
  // Add each slot's next cell before the choice, to keep the adder off the arbitration path
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      next_dequeued[s] = slot[s].dequeued
          + (slot_eop[s] ? COUNT_W'(slot[s].last_units) : FULL_CELL_UNITS);
      next_deq_eops[s] = slot[s].deq_eops + EOPS_W'(slot_eop[s]);
    end
  end

  assign issue_dequeued = next_dequeued[issue_index];
  assign issue_deq_eops = next_deq_eops[issue_index];

  // Chain the next packet into the slot at the end of the current one, or wait there for the
  // announcement of a complete next packet, or retire
  assign issue_chain = issue == ISSUE_UNICAST && slot_eop[issue_index] && chain_ok[issue_index];
  assign issue_retire = issue == ISSUE_KILL || ((issue == ISSUE_UNICAST || issue == ISSUE_FREE)
      && slot_eop[issue_index] && !issue_chain && !awaiting[issue_index]);

  always_comb begin
    between_found = 1'b0;
    between_index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot[s].valid && slot[s].between && !chain_ok[s] && !awaiting[s]) begin
        between_found = 1'b1;
        between_index = SLOT_IW'(s);
      end
    end
  end

  // Update the slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot[s].valid   <= 1'b0;
        slot[s].abandon <= 1'b0;
      end
      slot_pointer <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].valid && arrive_valid && arrive_voq == slot[s].voq) begin
          slot[s].enqueued <= arrive_enqueued;
          slot[s].enq_eops <= arrive_eops;
        end
        if (slot[s].valid && credit_write_valid && credit_write_voq == slot[s].voq)
          slot[s].credit <= credit_write_value;
        if (slot[s].valid) slot[s].ring <= ring_next[s];
        if (slot[s].valid && !slot[s].between && !slot[s].known && take_known[s]) begin
          slot[s].known <= 1'b1;
          slot[s].total <= packet_cells(take_units[s]);
          slot[s].last_units <= last_cell_units(take_units[s][1:0]);
        end
        if (slot[s].valid && slot[s].between && chain_ok[s]) begin
          slot[s].between <= 1'b0;
          slot[s].sent <= '0;
          slot[s].known <= take_known[s];
          slot[s].total <= packet_cells(take_units[s]);
          slot[s].last_units <= last_cell_units(take_units[s][1:0]);
        end
        if (slot[s].valid && slot_unreachable[s]) slot[s].abandon <= 1'b1;
      end

      if (issue == ISSUE_UNICAST || issue == ISSUE_FREE) begin
        slot[issue_index].dequeued <= issue_dequeued;
        slot[issue_index].deq_eops <= issue_deq_eops;
        slot[issue_index].sent <= issue_slot.sent + CELLS_W'(1);
        if (issue_chain) begin
          slot[issue_index].sent <= '0;
          slot[issue_index].known <= take_known[issue_index];
          slot[issue_index].total <= packet_cells(take_units[issue_index]);
          slot[issue_index].last_units <= last_cell_units(take_units[issue_index][1:0]);
        end else if (slot_eop[issue_index]) begin
          if (awaiting[issue_index]) slot[issue_index].between <= 1'b1;
          else slot[issue_index].valid <= 1'b0;
        end
      end
      if (issue == ISSUE_KILL) slot[issue_index].valid <= 1'b0;
      if (!issue_retire && between_found) slot[between_index].valid <= 1'b0;
      if (issue == ISSUE_UNICAST) slot_pointer <= issue_index + SLOT_IW'(1);

      if (alloc_valid && alloc_accept) begin
        slot[spare_index].valid <= 1'b1;
        slot[spare_index].abandon <= 1'b0;
        slot[spare_index].voq <= alloc_voq;
        slot[spare_index].dest <= alloc_dest;
        slot[spare_index].dequeued <= alloc_dequeued;
        slot[spare_index].deq_eops <= alloc_deq_eops;
        slot[spare_index].enqueued <= alloc_enqueued;
        slot[spare_index].enq_eops <= alloc_enq_eops;
        slot[spare_index].known <= alloc_known;
        slot[spare_index].total <= packet_cells(alloc_units);
        slot[spare_index].last_units <= last_cell_units(alloc_units[1:0]);
        slot[spare_index].sent <= '0;
        slot[spare_index].between <= 1'b0;
        slot[spare_index].credit <= alloc_credit;
        slot[spare_index].ring <= alloc_ring;
      end
    end
  end

  // Retire a finished or killed packet, a waiting slot when no issue retires
  always_ff @(posedge clk) begin
    if (!rst_n) retire_valid <= 1'b0;
    else retire_valid <= issue_retire || between_found;
  end

  always_ff @(posedge clk) begin
    retire_index  <= issue_retire ? issue_index : between_index;
    retire_killed <= issue == ISSUE_KILL;
  end

  // Judge what is left from the retired slot's registers and this cycle's arrival
  assign retire_voq = slot[retire_index].voq;
  assign retire_dest = slot[retire_index].dest;
  assign retire_arrival = arrive_valid && arrive_voq == retire_voq;
  assign retire_more = !retire_killed
      && (slot[retire_index].enqueued != slot[retire_index].dequeued || retire_arrival);
  assign retire_empty = !retire_killed && !retire_more;

  // Flushes
  //
  // A flush is held until a dequeue cycle is free, issued, and then waits for the ingress buffer
  // to report it on deq.flushed. The buffer frees every cell whose enqueue event came before the
  // report, so the arrivals of the VOQ are added to the flushed count until the cycle before the
  // report, and Q is set to that count when the report comes. An arrival in the report cycle
  // stays queued.
  assign flush_slot_busy = flush_held || flush_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_held <= 1'b0;
    else if (flush_op_valid) flush_held <= 1'b1;
    else if (issue == ISSUE_FLUSH || (flush_held && flush_conflict)) flush_held <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_waiting <= 1'b0;
      flush_report  <= 1'b0;
    end else begin
      if (issue == ISSUE_FLUSH) flush_waiting <= 1'b1;
      else if (issue == ISSUE_FLUSH_DONE) flush_waiting <= 1'b0;
      flush_report <= deq.flushed;
    end
  end

  // Add cells that arrive until the report, because the ingress buffer frees them too
  assign flush_arrival_now = arrive_valid && arrive_voq == flush_held_voq;
  assign flush_arrival = (flush_held || (flush_waiting && !flush_report)) && flush_arrival_now;
  assign flush_enqueued = flush_arrival ? arrive_enqueued : flush_held_enqueued;
  assign flush_eops = flush_arrival ? arrive_eops : flush_held_eops;

  always_ff @(posedge clk) begin
    if (flush_op_valid) begin
      flush_held_voq <= flush_op_voq;
      flush_held_enqueued <= flush_op_enqueued;
      flush_held_eops <= flush_op_eops;
    end else begin
      flush_held_enqueued <= flush_enqueued;
      flush_held_eops <= flush_eops;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_done_valid <= 1'b0;
    else flush_done_valid <= issue == ISSUE_FLUSH_DONE;
  end

  always_ff @(posedge clk) begin
    flush_done_voq <= flush_held_voq;
    flush_done_enqueued <= flush_held_enqueued;
    flush_done_more <= flush_arrival_now;
  end

  // Stage 1 picks the link and writes the dequeued count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_pick  <= 1'b0;
      table_write  <= 1'b0;
    end else begin
      stage1_valid <= issue == ISSUE_FLUSH || issue == ISSUE_FREE || issue == ISSUE_UNICAST
          || issue == ISSUE_MCAST;
      stage1_pick <= issue == ISSUE_UNICAST || (issue == ISSUE_MCAST && mc_pick);
      table_write <= issue == ISSUE_FLUSH_DONE || issue == ISSUE_KILL || issue == ISSUE_FREE
          || issue == ISSUE_UNICAST;
    end
  end

  always_ff @(posedge clk) begin
    stage1_mcast <= issue == ISSUE_MCAST;
    stage1_dest <= issue_slot.dest;
    stage1_mc_link <= mc_link;
    stage1_walk <= issue == ISSUE_MCAST && mc_walk;
    stage1_by_buffer <= issue == ISSUE_MCAST && mc_send;
    case (issue)
      ISSUE_FLUSH: begin
        stage1_op  <= DEQ_FLUSH;
        stage1_voq <= flush_held_voq;
      end
      ISSUE_FLUSH_DONE: begin
        table_write_voq <= flush_held_voq;
        table_write_dequeued <= flush_held_enqueued;
        table_write_eops <= flush_held_eops;
      end
      ISSUE_FREE: begin
        stage1_op <= DEQ_FREE;
        stage1_voq <= issue_slot.voq;
        table_write_voq <= issue_slot.voq;
        table_write_dequeued <= issue_dequeued;
        table_write_eops <= issue_deq_eops;
      end
      ISSUE_MCAST: begin
        stage1_op <= (mc_send && mc_send_free) ? DEQ_FREE : DEQ_SEND;
        stage1_voq <= VOQ_IW'(mc_class);
        table_write_voq <= issue_slot.voq;
        table_write_dequeued <= issue_dequeued;
        table_write_eops <= issue_deq_eops;
      end
      ISSUE_KILL: begin
        stage1_op <= DEQ_SEND;
        stage1_voq <= issue_slot.voq;
        table_write_voq <= issue_slot.voq;
        table_write_dequeued <= issue_slot.dequeued;
        table_write_eops <= issue_slot.deq_eops;
      end
      default: begin
        stage1_op <= DEQ_SEND;
        stage1_voq <= issue_slot.voq;
        table_write_voq <= issue_slot.voq;
        table_write_dequeued <= issue_dequeued;
        table_write_eops <= issue_deq_eops;
      end
    endcase
  end

  // The multicast lane reads the buffer of its send from RAM during stage 1
  assign stage1_buffer = mc_buffer;

  assign pick.valid = stage1_pick;
  assign pick.mcast = stage1_mcast;
  assign pick.dest = stage1_dest;
  assign pick.mc_link = stage1_mc_link;

  // Keep Q, entries never written read as zero
  logic [SZ.voqs-1:0] written;
  logic lookup_written;
  logic [ENTRY_W-1:0] lookup_rdata;

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(ENTRY_W)
  ) u_dequeued (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(table_write),
      .waddr(table_write_voq),
      .wdata({table_write_dequeued, table_write_eops})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (table_write) written[table_write_voq] <= 1'b1;
  end

  always_ff @(posedge clk) lookup_written <= written[lookup_voq];

  assign lookup_dequeued = lookup_written ? lookup_rdata[ENTRY_W-1:EOPS_W] : '0;
  assign lookup_eops = lookup_written ? lookup_rdata[EOPS_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) last_write_valid <= 1'b0;
    else last_write_valid <= table_write;
  end

  always_ff @(posedge clk) begin
    last_write_voq <= table_write_voq;
    last_write_dequeued <= table_write_dequeued;
    last_write_eops <= table_write_eops;
  end

  // Queue the dequeue commands, the link is reserved one stage earlier
  assign fifo_push = stage1_valid;
  assign fifo_pop  = deq.valid && deq.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else begin
      fifo_count <= fifo_count + $bits(fifo_count)'(fifo_push) - $bits(fifo_count)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (fifo_pop) begin
        if (i < FIFO_DEPTH - 1) fifo[i] <= fifo[i+1];
        if (fifo_push && 32'(fifo_count) - 1 == i) begin
          fifo[i].op <= stage1_op;
          fifo[i].mcast <= stage1_mcast;
          fifo[i].voq <= stage1_voq;
          fifo[i].link <= stage1_pick ? pick.link : '0;
          fifo[i].walk <= stage1_walk;
          fifo[i].by_buffer <= stage1_by_buffer;
          fifo[i].buffer <= stage1_buffer;
        end
      end else if (fifo_push && 32'(fifo_count) == i) begin
        fifo[i].op <= stage1_op;
        fifo[i].mcast <= stage1_mcast;
        fifo[i].voq <= stage1_voq;
        fifo[i].link <= stage1_pick ? pick.link : '0;
        fifo[i].walk <= stage1_walk;
        fifo[i].by_buffer <= stage1_by_buffer;
        fifo[i].buffer <= stage1_buffer;
      end
    end
  end

  assign deq.valid = fifo_count != '0;
  assign deq.op = fifo[0].op;
  assign deq.mcast = fifo[0].mcast;
  assign deq.voq = VOQ_W'(fifo[0].voq);
  assign deq.link = fifo[0].link;
  assign deq.walk = fifo[0].walk;
  assign deq.by_buffer = fifo[0].by_buffer;
  assign deq.buffer = fifo[0].buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_sent <= 1'b0;
      cell_abandoned <= 1'b0;
      abandon_started <= 1'b0;
      voq_flushed <= 1'b0;
    end else begin
      cell_sent <= issue == ISSUE_UNICAST || (issue == ISSUE_MCAST && mc_pick);
      cell_abandoned <= issue == ISSUE_FREE || (issue == ISSUE_MCAST && mc_send && mc_send_free);
      abandon_started <= |(slot_unreachable & slot_live);
      voq_flushed <= issue == ISSUE_FLUSH;
    end
  end

endmodule
