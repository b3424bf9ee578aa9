// Reorder slice checker

module afa_reorder_slice_check
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter afa_size_t   SZ            = SIZE_FULL,
    parameter int unsigned SLICE         = 0,
    parameter int unsigned FOLLOW_DEPTH  = 8,
    parameter int unsigned RELEASE_DEPTH = 64,
    parameter int unsigned TIMER_TURN    = 4
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                         rdesc_valid,
    input logic                         rdesc_ready,
    input logic         [   EBUF_W-1:0] rdesc_buffer,
    input logic                         rel_valid,
    input logic                         rel_ready,
    input afa_rel_op_e                  rel_op,
    input logic                         rel_has_buffer,
    input logic         [   EBUF_W-1:0] rel_buffer,
    input logic         [CONTEXT_W-1:0] rel_context,
    input afa_rx_meta_t                 rel_meta,

    // Engine
    input logic                            compare_arrival,
    input logic                            decide_valid,
    input afa_op_kind_e                    decide_kind,
    input logic         [   CONTEXT_W-1:0] decide_context,
    input logic                            decide_unicast,
    input logic         [       TAG_W-1:0] tag_now,
    input logic         [       TAG_W-1:0] tag_next,
    input logic                            ctx_write,
    input logic                            store_insert,
    input logic         [LOOKUP_WIDTH-1:0] store_remove,
    input logic                            store_insert_room,
    input afa_release_t [LOOKUP_WIDTH-1:0] push_entry,
    input logic         [LOOKUP_WIDTH-1:0] push_valid,
    input logic         [LOOKUP_WIDTH-1:0] push_abort,
    input logic                            push_tail,
    input logic         [        SLOT_W:0] stash_used,
    input logic         [             7:0] follow_count,
    input logic         [             7:0] release_count,

    input logic [15:0] gap_cycles,
    input logic [15:0] skew_cycles,

    input logic gap_timeout,
    input logic gap_skip,
    input logic [SEQ_W-1:0] expected_before,
    input logic [SEQ_W-1:0] expected_after,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the run fields of the written context are checked
    input afa_ctx_t ctx_after
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CONTEXTS = SZ.contexts;
  localparam int unsigned TALLY_W = 16;

  // Release handshake
