// Reorder engine slice

module afa_reorder_slice
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter afa_size_t   SZ    = SIZE_FULL,
    parameter int unsigned SLICE = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [TIME_W-1:0]                   now,
    input  logic [      15:0]                   gap_timeout,
    input  logic [      19:0]                   open_timeout,
    input  logic [      15:0]                   skew_hold,
    input  logic [      15:0]                   gap_timeout_next,
    input  logic [      19:0]                   open_timeout_next,
    input  logic [      15:0]                   skew_hold_next,
    input  logic [     255:0][GENERATION_W-1:0] peer_generation,
    output logic                                ready,

    // Descriptors of this slice's contexts
    input  logic                      arrival_valid,
    input  logic         [EBUF_W-1:0] arrival_buffer,
    input  afa_rx_meta_t              arrival_meta,
    output logic                      arrival_take,

    // Decisions in the order they were made
    output logic         release_valid,
    output afa_release_t release_head,
    input  logic         release_pop,

    output logic hold,
    output logic [SLOT_W:0] stash_used,
    output logic count_duplicate_pulse,
    output logic count_gap_timeout_pulse,
    output logic count_open_timeout_pulse,
    output logic count_resync_pulse,
    output logic mc_table_drop_pulse
);

  localparam int unsigned CONTEXTS = SZ.contexts / REORDER_SLICES;
  localparam int unsigned CONTEXT_IDX_W = $clog2(CONTEXTS);
  localparam int unsigned CLASS_SHIFT = $clog2(SZ.classes);
  localparam int unsigned STASH = SZ.stash_entries;
  localparam int unsigned HOLD_FREE = (STASH / 4 > 2) ? STASH / 4 : 2;
  localparam int unsigned CTX_W = $bits(afa_ctx_t);
  localparam int unsigned RELEASE_DEPTH = 64;
  localparam int unsigned RELEASE_PTR_W = $clog2(RELEASE_DEPTH);
  localparam int unsigned FOLLOW_DEPTH = 8;
  localparam int unsigned FOLLOW_PTR_W = $clog2(FOLLOW_DEPTH);
  localparam int unsigned SCAN_PASSES = 3;
  localparam int unsigned TIMER_TURN = 4;
  localparam int unsigned TURN_W = $clog2(TIMER_TURN);
  localparam bit MCAST = (SLICE == 0);

  // Context index within the slice, the slice bit is implied
  function automatic logic [CONTEXT_IDX_W-1:0] local_index(input logic [CONTEXT_W-1:0] context_id);
    return CONTEXT_IDX_W'(context_id >> 1);
  endfunction

  function automatic logic [CONTEXT_W-1:0] global_context(input logic [CONTEXT_IDX_W-1:0] index);
    logic [CONTEXT_W-1:0] context_id;
    context_id = CONTEXT_W'({index, 1'b0});
    context_id[0] = 1'(SLICE) ^ (^index);
    return context_id;
  endfunction

  // Split a context into source and class
  function automatic afa_rx_meta_t context_meta(input logic [CONTEXT_W-1:0] context_id);
    afa_rx_meta_t meta;
    meta = '0;
    meta.source = ADAPTER_W'(context_id >> CLASS_SHIFT);
    meta.tclass = CLASS_W'(context_id) & CLASS_W'(SZ.classes - 1);
    return meta;
  endfunction

  // The gap timer also runs while a walk looks for the first held cell past the gap, and stops
  // while a walk looks for the oldest held cell or once the gap has timed out
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the timer fields of the context are read
  function automatic afa_timer_kind_e timer_kind(input afa_ctx_t state);
    logic held;
    logic searching;
    held = (state.held != '0);
    searching = state.walking && !state.lapsed && (state.walk_pos != state.expected);
    if (state.mode == MODE_GATHER) return TIMER_SKEW;
    if ((state.mode == MODE_RUN) && held && state.oldest_known && (state.next_known || searching)) begin
      return TIMER_GAP;
    end
    if ((state.mode == MODE_RUN) && !held && state.open) return TIMER_OPEN;
    return TIMER_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Context clearing sweep after reset
  logic [CONTEXT_IDX_W:0] sweep_context;
  logic sweep_active;
  logic store_ready;
  logic engine_ready;

  assign sweep_active = (sweep_context < (CONTEXT_IDX_W + 1)'(CONTEXTS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_context <= '0;
      engine_ready  <= 1'b0;
    end else begin
      if (sweep_active) sweep_context <= sweep_context + 1'b1;
      engine_ready <= !sweep_active && store_ready;
    end
  end

  // Follow-on operations
  afa_op_t follow_fifo[FOLLOW_DEPTH];
  logic [FOLLOW_PTR_W-1:0] follow_read;
  logic [FOLLOW_PTR_W-1:0] follow_write;
  logic [FOLLOW_PTR_W:0] follow_count;
  logic [FOLLOW_PTR_W:0] follow_queued;
  logic follow_push;
  logic follow_pop;
  afa_op_t follow_in;
  logic follow_late_valid;
  logic follow_late_push;
  logic follow_late_walk;
  afa_op_t follow_late_decided;
  afa_op_t follow_late_op;

  // Release queue
  afa_release_t release_fifo[RELEASE_DEPTH];
  logic [RELEASE_PTR_W-1:0] release_read;
  logic [RELEASE_PTR_W-1:0] release_write;
  logic [RELEASE_PTR_W:0] release_count;
  logic [2:0] release_push_count;

  // Compare and decision stages
  logic s1_valid;
  afa_op_t s1_op;
  logic s2_valid;
  afa_op_t s2_op;
  logic [1:0] in_flight;

  // Timer and multicast requests
  logic timer_valid;
  logic [CONTEXT_W-1:0] timer_context;
  logic timer_take;
  logic mc_timer_valid;
  logic [MC_INDEX_W-1:0] mc_timer_index;

  // Select one operation a cycle
  logic room_follow;
  logic room_new;
  logic room_release;
  logic room_stash;
  logic select_valid;
  afa_op_t select_op;
  logic take_arrival;
  logic search_step;

  // Leave room for the releases, follow-on and stash entry of every operation in flight
  assign in_flight = 2'(s1_valid) + 2'(s2_valid);
  assign room_release = ((RELEASE_PTR_W + 1)'(RELEASE_DEPTH) - release_count)
      >= (RELEASE_PTR_W + 1)'(4 * LOOKUP_WIDTH);
  assign room_follow = (32'(follow_queued) + 32'(in_flight)) <= FOLLOW_DEPTH;
  assign room_new = (32'(follow_queued) + 32'(in_flight)) < FOLLOW_DEPTH;
  assign room_stash = (32'(stash_used) + 3) <= STASH;

  // Carry a queued scan on an arrival of its context. The arrival takes the bank of its own
  // sequence number and the scan the banks from its position up to that one, so the store needs
  // no second read port. A search past a gap is not carried by an arrival less than a lookup
  // behind it. Arrivals that fill the gap in order would give it one lane a step and hold it just
  // ahead of them.
  afa_op_t follow_head;
  logic [CONTEXT_W-1:0] arrival_context;
  logic [SEQ_W-1:0] head_lead;
  logic scan_same_context;
  logic carry_scan;

  assign follow_head = ((follow_count == '0) && follow_late_valid) ? follow_late_op
      : follow_fifo[follow_read];
  assign arrival_context = CONTEXT_W'({arrival_meta.source, CLASS_SHIFT'(arrival_meta.tclass)});
  assign scan_same_context = arrival_valid && !arrival_meta.mcast && room_stash
      && (follow_head.kind == OP_SCAN) && (follow_head.context_id == arrival_context);
  assign head_lead = follow_head.pos - arrival_meta.seq;
  assign carry_scan = scan_same_context && (arrival_meta.seq[1:0] != follow_head.pos[1:0])
      && !(follow_head.search && (head_lead < SEQ_W'(LOOKUP_WIDTH)));

  // Let an arrival that needs the bank of the queued scan go first, up to three in a row, so that
  // a later arrival can carry the scan
  logic pass_scan;
  logic [$clog2(SCAN_PASSES+1)-1:0] scan_passed;

  assign pass_scan = scan_same_context && room_new && (32'(scan_passed) < SCAN_PASSES)
      && (arrival_meta.seq[1:0] == follow_head.pos[1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) scan_passed <= '0;
    else if (select_valid) scan_passed <= pass_scan ? scan_passed + 1'b1 : '0;
  end

  // Carry the scan that the last scan of the context will queue if its run goes on, before it is
  // queued, to hide the three cycles from one scan to the next. The decision checks the position
  // like that of any scan, so a wrong guess does nothing.
  logic guess_valid;
  logic [CONTEXT_W-1:0] guess_context;
  logic [SEQ_W-1:0] guess_pos;
  logic guess_search;
  logic [SEQ_W-1:0] guess_lead;
  logic carry_guess;

  assign guess_lead = guess_pos - arrival_meta.seq;
  assign carry_guess = guess_valid && arrival_valid && !arrival_meta.mcast && room_stash
      && room_new && (guess_context == arrival_context)
      && (arrival_meta.seq[1:0] != guess_pos[1:0])
      && !(guess_search && (guess_lead < SEQ_W'(LOOKUP_WIDTH)));

  // Give each timer scan an operation by the TIMER_TURN-th cycle in which it is offered and the
  // engine could take a new operation, whatever the arrivals and the follow-on queue
  logic engine_open;
  logic [TURN_W-1:0] timer_waited;
  logic [TURN_W-1:0] mc_timer_waited;
  logic timer_due;
  logic mc_timer_due;
  logic mc_timer_take;

  assign engine_open = engine_ready && room_release && room_new;
  assign timer_due = (timer_waited == TURN_W'(TIMER_TURN - 1));
  assign mc_timer_due = (mc_timer_waited == TURN_W'(TIMER_TURN - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_waited <= '0;
      mc_timer_waited <= '0;
    end else begin
      if (timer_take || !timer_valid) timer_waited <= '0;
      else if (engine_open && !timer_due) timer_waited <= timer_waited + 1'b1;

      if (mc_timer_take || !mc_timer_valid) mc_timer_waited <= '0;
      else if (engine_open && !mc_timer_due) mc_timer_waited <= mc_timer_waited + 1'b1;
    end
  end

  always_comb begin
    select_op = '0;
    select_valid = 1'b0;
    follow_pop = 1'b0;
    timer_take = 1'b0;
    mc_timer_take = 1'b0;
    take_arrival = 1'b0;
    search_step = 1'b0;

    if (engine_ready && room_release) begin
      if (timer_due && timer_valid && room_new) begin
        select_op.kind = OP_TIMER;
        select_op.context_id = timer_context;
        select_valid = 1'b1;
        timer_take = 1'b1;
      end else if (mc_timer_due && mc_timer_valid && room_new) begin
        select_op.kind = OP_MC_TIMER;
        select_op.context_id = CONTEXT_W'(mc_timer_index);
        select_valid = 1'b1;
        mc_timer_take = 1'b1;
      end else if ((follow_queued != '0) && room_follow && !pass_scan) begin
        select_op = follow_head;
        select_valid = 1'b1;
        follow_pop = 1'b1;

        if (carry_scan) begin
          select_op.kind = OP_ARRIVE;
          select_op.scan = 1'b1;
          select_op.scan_lanes = arrival_meta.seq[1:0] - follow_head.pos[1:0];
          select_op.buffer = arrival_buffer;
          select_op.meta = arrival_meta;
          take_arrival = 1'b1;
        end
      end else if (carry_guess) begin
        select_op.kind = OP_ARRIVE;
        select_op.context_id = arrival_context;
        select_op.pos = guess_pos;
        select_op.scan = 1'b1;
        select_op.scan_lanes = arrival_meta.seq[1:0] - guess_pos[1:0];
        select_op.search = guess_search;
        select_op.buffer = arrival_buffer;
        select_op.meta = arrival_meta;
        select_valid = 1'b1;
        take_arrival = 1'b1;
      end else if (mc_timer_valid && room_new) begin
        select_op.kind = OP_MC_TIMER;
        select_op.context_id = CONTEXT_W'(mc_timer_index);
        select_valid = 1'b1;
        mc_timer_take = 1'b1;
      end else if (timer_valid && room_new) begin
        select_op.kind = OP_TIMER;
        select_op.context_id = timer_context;
        select_valid = 1'b1;
        timer_take = 1'b1;
      end else if (arrival_valid && room_new && (arrival_meta.mcast || room_stash)) begin
        select_op.kind = arrival_meta.mcast ? OP_MCAST : OP_ARRIVE;
        select_op.context_id = arrival_context;
        select_op.pos = arrival_meta.seq;
        select_op.buffer = arrival_buffer;
        select_op.meta = arrival_meta;
        select_valid = 1'b1;
        take_arrival = 1'b1;
      end else if (guess_valid && guess_search && room_new) begin
        // Take the guessed step of a search in a cycle that nothing else takes, so that a search
        // is not held to one step for every three cycles of the loop
        select_op.kind = OP_SCAN;
        select_op.context_id = guess_context;
        select_op.pos = guess_pos;
        select_op.search = 1'b1;
        select_valid = 1'b1;
        search_step = 1'b1;
      end
    end
  end

  assign arrival_take = take_arrival;


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= select_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_op <= select_op;
    s2_op <= s1_op;
  end

  // Context RAM, the compare stage merges the two writes its read missed and the decision stage
  // the one made while it compared
  logic [CTX_W-1:0] ctx_rdata;
  logic ctx_wr_valid;
  logic [CONTEXT_IDX_W-1:0] ctx_wr_addr;
  afa_ctx_t ctx_wr_data;
  logic ctx_old_valid;
  logic [CONTEXT_IDX_W-1:0] ctx_old_addr;
  afa_ctx_t ctx_old_data;
  afa_ctx_t ctx_s1;
  afa_ctx_t ctx_s2_read;
  logic [TAG_W-1:0] tag_now;
  logic [CONTEXT_IDX_W-1:0] s1_addr;
  logic [CONTEXT_IDX_W-1:0] s2_addr;

  assign s1_addr = local_index(s1_op.context_id);
  assign s2_addr = local_index(s2_op.context_id);

  afa_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH(CTX_W),
      .COLLISION("DISCARD")
  ) u_context (
      .clk  (clk),
      .read (select_valid),
      .raddr(local_index(select_op.context_id)),
      .rdata(ctx_rdata),
      .write(sweep_active || ctx_wr_valid),
      .waddr(sweep_active ? CONTEXT_IDX_W'(sweep_context) : ctx_wr_addr),
      .wdata(sweep_active ? '0 : ctx_wr_data)
  );

  always_comb begin
    ctx_s1 = afa_ctx_t'(ctx_rdata);
    if (ctx_old_valid && (ctx_old_addr == s1_addr)) ctx_s1 = ctx_old_data;
    if (ctx_wr_valid && (ctx_wr_addr == s1_addr)) ctx_s1 = ctx_wr_data;
  end

  // Register the forwarding select a cycle early. The decision is made from both the read and the
  // forwarded context and the select only picks the outcome, so it stays off the decision logic.
  logic ctx_forward;

  always_ff @(posedge clk) begin
    ctx_s2_read <= ctx_s1;
  end

  // Age the stamps of the context for the decision cycle. The time base counts one a cycle and the
  // settings of the next cycle are given, so the decision tests no stamp against the time itself.
  logic [TIME_W-1:0] now_next;
  afa_ctx_age_t age_s2_read;

  assign now_next = now + 1'b1;

  always_ff @(posedge clk) begin
    age_s2_read <=
        ctx_age_of(ctx_s1, now_next, gap_timeout_next, open_timeout_next, skew_hold_next);
  end

  assign tag_now = ctx_forward ? ctx_wr_data.tag : ctx_s2_read.tag;

  // Descriptor store
  afa_hit_t [LOOKUP_WIDTH-1:0] hit;
  logic [LOOKUP_WIDTH-1:0] hit_old;
  logic [LOOKUP_WIDTH-1:0] remove;
  logic insert;
  afa_held_t insert_entry;
  logic s2_unicast;
  logic [TAG_W-1:0] lookup_tag;
  logic [TAG_W-1:0] decide_tag;

  assign s2_unicast = s2_valid && (s2_op.kind inside {OP_ARRIVE, OP_SCAN, OP_PURGE, OP_TIMER});
  assign lookup_tag = (s1_op.kind == OP_PURGE) ? s1_op.tag : ctx_s1.tag;
  assign decide_tag = (s2_op.kind == OP_PURGE) ? s2_op.tag : tag_now;

  afa_reorder_store #(
      .SZ(SZ)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (store_ready),
      .read_valid      (select_valid),
      .read_context    (select_op.context_id),
      .read_pos        (select_op.pos),
      .read_carry      (select_op.scan),
      .read_arrival    (select_op.meta.seq),
      .lookup_tag      (lookup_tag),
      .now_next        (now_next),
      .gap_timeout_next(gap_timeout_next),
      .decide_tag      (decide_tag),
      .hit             (hit),
      .hit_old         (hit_old),
      .remove          (s2_unicast ? remove : '0),
      .insert          (s2_unicast && insert),
      .insert_entry    (insert_entry),
      .stash_used      (stash_used)
  );

  // Context decision
  afa_ctx_t ctx_next;
  logic ctx_write;
  logic follow_valid;
  logic count_duplicate;
  logic count_gap_timeout;
  logic count_open_timeout;
  logic count_resync;
  logic [GENERATION_W-1:0] generation;
  afa_ctx_t ctx_candidate[2];
  afa_ctx_age_t age_candidate[2];
  afa_ctx_age_t age_out_candidate[2];
  afa_ctx_age_t age_wr_data;
  afa_age_t [LOOKUP_WIDTH-1:0] hit_age_next;
  afa_decision_t decision_candidate[2];
  afa_decision_t decision;

  // Sample the peer generation in the compare stage, a change is acted on lazily anyway
  always_ff @(posedge clk) begin
    generation <= peer_generation[context_meta(s1_op.context_id).source];
  end

  assign ctx_candidate[0] = ctx_s2_read;
  assign ctx_candidate[1] = ctx_wr_data;
  assign age_candidate[0] = age_s2_read;
  assign age_candidate[1] = age_wr_data;

  // Age the looked-up stamps for the next cycle, in case the decision times the context from one
  always_comb begin
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      hit_age_next[i] =
          age_of(hit[i].entry.stamp, now_next, gap_timeout_next, open_timeout_next, skew_hold_next);
    end
  end

  // Decide from the read context and from the forwarded one
  for (genvar candidate = 0; candidate < 2; candidate++) begin : g_decide
    afa_reorder_decide u_decide (
        .op                (s2_op),
        .ctx_in            (ctx_candidate[candidate]),
        .age_in            (age_candidate[candidate]),
        .generation        (generation),
        .hit               (hit),
        .hit_old           (hit_old),
        .hit_age_next      (hit_age_next),
        .now               (now),
        .gap_timeout       (gap_timeout),
        .open_timeout      (open_timeout),
        .skew_hold         (skew_hold),
        .gap_timeout_next  (gap_timeout_next),
        .open_timeout_next (open_timeout_next),
        .skew_hold_next    (skew_hold_next),
        .ctx_out           (decision_candidate[candidate].ctx),
        .age_out           (age_out_candidate[candidate]),
        .ctx_write         (decision_candidate[candidate].ctx_write),
        .lane_valid        (decision_candidate[candidate].lane_valid),
        .lane_deliver      (decision_candidate[candidate].lane_deliver),
        .lane_abort        (decision_candidate[candidate].lane_abort),
        .tail_abort        (decision_candidate[candidate].tail_abort),
        .remove            (decision_candidate[candidate].remove),
        .insert            (decision_candidate[candidate].insert),
        .insert_entry      (decision_candidate[candidate].insert_entry),
        .follow_valid      (decision_candidate[candidate].follow_valid),
        .follow_op         (decision_candidate[candidate].follow_op),
        .follow_at_walk    (decision_candidate[candidate].follow_at_walk),
        .follow_at_end     (decision_candidate[candidate].follow_at_end),
        .count_duplicate   (decision_candidate[candidate].count_duplicate),
        .count_gap_timeout (decision_candidate[candidate].count_gap_timeout),
        .count_open_timeout(decision_candidate[candidate].count_open_timeout),
        .count_resync      (decision_candidate[candidate].count_resync)
    );
  end

  // Pick the outcome
  assign decision = decision_candidate[ctx_forward];
  assign ctx_next = decision.ctx;
  assign ctx_write = decision.ctx_write;
  assign remove = decision.remove;
  assign insert = decision.insert;
  assign insert_entry = decision.insert_entry;
  assign follow_valid = decision.follow_valid;
  assign follow_in = decision.follow_op;
  assign count_duplicate = decision.count_duplicate;
  assign count_gap_timeout = decision.count_gap_timeout;
  assign count_open_timeout = decision.count_open_timeout;
  assign count_resync = decision.count_resync;

  // Multicast reassembly
  afa_release_t [LOOKUP_WIDTH-1:0] mc_release;
  logic [LOOKUP_WIDTH-1:0] mc_release_valid;
  logic mc_table_full_drop;

  if (MCAST) begin : g_mcast
    afa_reorder_mcast u_mcast (
        .clk            (clk),
        .rst_n          (rst_n),
        .now            (now),
        .timeout        (gap_timeout),
        .op_valid       (s2_valid),
        .op_kind        (s2_op.kind),
        .op_index       (MC_INDEX_W'(s2_op.context_id)),
        .op_buffer      (s2_op.buffer),
        .op_meta        (s2_op.meta),
        .release_entry  (mc_release),
        .release_valid  (mc_release_valid),
        .table_full_drop(mc_table_full_drop),
        .expired_valid  (mc_timer_valid),
        .expired_index  (mc_timer_index)
    );
  end else begin : g_no_mcast
    assign mc_release = '0;
    assign mc_release_valid = '0;
    assign mc_table_full_drop = 1'b0;
    assign mc_timer_valid = 1'b0;
    assign mc_timer_index = '0;
  end

  // Context and timer write-back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr_valid  <= 1'b0;
      ctx_old_valid <= 1'b0;
      ctx_forward   <= 1'b0;
    end else begin
      ctx_wr_valid  <= s2_unicast && ctx_write;
      ctx_old_valid <= ctx_wr_valid;
      ctx_forward   <= s2_unicast && ctx_write && (s2_addr == s1_addr);
    end
  end

  always_ff @(posedge clk) begin
    ctx_wr_addr  <= s2_addr;
    ctx_wr_data  <= ctx_next;
    age_wr_data  <= age_out_candidate[ctx_forward];
    ctx_old_addr <= ctx_wr_addr;
    ctx_old_data <= ctx_wr_data;
  end

  logic [CONTEXT_IDX_W-1:0] timer_local;

  assign timer_context = global_context(timer_local);

  afa_reorder_timer #(
      .CONTEXTS(CONTEXTS)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .init(sweep_active),
      .now(now),
      .gap_timeout(gap_timeout),
      .open_timeout(open_timeout),
      .skew_hold(skew_hold),
      .write(ctx_wr_valid),
      .write_context(ctx_wr_addr),
      .write_timer('{kind: timer_kind(ctx_wr_data), stamp: ctx_wr_data.stamp}),
      .expired_valid(timer_valid),
      .expired_context(timer_local),
      .expired_take(timer_take)
  );

  // Leave the next scan to the scan right behind, or to the search step taken now, when it starts
  // where this lookup ends. The positions are compared from the ops, so only the flag of the
  // decision comes late.
  logic [SEQ_W-1:0] decide_end;
  logic handover;

  assign decide_end = s2_op.pos + (s2_op.scan ? SEQ_W'(s2_op.scan_lanes) : SEQ_W'(LOOKUP_WIDTH));
  assign handover = decision.follow_at_end && ((s1_valid && (s1_op.scan || (s1_op.kind == OP_SCAN))
      && (s1_op.context_id == s2_op.context_id) && (s1_op.pos == decide_end))
      || (search_step && (guess_context == s2_op.context_id) && (guess_pos == decide_end)));

  // Move the guess past every scan taken, and drop it when a scan of its context ends the walk.
  // A scan that found the walk elsewhere writes no context and keeps the guess, because guessed
  // steps of a search overtake the scans queued behind them.
  logic [SEQ_W-1:0] scan_end;
  logic walk_ended;

  assign scan_end = select_op.pos + (select_op.scan ? SEQ_W'(select_op.scan_lanes)
      : SEQ_W'(LOOKUP_WIDTH));
  assign walk_ended = s2_unicast && (s2_op.scan || ((s2_op.kind == OP_SCAN) && ctx_write))
      && (s2_op.context_id == guess_context) && !(follow_valid && (follow_in.kind == OP_SCAN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guess_valid <= 1'b0;
    end else if (walk_ended) begin
      guess_valid <= 1'b0;
    end else if (select_valid && (select_op.kind == OP_SCAN || select_op.scan)) begin
      guess_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid && (select_op.kind == OP_SCAN || select_op.scan)) begin
      guess_context <= select_op.context_id;
      guess_pos <= scan_end;
      guess_search <= select_op.search;
    end
  end

  // Follow-on queue. The entry and push of a decision are registered and applied a cycle later,
  // because the walk that decides them ends too late for the pointers and the slot write. The
  // late push counts as queued, and the late entry is the head when nothing else is stored, so the
  // select sees the queue of an immediate write.
  assign follow_push   = s2_unicast && follow_valid && !handover;
  assign follow_queued = follow_count + (FOLLOW_PTR_W + 1)'(follow_late_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_late_valid <= 1'b0;
      follow_late_push  <= 1'b0;
    end else begin
      follow_late_valid <= s2_valid;
      follow_late_push  <= follow_push;
    end
  end

  always_ff @(posedge clk) begin
    follow_late_decided <= follow_in;
    follow_late_walk <= decision.follow_at_walk;
  end

  // Take the position of a scan from the walk of the written context
  always_comb begin
    follow_late_op = follow_late_decided;
    if (follow_late_walk) follow_late_op.pos = ctx_wr_data.walk_pos;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_read  <= '0;
      follow_write <= '0;
      follow_count <= '0;
    end else begin
      if (follow_late_push) follow_write <= follow_write + 1'b1;
      if (follow_pop) follow_read <= follow_read + 1'b1;
      follow_count <= follow_queued - (FOLLOW_PTR_W + 1)'(follow_pop);
    end
  end

  // Write the free slot under every decision and advance only on a push. Every operation in flight
  // holds a reserved slot, so the write never lands on a queued entry.
  always_ff @(posedge clk) begin
    if (follow_late_valid) follow_fifo[follow_write] <= follow_late_op;
  end

  // Releases of the decision in fixed lanes, looked-up cell i in lane i. The data of a lane does not
  // depend on the context, and only the lane flags come from the decision.
  /* verilator lint_off UNUSEDSIGNAL */
  // The key and stamp of a held entry are not part of the released descriptor
  function automatic afa_rx_meta_t held_meta(input afa_held_t entry, input logic [SEQ_W-1:0] seq);
    afa_rx_meta_t meta;
    meta = context_meta(entry.context_id);
    meta.port = entry.port;
    meta.seq = seq;
    meta.epoch = entry.epoch;
    meta.sop = entry.sop;
    meta.eop = entry.eop;
    meta.poison = entry.poison;
    meta.length = entry.length;
    meta.offset2 = entry.offset2;
    meta.offset3 = entry.offset3;
    return meta;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  afa_release_t [LOOKUP_WIDTH-1:0] lane_entry;

  always_comb begin
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      lane_entry[i].op = decision.lane_deliver[i] ? REL_DELIVER : REL_DROP;
      lane_entry[i].has_buffer = 1'b1;
      lane_entry[i].buffer = hit[i].entry.buffer;
      lane_entry[i].context_id = s2_op.context_id;
      lane_entry[i].meta = held_meta(hit[i].entry, s2_op.pos + SEQ_W'(i) - SEQ_W'(s2_op.scan));
    end

    // Release an arrival from lane 0
    if (s2_op.kind == OP_ARRIVE) begin
      lane_entry[0].buffer = s2_op.buffer;
      lane_entry[0].meta   = s2_op.meta;
    end
  end

  // Register the lanes, then pack them into the queue
  afa_release_t [LOOKUP_WIDTH-1:0] push_entry;
  logic [LOOKUP_WIDTH-1:0] push_valid;
  logic [LOOKUP_WIDTH-1:0] push_abort;
  logic push_tail;
  afa_release_t [LOOKUP_WIDTH-1:0] stage_entry;
  logic [LOOKUP_WIDTH-1:0] stage_valid;
  logic [LOOKUP_WIDTH-1:0] stage_abort;
  logic stage_tail;
  logic [CONTEXT_W-1:0] stage_context;
  afa_release_t [LOOKUP_WIDTH-1:0] packed_entry;

  always_comb begin
    if (s2_valid && (s2_op.kind inside {OP_MCAST, OP_MC_TIMER})) begin
      push_entry = mc_release;
      push_valid = mc_release_valid;
      push_abort = '0;
      push_tail  = 1'b0;
    end else begin
      push_entry = lane_entry;
      push_valid = s2_unicast ? decision.lane_valid : '0;
      push_abort = s2_unicast ? decision.lane_abort : '0;
      push_tail  = s2_unicast && decision.tail_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_abort <= '0;
      stage_tail  <= 1'b0;
    end else begin
      stage_valid <= push_valid;
      stage_abort <= push_abort;
      stage_tail  <= push_tail;
    end
  end

  always_ff @(posedge clk) begin
    stage_entry   <= push_entry;
    stage_context <= s2_op.context_id;
  end

  // Places in release order, each lane's abort ahead of its cell and the tail abort last. The
  // decision fills at most LOOKUP_WIDTH places, so a 3-bit rank cannot wrap.
  localparam int unsigned PLACES = 2 * LOOKUP_WIDTH + 1;

  afa_release_t abort_entry;
  afa_release_t [PLACES-1:0] place_entry;
  logic [PLACES-1:0] place_valid;
  logic [PLACES-1:0][2:0] place_rank;

  always_comb begin
    abort_entry = '0;
    abort_entry.op = REL_ABORT;
    abort_entry.context_id = stage_context;
    abort_entry.meta = context_meta(stage_context);

    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      place_entry[2*i]   = abort_entry;
      place_valid[2*i]   = stage_abort[i];
      place_entry[2*i+1] = stage_entry[i];
      place_valid[2*i+1] = stage_valid[i];
    end
    place_entry[PLACES-1] = abort_entry;
    place_valid[PLACES-1] = stage_tail;
  end

  // Rank the places, then pick each queue slot's place by its rank
  always_comb begin
    release_push_count = '0;
    for (int place = 0; place < PLACES; place++) begin
      place_rank[place]  = release_push_count;
      release_push_count = release_push_count + 3'(place_valid[place]);
    end

    packed_entry = '0;
    for (int slot = 0; slot < LOOKUP_WIDTH; slot++) begin
      for (int place = slot; place < PLACES; place++) begin
        if (place_valid[place] && (place_rank[place] == 3'(slot))) begin
          packed_entry[slot] = afa_release_t'(packed_entry[slot] | place_entry[place]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_read  <= '0;
      release_write <= '0;
      release_count <= '0;
    end else begin
      release_write <= release_write + RELEASE_PTR_W'(release_push_count);
      if (release_pop) release_read <= release_read + 1'b1;
      release_count <= release_count + (RELEASE_PTR_W + 1)'(release_push_count)
          - (RELEASE_PTR_W + 1)'(release_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      if (3'(i) < release_push_count) begin
        release_fifo[release_write+RELEASE_PTR_W'(i)] <= packed_entry[i];
      end
    end
  end

  assign release_head  = release_fifo[release_read];
  assign release_valid = (release_count != '0);

  // Link hold while the stash is nearly full
  always_ff @(posedge clk) begin
    if (!rst_n) hold <= 1'b0;
    else hold <= (32'(stash_used) + HOLD_FREE) >= STASH;
  end

  // Register the counted occurrences, which come late in the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_duplicate_pulse <= 1'b0;
      count_gap_timeout_pulse <= 1'b0;
      count_open_timeout_pulse <= 1'b0;
      count_resync_pulse <= 1'b0;
    end else begin
      count_duplicate_pulse <= s2_unicast && count_duplicate;
      count_gap_timeout_pulse <= s2_unicast && count_gap_timeout;
      count_open_timeout_pulse <= s2_unicast && count_open_timeout;
      count_resync_pulse <= s2_unicast && count_resync;
    end
  end

  assign mc_table_drop_pulse = mc_table_full_drop;
  assign ready = engine_ready;

endmodule
