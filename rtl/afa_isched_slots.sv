// Ingress scheduler packets in progress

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

    afa_issue_if.slots issue,
    afa_group_if.user group,
    input logic [255:0] reachable,
    input logic [255:0] dest_aged,
    input logic [255:0] dest_ok,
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
    output logic                               alloc_standby,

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
    input logic [PKT_COUNT_W-1:0] head_number,

    // Retire
    output logic                 retire_valid,
    output logic [   VOQ_IW-1:0] retire_voq,
    output logic [ADAPTER_W-1:0] retire_dest,
    output logic                 retire_more,
    output logic                 retire_empty,
    output logic                 retire_standby,
    output logic                 retire_handover,

    output logic abandon_started
);

  localparam int unsigned CELLS_W = 6;
  localparam logic [COUNT_W-1:0] FULL_CELL_UNITS = COUNT_W'(CELL_BYTES / UNIT_BYTES);
  localparam int unsigned NEED_W = PKT_UNITS_W + 1;
  localparam int unsigned TURN_W = $clog2(TURN_CELLS + 1);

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
    logic                 standby;
    logic [SLOT_IW-1:0]   owner;
    logic [TURN_W-1:0]    turn;
    logic [COUNT_W-1:0]   credit;
    afa_isched_ring_t     ring;
  } slot_t;

  slot_t [SLOTS-1:0] slot;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic [SLOTS-1:0] check_valid;
  logic [SLOTS-1:0][VOQ_IW-1:0] check_voq;
  logic [SLOTS-1:0][ADAPTER_W-1:0] check_dest;
  logic [SLOTS-1:0] check_known_twice;
  logic [SLOTS-1:0] check_held;
  logic [SLOTS-1:0][SLOT_IW-1:0] check_owner;
  logic [SLOTS-1:0] check_step;
  logic check_free_unsent;
  logic check_withdrawn;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields read by slot number
  logic [SLOTS-1:0][VOQ_IW-1:0] slot_voq;
  logic [SLOTS-1:0][ADAPTER_W-1:0] slot_dest;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_dequeued;
  logic [SLOTS-1:0][EOPS_W-1:0] slot_deq_eops;
  logic [SLOTS-1:0][COUNT_W-1:0] slot_enqueued;

  // Slot status
  logic [255:0] dest_ok_last;
  logic [SLOTS-1:0] slot_available;
  logic [SLOTS-1:0] slot_next_ok;
  logic [SLOTS-1:0] slot_eop;
  logic [SLOTS-1:0] slot_send_ok;
  logic [SLOTS-1:0] slot_free_ok;
  logic [SLOTS-1:0] slot_kill;
  logic [SLOTS-1:0] slot_unreachable;
  logic [SLOTS-1:0] slot_live;
  logic [SLOTS-1:0] slot_held;
  logic [SLOTS-1:0] slot_unsent;
  logic [SLOTS-1:0] withdraw;
  logic [SLOTS-1:0] has_standby;
  logic [SLOTS-1:0] turn_done;
  logic [SLOTS-1:0] yield_stream;
  logic [SLOTS-1:0] give_way;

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
  logic [GROUPS-1:0][7:0] waiting_by_group;
  logic share_found;
  logic [SLOTS-1:0] chain_ok;
  logic issue_chain;
  logic issue_retire;
  logic between_found;
  logic [SLOT_IW-1:0] between_index;

  // Issue of this cycle
  logic [SLOT_IW-1:0] issue_index;
  logic [SLOTS-1:0][COUNT_W-1:0] next_dequeued;
  logic [SLOTS-1:0][EOPS_W-1:0] next_deq_eops;
  logic [SLOT_IW-1:0] retire_index;
  logic [SLOTS-1:0] issue_step;
  logic [SLOTS-1:0] issue_kill;
  logic [SLOTS-1:0] between_drop;
  logic [SLOTS-1:0] alloc_take;
  logic retire_killed;
  logic retire_arrival;

  // Allocation
  logic spare_found;
  logic [SLOT_IW-1:0] spare_index;
  logic [SLOT_IW-1:0] spare_high;
  logic spare_two;
  logic stream_owned;
  logic [SLOT_IW-1:0] owner_index;
  logic stream_waits;
  logic retire_held;

  function automatic logic [2:0] last_cell_units(input logic [1:0] units_low);
    return (units_low == 2'd0) ? 3'd4 : {1'b0, units_low};
  endfunction

  function automatic logic [CELLS_W-1:0] packet_cells(input logic [PKT_UNITS_W-1:0] unit_count);
    return CELLS_W'((unit_count + PKT_UNITS_W'(3)) >> 2);
  endfunction

  // Gather the fields read by slot number, so each read selects among 16 fields
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_voq[s] = slot[s].voq;
      slot_dest[s] = slot[s].dest;
      slot_dequeued[s] = slot[s].dequeued;
      slot_deq_eops[s] = slot[s].deq_eops;
      slot_enqueued[s] = slot[s].enqueued;
    end
  end

  // Judge the send eligibility on the dest_ok of the cycle before, because the input comes late in
  // the cycle. The issue choice confirms its slot against this cycle's dest_ok (dest_ok_now), so a
  // destination whose dest_ok has just fallen gets no pick.
  always_ff @(posedge clk) begin
    if (!rst_n) dest_ok_last <= '0;
    else dest_ok_last <= dest_ok;
  end

  // Find what each slot can do. A standby slot sends nothing while its owner holds the stream.
  // An abandoned slot whose packet has sent no cell is withdrawn, not freed, because a packet that
  // has not started stays queued while its destination is unreachable.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_held[s] = slot[s].valid && slot[s].standby && slot[slot[s].owner].valid;
      slot_unsent[s] = slot[s].sent == '0 && !slot[s].between;
      withdraw[s] = slot[s].valid && slot[s].abandon && slot_unsent[s];
      slot_available[s] = slot[s].enqueued != slot[s].dequeued;
      slot_next_ok[s] = slot[s].known || (slot[s].enq_eops == slot[s].deq_eops);
      slot_eop[s] = slot[s].known && (slot[s].sent + CELLS_W'(1) == slot[s].total);
      slot_unreachable[s] = !reachable[slot[s].dest];
      slot_live[s] = slot[s].valid && !slot[s].abandon;
      slot_kill[s] = slot[s].valid && dest_aged[slot[s].dest];
      slot_send_ok[s] = slot[s].valid && !slot_held[s] && !slot[s].between && !slot[s].abandon
          && slot_available[s] && slot_next_ok[s] && dest_ok_last[slot[s].dest];
      slot_free_ok[s] = slot[s].valid && !slot_held[s] && !slot[s].between && slot[s].abandon
          && !slot_unsent[s] && slot_available[s] && slot_next_ok[s];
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
          && !yield_stream[s];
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
      chain_ok[s] = slot[s].valid && !slot[s].abandon && !give_way[s]
          && reachable[slot[s].dest] && !dest_aged[slot[s].dest] && next_present[s]
          && ((look_known[s] && covers_next[s]) || covers_maximum[s]);
    end
  end

  // Give way at the next packet boundary when another VOQ waits for the stream. One slot is
  // checked a cycle to keep the compare with every group's destination small, so a slot sees a
  // waiting VOQ within SLOTS cycles. A new slot starts clear of its previous owner's result.
  assign waiting_by_group = stream_waiting;

  always_comb begin
    share_found = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group.dest[g] == slot_dest[share_index]
          && waiting_by_group[g][slot_voq[share_index][2:0]]
          && VOQ_IW'(8 * g) != {slot_voq[share_index][VOQ_IW-1:3], 3'b000})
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

  // Hand the stream to a standby slot at the first packet boundary after the owner's turn of
  // TURN_CELLS cells, or at once when the owner would wait between packets. The standby slot was
  // started while the owner sent, so it sends in the cycle after the owner's last cell.
  always_ff @(posedge clk) begin
    for (int o = 0; o < SLOTS; o++) begin
      has_standby[o] <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_held[s] && slot[s].owner == SLOT_IW'(o)) has_standby[o] <= 1'b1;
      end
    end
  end

  // Give way to a VOQ that waits for the stream only while no slot is spare for its standby
  logic slots_full;

  always_ff @(posedge clk) begin
    if (!rst_n) slots_full <= 1'b0;
    else slots_full <= !spare_two;
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) turn_done[s] = slot[s].turn == TURN_W'(TURN_CELLS);
  end

  assign yield_stream = has_standby | (stream_shared & {SLOTS{slots_full}});
  assign give_way = (has_standby & turn_done) | (stream_shared & {SLOTS{slots_full}});

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      check_valid[s] = slot[s].valid;
      check_voq[s]   = slot[s].voq;
      check_dest[s]  = slot[s].dest;
      check_held[s]  = slot_held[s];
      check_owner[s] = slot[s].owner;
      check_step[s]  = issue_step[s];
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

  // Find the slot to kill or free, a spare slot and a busy stream
  always_comb begin
    issue.kill_found = 1'b0;
    issue.kill_index = '0;
    issue.free_found = 1'b0;
    issue.free_index = '0;
    spare_found = 1'b0;
    spare_index = '0;
    stream_owned = 1'b0;
    owner_index = '0;
    stream_waits = 1'b0;
    issue.flush_conflict = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_kill[s]) begin
        issue.kill_found = 1'b1;
        issue.kill_index = SLOT_IW'(s);
      end
      if (slot_free_ok[s]) begin
        issue.free_found = 1'b1;
        issue.free_index = SLOT_IW'(s);
      end
      if (!slot[s].valid) begin
        spare_found = 1'b1;
        spare_index = SLOT_IW'(s);
      end
      if (slot[s].valid && slot[s].dest == alloc_dest && slot[s].voq[2:0] == alloc_voq[2:0]) begin
        if (slot_held[s]) begin
          stream_waits = 1'b1;
        end else begin
          stream_owned = 1'b1;
          owner_index  = SLOT_IW'(s);
        end
      end
      if (slot[s].valid && slot[s].voq == issue.flush_voq) issue.flush_conflict = 1'b1;
    end
  end

  // Find a second spare slot, which a standby start leaves for another stream
  always_comb begin
    spare_high = '0;
    for (int s = 0; s < SLOTS; s++) if (!slot[s].valid) spare_high = SLOT_IW'(s);
  end

  assign spare_two = spare_found && (spare_high != spare_index);

  // A start whose stream is owned takes a standby slot, and one standby is kept per stream. A VOQ
  // whose flush is on its way through the ingress buffer takes no slot.
  assign alloc_accept = spare_found && !stream_waits && (!stream_owned || spare_two)
      && !(issue.flush_waiting && alloc_voq == issue.flush_voq);
  assign alloc_standby = stream_owned;

  // Offer each slot's cells to the issue choice
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      issue.send_ok[s] = slot_send_ok[s];
      issue.send_class[s] = slot[s].voq[2:0];
      issue.dest_ok_now[s] = dest_ok[slot[s].dest];
    end
  end

  // Read the chosen slot
  assign issue_index = issue.index;

  // Add each slot's next cell before the choice, to keep the adder off the arbitration path
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      next_dequeued[s] = slot[s].dequeued
          + (slot_eop[s] ? COUNT_W'(slot[s].last_units) : FULL_CELL_UNITS);
      next_deq_eops[s] = slot[s].deq_eops + EOPS_W'(slot_eop[s]);
    end
  end

  assign issue.voq = slot_voq[issue_index];
  assign issue.dest = slot_dest[issue_index];
  assign issue.dequeued = slot_dequeued[issue_index];
  assign issue.deq_eops = slot_deq_eops[issue_index];
  assign issue.next_dequeued = next_dequeued[issue_index];
  assign issue.next_deq_eops = next_deq_eops[issue_index];

  // Chain the next packet into the slot at the end of the current one, or wait there for the
  // announcement of a complete next packet, or retire
  assign issue_chain = issue.op == ISSUE_UNICAST && slot_eop[issue_index] && chain_ok[issue_index];
  assign issue_retire = issue.op == ISSUE_KILL || ((issue.op == ISSUE_UNICAST || issue.op == ISSUE_FREE)
      && slot_eop[issue_index] && !issue_chain && !awaiting[issue_index]);

  always_comb begin
    between_found = 1'b0;
    between_index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if ((slot[s].valid && slot[s].between && !chain_ok[s] && !awaiting[s]) || withdraw[s]) begin
        between_found = 1'b1;
        between_index = SLOT_IW'(s);
      end
    end
  end

  // Name the slot of each indexed write, so every write below has a constant slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      issue_step[s] = (issue.op == ISSUE_UNICAST || issue.op == ISSUE_FREE)
          && issue_index == SLOT_IW'(s);
      issue_kill[s] = issue.op == ISSUE_KILL && issue_index == SLOT_IW'(s);
      between_drop[s] = !issue_retire && between_found && between_index == SLOT_IW'(s);
      alloc_take[s] = alloc_valid && alloc_accept && spare_index == SLOT_IW'(s);
    end
  end

  // Update the slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot[s].valid   <= 1'b0;
        slot[s].abandon <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].valid && arrive_valid && arrive_voq == slot[s].voq) begin
          slot[s].enqueued <= arrive_enqueued;
          slot[s].enq_eops <= arrive_eops;
        end
        if (slot[s].valid && credit_write_valid && credit_write_voq == slot[s].voq)
          slot[s].credit <= credit_write_value;
        if (slot[s].valid) slot[s].ring <= ring_next[s];
        if (!slot_held[s]) slot[s].standby <= 1'b0;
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

        if (issue_step[s]) begin
          slot[s].dequeued <= next_dequeued[s];
          slot[s].deq_eops <= next_deq_eops[s];
          slot[s].sent <= slot[s].sent + CELLS_W'(1);
          if (!turn_done[s]) slot[s].turn <= slot[s].turn + TURN_W'(1);
          if (issue_chain) begin
            slot[s].sent <= '0;
            slot[s].known <= take_known[s];
            slot[s].total <= packet_cells(take_units[s]);
            slot[s].last_units <= last_cell_units(take_units[s][1:0]);
          end else if (slot_eop[s]) begin
            if (awaiting[s]) slot[s].between <= 1'b1;
            else slot[s].valid <= 1'b0;
          end
        end
        if (issue_kill[s]) slot[s].valid <= 1'b0;
        if (between_drop[s]) slot[s].valid <= 1'b0;

        if (alloc_take[s]) begin
          slot[s].valid <= 1'b1;
          slot[s].abandon <= 1'b0;
          slot[s].voq <= alloc_voq;
          slot[s].dest <= alloc_dest;
          slot[s].dequeued <= alloc_dequeued;
          slot[s].deq_eops <= alloc_deq_eops;
          slot[s].enqueued <= alloc_enqueued;
          slot[s].enq_eops <= alloc_enq_eops;
          slot[s].known <= alloc_known;
          slot[s].total <= packet_cells(alloc_units);
          slot[s].last_units <= last_cell_units(alloc_units[1:0]);
          slot[s].sent <= '0;
          slot[s].between <= 1'b0;
          slot[s].standby <= stream_owned;
          slot[s].owner <= owner_index;
          slot[s].turn <= '0;
          slot[s].credit <= alloc_credit;
          slot[s].ring <= alloc_ring;
        end
      end
    end
  end

  // Expect no cell freed from a packet that has not started
  assign check_free_unsent = issue.op == ISSUE_FREE && slot_unsent[issue_index];
  assign check_withdrawn   = !issue_retire && between_found && withdraw[between_index];

  // Retire a finished or killed packet, or a waiting or withdrawn slot when no issue retires
  always_ff @(posedge clk) begin
    if (!rst_n) retire_valid <= 1'b0;
    else retire_valid <= issue_retire || between_found;
  end

  always_ff @(posedge clk) begin
    retire_index  <= issue_retire ? issue_index : between_index;
    retire_killed <= issue.op == ISSUE_KILL;
    retire_held   <= issue_retire ? slot_held[issue_index] : slot_held[between_index];
  end

  // Tell whether the retired slot was a standby, or an owner whose standby takes the stream
  assign retire_standby = retire_held;

  always_comb begin
    retire_handover = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot[s].valid && slot[s].standby && slot[s].owner == retire_index) retire_handover = 1'b1;
    end
  end

  // Judge what is left from the retired slot's registers and this cycle's arrival
  assign retire_voq = slot_voq[retire_index];
  assign retire_dest = slot_dest[retire_index];
  assign retire_arrival = arrive_valid && arrive_voq == retire_voq;
  assign retire_more = !retire_killed
      && (slot_enqueued[retire_index] != slot_dequeued[retire_index] || retire_arrival);
  assign retire_empty = !retire_killed && !retire_more;

  always_ff @(posedge clk) begin
    if (!rst_n) abandon_started <= 1'b0;
    else abandon_started <= |(slot_unreachable & slot_live);
  end

endmodule