`ifndef FORMAL
  property release_stable;
    @(posedge clk) disable iff (!rst_n) rel_valid && !rel_ready |=> rel_valid && $stable(
        rel_op
    ) && $stable(
        rel_buffer
    ) && $stable(
        rel_context
    ) && $stable(
        rel_meta
    );
  endproperty
  assert property (release_stable)
  else $error("release changed while not taken");

  // Queues and stash within their size
  assert property (@(posedge clk) disable iff (!rst_n) stash_used <= (SLOT_W + 1)'(SZ.stash_entries))
  else $error("stash over capacity");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(follow_count) <= FOLLOW_DEPTH)
  else $error("follow-on queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(release_count) <= RELEASE_DEPTH)
  else $error("release queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) decide_unicast && store_insert |-> store_insert_room)
  else $error("insert without room in the store");
`endif

  // Every buffer taken in once and released once
  afa_reorder_buffer_check u_buffer_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_valid    (rdesc_valid && rdesc_ready),
      .take_buffer   (rdesc_buffer),
      .release_valid (rel_valid && rel_ready && rel_has_buffer),
      .release_buffer(rel_buffer)
  );

  // Descriptors taken in are released, dropped or still held
  logic [TALLY_W-1:0] taken;
  logic [TALLY_W-1:0] returned;
  logic [TALLY_W-1:0] in_store;
  logic [TALLY_W-1:0] in_queue;
  logic [TALLY_W-1:0] in_decision;
  logic [2:0] queued_buffers;
  logic [2:0] removed;

  always_comb begin
    queued_buffers = '0;
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      queued_buffers = queued_buffers + 3'(push_valid[i] && push_entry[i].has_buffer);
    end
    removed = '0;
    for (int i = 0; i < LOOKUP_WIDTH; i++)
    removed = removed + 3'(decide_unicast && store_remove[i]);
  end

  assign in_decision = TALLY_W'(compare_arrival)
      + TALLY_W'(decide_valid && (decide_kind inside {OP_ARRIVE, OP_MCAST}));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      returned <= '0;
      in_store <= '0;
      in_queue <= '0;
    end else begin
      taken <= taken + TALLY_W'(rdesc_valid && rdesc_ready);
      returned <= returned + TALLY_W'(rel_valid && rel_ready && rel_has_buffer);
      in_store <= in_store + TALLY_W'(decide_unicast && store_insert) - TALLY_W'(removed);
      in_queue <= in_queue + TALLY_W'(queued_buffers)
          - TALLY_W'(rel_valid && rel_ready && rel_has_buffer);
    end
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
      (taken - returned) == (in_store + in_queue + in_decision))
  else
    $error(
        "descriptor count mismatch: taken %0d returned %0d store %0d queue %0d",
        taken,
        returned,
        in_store,
        in_queue
    );

  // Contexts in range
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_unicast |-> 32'(decide_context) < CONTEXTS)
  else $error("context %0d out of range", decide_context);

  assert property (@(posedge clk) disable iff (!rst_n) decide_unicast |-> slice_of(
      decide_context
  ) == 1'(SLICE))
  else $error("context %0d decided in slice %0d", decide_context, SLICE);
`endif

  // Releases in order per context, no sequence released twice. A proof follows one context, any
  // of them, to keep its state small.
`ifdef FORMAL
  localparam int unsigned TRACKED = 1;
`else
  localparam int unsigned TRACKED = CONTEXTS;
`endif
  localparam int unsigned TRACK_W = (TRACKED > 1) ? $clog2(TRACKED) : 1;
  localparam int unsigned RESTARTS = 8;
  localparam int unsigned RESTART_W = $clog2(RESTARTS + 1);

  logic [TRACKED-1:0] delivered_any;
  logic [TRACKED-1:0][SEQ_W-1:0] delivered_last;
  logic [TRACKED-1:0][RESTART_W-1:0] restart_count;
  logic [TRACKED-1:0][RESTARTS-1:0][TALLY_W-1:0] restart_at;
  logic [TALLY_W-1:0] pushed;
  logic [TALLY_W-1:0] popped;
  logic [TRACK_W-1:0] rel_index;
  logic [TRACK_W-1:0] decide_index;
  logic rel_tracked;
  logic decide_tracked;
  logic [SEQ_W-1:0] rel_step;
  logic rel_restart;
  logic [3:0] pushes;

`ifdef FORMAL
  logic [CONTEXT_W-1:0] watched;

  always_ff @(posedge clk) watched <= watched;

  assign rel_index = '0;
  assign decide_index = '0;
  assign rel_tracked = rel_context == watched;
  assign decide_tracked = decide_context == watched;
`else
  assign rel_index = TRACK_W'(rel_context);
  assign decide_index = TRACK_W'(decide_context);
  assign rel_tracked = 1'b1;
  assign decide_tracked = 1'b1;
`endif
  assign rel_step = rel_meta.seq - delivered_last[rel_index];

  // Restarts of a context whose first release is still queued, oldest first. A release that
  // reaches one or more of them starts a new sequence space.
  logic pop_tracked;
  logic restart_now;
  logic [RESTART_W-1:0] reached;
  logic [RESTARTS-1:0][TALLY_W-1:0] kept_at;
  logic [RESTART_W-1:0] kept_count;
  logic [RESTARTS-1:0][TALLY_W-1:0] next_at;
  logic [RESTART_W-1:0] next_count;
  logic restart_overflow;

  assign pop_tracked = rel_valid && rel_ready && !rel_meta.mcast && rel_tracked;
  assign restart_now = decide_unicast && decide_tracked && ctx_write && (tag_next != tag_now);
  assign rel_restart = (reached != '0);

  always_comb begin
    reached = '0;
    for (int i = 0; i < RESTARTS; i++) begin
      logic [TALLY_W-1:0] distance;
      distance = popped - restart_at[rel_index][i];
      if ((i < 32'(restart_count[rel_index])) && !distance[TALLY_W-1]) reached = RESTART_W'(i + 1);
    end

    kept_at = restart_at[rel_index];
    kept_count = restart_count[rel_index];
    if (pop_tracked) begin
      for (int i = 0; i < RESTARTS; i++) begin
        kept_at[i] = ((i + 32'(reached)) < RESTARTS) ? restart_at[rel_index][i+32'(reached)] : '0;
      end
      kept_count = restart_count[rel_index] - reached;
    end

    next_at = (rel_index == decide_index) ? kept_at : restart_at[decide_index];
    next_count = (rel_index == decide_index) ? kept_count : restart_count[decide_index];
    restart_overflow = restart_now && (32'(next_count) >= RESTARTS);
    if (restart_now && (32'(next_count) < RESTARTS)) begin
      next_at[next_count] = pushed;
      next_count = next_count + 1'b1;
    end
  end

  always_comb begin
    pushes = '0;
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      pushes = pushes + 4'(push_valid[i]) + 4'(push_abort[i]);
    end
    pushes = pushes + 4'(push_tail);
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) !restart_overflow)
  else $error("more than %0d restarts of context %0d queued", RESTARTS, decide_context);

  // The queue takes at most one lookup's width of releases a cycle
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pushes) <= LOOKUP_WIDTH)
  else $error("%0d releases from one decision", pushes);
`endif

  // A new tag starts a new sequence space from the releases of the op that changed it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered_any <= '0;
      restart_count <= '0;
      pushed <= '0;
      popped <= '0;
    end else begin
      pushed <= pushed + TALLY_W'(pushes);
      popped <= popped + TALLY_W'(rel_valid && rel_ready);
      if (pop_tracked) begin
        if (rel_restart) delivered_any[rel_index] <= 1'b0;
        if (rel_op == REL_DELIVER) begin
          delivered_any[rel_index]  <= 1'b1;
          delivered_last[rel_index] <= rel_meta.seq;
        end
        restart_at[rel_index] <= kept_at;
        restart_count[rel_index] <= kept_count;
      end
      if (restart_now) begin
        restart_at[decide_index] <= next_at;
        restart_count[decide_index] <= next_count;
      end
    end
  end

  // Follow the open packet of every context as the egress buffer sees it
  logic [TRACKED-1:0] packet_open;
  logic rel_unicast;
  logic rel_deliver;
  logic rel_in_order;
  logic rel_continues;

  assign rel_unicast = rel_valid && rel_ready && !rel_meta.mcast && rel_tracked;
  assign rel_deliver = rel_unicast && (rel_op == REL_DELIVER);
  assign rel_in_order = (rel_step != '0) && !rel_step[SEQ_W-1];
  assign rel_continues = packet_open[rel_index] && delivered_any[rel_index] && !rel_restart
      && (rel_step == SEQ_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= '0;
    end else if (rel_unicast) begin
      if (rel_op == REL_ABORT) packet_open[rel_index] <= 1'b0;
      if (rel_op == REL_DELIVER) packet_open[rel_index] <= !rel_meta.eop;
    end
  end

`ifdef FORMAL
  logic rel_waiting;
  logic [$bits(afa_rel_op_e)+EBUF_W+CONTEXT_W+$bits(afa_rx_meta_t)-1:0] rel_before;

  always_ff @(posedge clk) begin
    if (!rst_n) rel_waiting <= 1'b0;
    else rel_waiting <= rel_valid && !rel_ready;
    rel_before <= {rel_op, rel_buffer, rel_context, rel_meta};
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (rel_waiting) begin
        assert (rel_valid);
        assert ({rel_op, rel_buffer, rel_context, rel_meta} == rel_before);
      end
      assert (stash_used <= (SLOT_W + 1)'(SZ.stash_entries));
      assert (32'(follow_count) <= FOLLOW_DEPTH);
      assert (32'(release_count) <= RELEASE_DEPTH);
      if (decide_unicast && store_insert) assert (store_insert_room);
      assert ((taken - returned) == (in_store + in_queue + in_decision));
      if (decide_unicast) begin
        assert (32'(decide_context) < CONTEXTS);
        assert (slice_of(decide_context) == 1'(SLICE));
      end
      assert (32'(pushes) <= LOOKUP_WIDTH);
      assert (!restart_overflow);
      if (rel_deliver && delivered_any[rel_index] && !rel_restart) assert (rel_in_order);
      if (rel_deliver && rel_meta.sop) assert (!packet_open[rel_index]);
      if (rel_deliver && !rel_meta.sop) assert (rel_continues);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_deliver && delivered_any[rel_index] && !rel_restart |-> rel_in_order)
  else
    $error(
        "context %0d released seq %0d after %0d",
        rel_context,
        rel_meta.seq,
        delivered_last[rel_index]
    );

  // Deliver a packet whole: a start only after the last packet ended or was aborted, and every
  // later cell right after the one before
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_deliver && rel_meta.sop |-> !packet_open[rel_index])
  else
    $error("context %0d started a packet at seq %0d inside an open one", rel_context, rel_meta.seq);

  assert property (@(posedge clk) disable iff (!rst_n) rel_deliver && !rel_meta.sop |-> rel_continues)
  else
    $error(
        "context %0d delivered seq %0d after %0d outside a whole packet",
        rel_context,
        rel_meta.seq,
        delivered_last[rel_index]
    );
`endif

  // Every buffer leaves within the longer of the gap timeout and the skew hold, plus a slack. A
  // cycle without room in the release queue is not counted, and a purge step restarts the count,
  // because the cells of an abandoned tag leave only with its walk. Both slacks hold the bound on
  // expiry detection of the reorder guide. The proof adds 12 cycles for the scan that follows,
  // and the simulation lets every held cell of the slice and both queues go first.
  localparam int unsigned SLICE_CONTEXTS = CONTEXTS / REORDER_SLICES;
  localparam int unsigned TIMER_ROWS = (SLICE_CONTEXTS + 15) / 16;
  localparam int unsigned ROW_MATES = (SLICE_CONTEXTS < 16) ? SLICE_CONTEXTS - 1 : 15;
  localparam int unsigned DETECT_BOUND = (SLICE_CONTEXTS + ROW_MATES) * TIMER_TURN
      + 2 * TIMER_ROWS + 3;
`ifdef FORMAL
  localparam int unsigned PROGRESS_SLACK = DETECT_BOUND + 12;
`else
  localparam int unsigned PROGRESS_SLACK = SZ.reorder_sets * SZ.reorder_ways + SZ.stash_entries
      + DETECT_BOUND + FOLLOW_DEPTH + RELEASE_DEPTH + 32;
`endif
  localparam int unsigned AGE_W = 20;

  logic [EBUF_W-1:0] aged_buffer;
  logic aged_inside;
  logic [AGE_W-1:0] age;
  logic [AGE_W-1:0] age_limit;
  logic aged_take;
  logic aged_leave;
  logic engine_free;

  assign engine_free = (32'(RELEASE_DEPTH) - 32'(release_count)) >= 4 * LOOKUP_WIDTH;
  assign age_limit = AGE_W'((gap_cycles > skew_cycles) ? gap_cycles : skew_cycles)
      + AGE_W'(PROGRESS_SLACK);

  always_comb begin
    aged_leave = 1'b0;
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      if (push_valid[i] && push_entry[i].has_buffer && (push_entry[i].buffer == aged_buffer)) begin
        aged_leave = 1'b1;
      end
    end
  end

`ifdef FORMAL
  assign aged_take = rdesc_valid && rdesc_ready && (rdesc_buffer == aged_buffer);

  always_ff @(posedge clk) aged_buffer <= aged_buffer;
`else
  // Follow the next buffer taken in once the last one has left
  assign aged_take = rdesc_valid && rdesc_ready && !aged_inside;

  always_ff @(posedge clk) begin
    if (aged_take) aged_buffer <= rdesc_buffer;
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_inside <= 1'b0;
      age <= '0;
    end else if (aged_leave) begin
      aged_inside <= 1'b0;
    end else if (aged_take) begin
      aged_inside <= 1'b1;
      age <= '0;
    end else if (decide_valid && (decide_kind == OP_PURGE)) begin
      age <= '0;
    end else if (aged_inside && engine_free && (age != '1)) begin
      age <= age + 1'b1;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && aged_inside) a_held_progress_proof : assert (age <= age_limit);
  end
`else
  a_held_progress :
  assert property (@(posedge clk) disable iff (!rst_n) aged_inside |-> age <= age_limit)
  else $error("buffer %0d held for %0d cycles, limit %0d", aged_buffer, age, age_limit);
`endif

  // Keep the tracked runs ahead of the expected cell, the mid run below the far run, and no more
  // cells in them than the context holds. The skip at a gap timeout takes the first held cell
  // from these runs when they hold the count.
  logic [SEQ_W-1:0] far_span;
  logic [SEQ_W-1:0] mid_span;
  logic [SEQ_W:0] tracked_cells;
  logic far_placed;
  logic mid_placed;
  logic mid_below_far;
  logic tracked_valid;
  logic tracked_written;

  // Take the spans modulo the sequence space, as a run can cross the wrap
  assign far_span = ctx_after.far_held - ctx_after.far_run;
  assign mid_span = ctx_after.mid_held - ctx_after.mid_run;
  assign tracked_cells = (SEQ_W + 1)'(far_span) + 1'b1
      + (ctx_after.mid_valid ? (SEQ_W + 1)'(mid_span) + 1'b1 : '0);
  assign tracked_written = decide_unicast && ctx_write && (ctx_after.mode == MODE_RUN)
      && (ctx_after.held != '0);
  assign far_placed = !seq_newer(ctx_after.expected, ctx_after.far_run);
  assign mid_placed = !seq_newer(ctx_after.expected, ctx_after.mid_run) && mid_below_far;
  assign mid_below_far = seq_newer(ctx_after.far_run, ctx_after.mid_held);
  assign tracked_valid = (tracked_cells <= (SEQ_W + 1)'(ctx_after.held)) && far_placed
      && (!ctx_after.mid_valid || mid_placed);

  // Check this in simulation only. In the order proof it took the solver over ten times as long
  // as the rest of the proof.
`ifndef FORMAL
  a_tracked_runs :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_written |-> tracked_valid)
  else
    $error(
        "context %0d tracks %0d held cells of %0d, expected %0d, mid %0d to %0d, far %0d to %0d",
        decide_context,
        tracked_cells,
        ctx_after.held,
        ctx_after.expected,
        ctx_after.mid_run,
        ctx_after.mid_held,
        ctx_after.far_run,
        ctx_after.far_held
    );

  // Keep a walk going while the arrival of the oldest held cell is unknown, as the gap timer
  // stops until the walk finds it
  a_oldest_sought :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_written |-> ctx_after.oldest_known || ctx_after.walking)
  else $error("context holds %0d cells with its oldest unknown and no walk", ctx_after.held);
`endif

  // Release of one to four cells by one operation
  for (genvar count = 1; count <= LOOKUP_WIDTH; count++) begin : g_release_cover
    c_release :
    cover property (@(posedge clk) disable iff (!rst_n) $countones(push_valid) == count);
  end

  // Held cells released by one arrival or scan
  logic [2:0] held_released;

  assign held_released = 3'($countones(push_valid & store_remove));

  for (genvar count = 1; count <= LOOKUP_WIDTH; count++) begin : g_held_cover
    c_release_held :
    cover property (@(posedge clk) disable iff (!rst_n)
        decide_unicast && (decide_kind inside {OP_ARRIVE, OP_SCAN}) && held_released == 3'(count));
  end

  c_arrival_fills_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_unicast && decide_kind == OP_ARRIVE && held_released != '0);

  // Operation kinds
  c_op_arrive :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_kind == OP_ARRIVE);

  c_op_scan :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_kind == OP_SCAN);

  c_op_purge :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_kind == OP_PURGE);

  c_op_timer :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_kind == OP_TIMER);

  c_op_multicast :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_kind == OP_MCAST);

  // Gap timeout and full stash
  c_gap_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) gap_timeout);

  c_gap_timeout_at_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_unicast && gap_skip && ctx_write && expected_after < expected_before);

  c_stash_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_used == (SLOT_W + 1)'(SZ.stash_entries));

endmodule

bind afa_reorder_slice afa_reorder_slice_check #(
    .SZ           (SZ),
    .SLICE        (SLICE),
    .FOLLOW_DEPTH (FOLLOW_DEPTH),
    .RELEASE_DEPTH(RELEASE_DEPTH),
    .TIMER_TURN   (TIMER_TURN)
) u_reorder_slice_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .rdesc_valid      (arrival_valid),
    .rdesc_ready      (arrival_take),
    .rdesc_buffer     (arrival_buffer),
    .rel_valid        (release_valid),
    .rel_ready        (release_pop),
    .rel_op           (release_head.op),
    .rel_has_buffer   (release_head.has_buffer),
    .rel_buffer       (release_head.buffer),
    .rel_context      (release_head.context_id),
    .rel_meta         (release_head.meta),
    .compare_arrival  (s1_valid && (s1_op.kind inside {OP_ARRIVE, OP_MCAST})),
    .decide_valid     (s2_valid),
    .decide_kind      (s2_op.kind),
    .decide_context   (s2_op.context_id),
    .decide_unicast   (s2_unicast),
    .tag_now          (tag_now),
    .tag_next         (ctx_next.tag),
    .ctx_write        (ctx_write),
    .store_insert     (insert),
    .store_remove     (remove),
    .store_insert_room(u_store.insert_room),
    .push_entry       (push_entry),
    .push_valid       (push_valid),
    .push_abort       (push_abort),
    .push_tail        (push_tail),
    .stash_used       (stash_used),
    .follow_count     (8'(follow_queued)),
    .release_count    (8'(release_count)),
    .gap_cycles       (gap_timeout),
    .skew_cycles      (skew_hold),
    .gap_timeout      (count_gap_timeout_pulse),
    .gap_skip         (count_gap_timeout),
    .expected_before  (ctx_candidate[ctx_forward].expected),
    .expected_after   (ctx_next.expected),
    .ctx_after        (ctx_next)
);
