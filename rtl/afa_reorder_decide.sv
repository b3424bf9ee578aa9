// Reorder context decision

module afa_reorder_decide
  import afa_pkg::*;
  import afa_reorder_pkg::*;
(
    input afa_op_t                         op,
    input afa_ctx_t                        ctx_in,
    input afa_ctx_age_t                    age_in,
    input logic         [GENERATION_W-1:0] generation,
    /* verilator lint_off UNUSEDSIGNAL */
    // The held cells are released from the lookup itself, so only their flags and stamps are read
    input afa_hit_t     [LOOKUP_WIDTH-1:0] hit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [LOOKUP_WIDTH-1:0] hit_old,
    input afa_age_t     [LOOKUP_WIDTH-1:0] hit_age_next,
    input logic         [      TIME_W-1:0] now,
    input logic         [            15:0] gap_timeout,
    input logic         [            19:0] open_timeout,
    input logic         [            15:0] skew_hold,
    input logic         [            15:0] gap_timeout_next,
    input logic         [            19:0] open_timeout_next,
    input logic         [            15:0] skew_hold_next,

    output afa_ctx_t                        ctx_out,
    output afa_ctx_age_t                    age_out,
    output logic                            ctx_write,
    output logic         [LOOKUP_WIDTH-1:0] lane_valid,
    output logic         [LOOKUP_WIDTH-1:0] lane_deliver,
    output logic         [LOOKUP_WIDTH-1:0] lane_abort,
    output logic                            tail_abort,
    output logic         [LOOKUP_WIDTH-1:0] remove,
    output logic                            insert,
    output afa_held_t                       insert_entry,
    output logic                            follow_valid,
    output afa_op_t                         follow_op,
    output logic                            follow_at_walk,
    output logic                            follow_at_end,
    output logic                            count_duplicate,
    output logic                            count_gap_timeout,
    output logic                            count_open_timeout,
    output logic                            count_resync
);

  localparam logic [SEQ_W-1:0] WINDOW = SEQ_W'(REORDER_WINDOW);
  localparam logic [SEQ_W-1:0] HALF_WINDOW = SEQ_W'(REORDER_WINDOW / 2);

  // Sequence windows
  function automatic logic seq_ahead(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] base);
    logic [SEQ_W-1:0] diff;
    diff = seq - base;
    return (diff != '0) && (diff < WINDOW);
  endfunction

  function automatic logic seq_behind(input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] base);
    logic [SEQ_W-1:0] diff;
    diff = base - seq;
    return (diff != '0) && (diff <= WINDOW);
  endfunction

  // Purge a tag's held cells from start
  function automatic afa_op_t purge_op(input afa_op_t base, input logic [TAG_W-1:0] tag,
                                       input logic [HELD_W-1:0] held,
                                       input logic [SEQ_W-1:0] start);
    afa_op_t purge;
    purge = base;
    purge.pos = start;
    purge.limit = start + WINDOW;
    purge.tag = tag;
    purge.remaining = held;
    return purge;
  endfunction

  // Drop the held cells under a free tag, and mark the purge walk that removes them
  function automatic afa_ctx_t drop_held(input afa_ctx_t state, input logic [TAG_W-1:0] tag);
    afa_ctx_t dropped;
    dropped = state;
    dropped.tag = tag;
    if (state.held != '0) dropped.purging[state.tag] = 1'b1;
    dropped.open = 1'b0;
    dropped.held = '0;
    dropped.next_known = 1'b0;
    dropped.walking = 1'b0;
    dropped.lapsed = 1'b0;
    dropped.held_map = '0;
    dropped.start_map = '0;
    return dropped;
  endfunction

  // Start a walk at seq
  function automatic afa_ctx_t walk_from(input afa_ctx_t state, input logic [SEQ_W-1:0] seq);
    afa_ctx_t walked;
    walked = state;
    walked.walking = 1'b1;
    walked.walk_pos = seq;
    walked.next_known = 1'b0;
    return walked;
  endfunction

  // Look for the oldest held cell from seq, with the first held cell past the gap known
  function automatic afa_ctx_t seek_from(input afa_ctx_t state, input logic [SEQ_W-1:0] seq);
    afa_ctx_t seeking;
    seeking = state;
    seeking.walking = 1'b1;
    seeking.walk_pos = seq;
    return seeking;
  endfunction

  // Lowest set bit of a map, from a prefix OR so that the search is a tree rather than a chain
  function automatic logic [MAP_INDEX_W-1:0] lowest_block(input logic [MAP_BITS-1:0] map);
    logic [MAP_BITS-1:0] below;
    logic [MAP_BITS-1:0] first;
    logic [MAP_INDEX_W-1:0] index;
    below = map << 1;
    for (int span = 1; span < MAP_BITS; span = span * 2) begin
      below = below | (below << span);
    end
    first = map & ~below;
    index = '0;
    for (int i = 0; i < MAP_BITS; i++) begin
      if (first[i]) index = index | MAP_INDEX_W'(i);
    end
    return index;
  endfunction

  // Next position of a walk from seq that holds a marked block, seq itself when its block is
  // marked. The blocks at or after that of seq are searched beside the whole map, for the wrap.
  function automatic logic [SEQ_W-1:0] map_jump(input logic [MAP_BITS-1:0] map,
                                                input logic [SEQ_W-1:0] seq);
    logic [MAP_INDEX_W-1:0] from;
    logic [MAP_BITS-1:0] ahead;
    logic [MAP_INDEX_W-1:0] target;
    logic [MAP_INDEX_W-1:0] distance;
    from = block_of(seq);
    for (int i = 0; i < MAP_BITS; i++) begin
      ahead[i] = map[i] && (MAP_INDEX_W'(i) >= from);
    end
    target   = (ahead != '0) ? lowest_block(ahead) : lowest_block(map);
    distance = target - from;
    if ((map == '0) || (distance == '0)) return seq;
    return {seq[SEQ_W-1:BLOCK_W] + (SEQ_W - BLOCK_W)'(distance), BLOCK_W'(0)};
  endfunction

  // Tell whether a cell held now is a run start: past every held cell and not next to the highest
  function automatic logic starts_run(
      input logic [HELD_W-1:0] held, input logic [SEQ_W-1:0] far_held, input logic [SEQ_W-1:0] seq);
    return (held == '0) || (seq_newer(seq, far_held) && (seq != far_held + 1'b1));
  endfunction

  // Track the highest held seq and the run of consecutive held cells that ends at it, and one
  // more run below it, before the count of held cells takes the arrival. A new far run pushes the
  // old one down to the mid run. A cell that extends neither run and finds the mid run taken is
  // not tracked, so the runs then hold fewer cells than the count.
  function automatic afa_ctx_t hold_far(input afa_ctx_t state, input logic [SEQ_W-1:0] seq,
                                        input logic [TIME_W-1:0] time_now);
    afa_ctx_t holding;
    holding = state;
    if (state.held == '0) begin
      holding.far_held  = seq;
      holding.far_run   = seq;
      holding.far_stamp = time_now;
      holding.mid_valid = 1'b0;
    end else if (seq == state.far_held + 1'b1) begin
      holding.far_held = seq;
    end else if (seq_newer(seq, state.far_held)) begin
      holding.mid_valid = 1'b1;
      holding.mid_run   = state.far_run;
      holding.mid_held  = state.far_held;
      holding.mid_stamp = state.far_stamp;
      holding.far_held  = seq;
      holding.far_run   = seq;
      holding.far_stamp = time_now;
    end else if (seq == state.far_run - 1'b1) begin
      holding.far_run = seq;
    end else if (state.mid_valid && (seq == state.mid_held + 1'b1)) begin
      holding.mid_held = seq;
    end else if (state.mid_valid && (seq == state.mid_run - 1'b1)) begin
      holding.mid_run = seq;
    end else if (!state.mid_valid) begin
      holding.mid_valid = 1'b1;
      holding.mid_run   = seq;
      holding.mid_held  = seq;
      holding.mid_stamp = time_now;
    end
    return holding;
  endfunction

  // Follow hold_far in the age tests of the run stamps. A stamp taken now has the ages of fresh.
  // The order of the two stamps is given for the three places that take one of them now: the mid
  // stamp against a new far one, the old far stamp against a new far one, and a new mid stamp
  // against the far one. The stamps only wrap to now after 2^TIME_W cycles, yet the order is kept
  // exact there too.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the run fields of the context are read
  function automatic afa_ctx_age_t age_after_hold(
      input afa_ctx_t state, input afa_ctx_age_t ages, input logic [SEQ_W-1:0] seq,
      input afa_age_t fresh, input logic mid_before_new, input logic far_before_new,
      input logic new_before_far);
    afa_ctx_age_t holding;
    holding = ages;
    if (state.held == '0) begin
      holding.far_stamp = fresh;
      holding.mid_older = mid_before_new;
    end else if (seq == state.far_held + 1'b1) begin
      holding = ages;
    end else if (seq_newer(seq, state.far_held)) begin
      holding.mid_stamp = ages.far_stamp;
      holding.far_stamp = fresh;
      holding.mid_older = far_before_new;
    end else if ((seq == state.far_run - 1'b1) || (state.mid_valid && ((seq == state.mid_held + 1'b1)
        || (seq == state.mid_run - 1'b1)))) begin
      holding = ages;
    end else if (!state.mid_valid) begin
      holding.mid_stamp = fresh;
      holding.mid_older = new_before_far;
    end
    return holding;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Held cells outside the far run and outside both runs
  typedef struct packed {
    logic [HELD_W-1:0] outside_far;
    logic [HELD_W-1:0] outside_runs;
  } rest_counts_t;

  // Follow hold_far in the counts of held cells outside the runs, so that the walk takes them
  // without a subtract behind the arrival
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the run fields of the context are read
  function automatic rest_counts_t rest_after_hold(input afa_ctx_t state, input rest_counts_t rest,
                                                   input logic [SEQ_W-1:0] seq);
    rest_counts_t after;
    after = rest;
    if (state.held == '0) begin
      after.outside_far  = '0;
      after.outside_runs = ~HELD_W'(state.mid_held - state.mid_run);
    end else if (seq == state.far_held + 1'b1) begin
      after = rest;
    end else if (seq_newer(seq, state.far_held)) begin
      after.outside_far  = state.held;
      after.outside_runs = rest.outside_far;
    end else if (seq == state.far_run - 1'b1) begin
      after = rest;
    end else if (state.mid_valid && (seq == state.mid_held + 1'b1)) begin
      after.outside_far = rest.outside_far + 1'b1;
    end else if (state.mid_valid && (seq == state.mid_run - 1'b1)) begin
      after.outside_far = rest.outside_far + 1'b1;
    end else if (!state.mid_valid) begin
      after.outside_far  = rest.outside_far + 1'b1;
      after.outside_runs = rest.outside_far;
    end else begin
      after.outside_far  = rest.outside_far + 1'b1;
      after.outside_runs = rest.outside_runs + 1'b1;
    end
    return after;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Place of a possible expected cell against the tracked runs and the first held sop
  typedef struct packed {
    logic past_far_run;
    logic past_mid_held;
    logic past_mid_run;
    logic mid_run_ahead;
    logic past_first_sop;
  } expected_marks_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the run and sop fields of the context are read
  function automatic expected_marks_t mark_expected(input afa_ctx_t state,
                                                    input logic [SEQ_W-1:0] seq);
    expected_marks_t marks;
    marks.past_far_run   = seq_newer(seq, state.far_run);
    marks.past_mid_held  = seq_newer(seq, state.mid_held);
    marks.past_mid_run   = seq_newer(seq, state.mid_run);
    marks.mid_run_ahead  = seq_newer(state.mid_run, seq);
    marks.past_first_sop = seq_newer(seq, state.first_sop);
    return marks;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Arrival fields
  logic [SEQ_W-1:0] arrival_seq;

  assign arrival_seq = op.meta.seq;

  // Pick the lowest tag that is neither current nor being purged. The follow-on queue holds at
  // most FOLLOW_DEPTH purge walks, so with 16 tags one is always free.
  logic [ TAGS-1:0] tag_busy;
  logic [TAG_W-1:0] spare_tag;

  always_comb begin
    tag_busy = ctx_in.purging;
    tag_busy[ctx_in.tag] = 1'b1;
    spare_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_busy[t]) spare_tag = TAG_W'(t);
    end
  end

  // Decision
  afa_ctx_t ctx;
  logic [2:0] slots;
  logic [SEQ_W-1:0] gather_offset;
  logic walk_valid;
  logic [1:0] run_first;
  logic [LOOKUP_WIDTH-1:0] in_walk;
  logic run_going;
  logic gap_seen;
  logic beyond_found;
  logic [SEQ_W-1:0] beyond_seq;
  logic beyond_old;
  logic beyond_before_sop;
  logic owner_gone;
  logic searching;
  logic held_in_run;
  logic skip_now;
  logic cell_fits;
  logic [HELD_W-1:0] purge_found;
  logic [SEQ_W-1:0] next_pos;
  logic fresh_tag;
  logic duplicate_held;
  logic [LOOKUP_WIDTH-1:0] position_ahead;
  logic [LOOKUP_WIDTH-1:0] position_old;
  logic [LOOKUP_WIDTH-1:0] position_owner;
  logic [LOOKUP_WIDTH-1:0] position_before_sop;
  logic [LOOKUP_WIDTH-1:0] position_first_sop;
  logic walk_from_expected;
  logic follow_purge;
  logic none_held;
  logic found_run;
  logic [LOOKUP_WIDTH-1:0] in_found_run;
  logic [2:0] released;
  logic next_ahead;
  rest_counts_t rest;
  logic [HELD_W-1:0] rest_far;
  logic [HELD_W-1:0] rest_mid;
  logic mid_ahead;
  logic [TIME_W-1:0] runs_stamp;
  logic tracked_mid;
  logic tracked_far;
  logic tracked;
  logic tracked_old;
  logic [SEQ_W-1:0] tracked_seq;
  logic walk_search;
  logic passed_by_search;
  logic is_start;
  logic seek_step;
  logic start_found;
  logic oldest_old;
  logic start_old;
  logic [TIME_W-1:0] start_stamp;
  afa_age_t start_age_next;
  afa_ctx_age_t run_age;
  afa_ctx_age_t age_next;
  expected_marks_t expected_marks;
  expected_marks_t [LOOKUP_WIDTH-1:0] lane_marks;
  logic far_moved;
  logic mid_moved;
  logic far_old;
  logic mid_old;
  logic mid_older;
  logic runs_mid;
  logic far_run_before_sop;
  logic mid_run_before_sop;
  logic arrival_ahead;
  logic arrival_behind;
  logic arrival_at;
  logic arrival_before;
  logic held_after_arrival;
  logic walk_restarted;
  logic restart_at_pos;

  // Sequence number of each lookup lane. A carried scan starts in lane 1.
  logic [LOOKUP_WIDTH-1:0][SEQ_W-1:0] lane_seq;
  logic [LOOKUP_WIDTH-1:0][SEQ_W-1:0] lane_next;
  logic [SEQ_W-1:0] pos_before;

  always_comb begin
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      lane_seq[i]  = op.scan ? op.pos + SEQ_W'(i) - 1'b1 : op.pos + SEQ_W'(i);
      lane_next[i] = op.scan ? op.pos + SEQ_W'(i) : op.pos + SEQ_W'(i + 1);
    end
  end

  assign pos_before = op.pos - 1'b1;

  // Where a walk past this lookup goes next, from the maps before this decision and the block of
  // an arrival it may hold. The maps are registered, so the jumps stay off the decision logic.
  logic [MAP_BITS-1:0] arrival_block;
  logic [SEQ_W-1:0] lookup_end;
  logic [SEQ_W-1:0] held_jump;
  logic [SEQ_W-1:0] start_jump;

  assign arrival_block = (op.kind == OP_ARRIVE) ? (MAP_BITS'(1) << block_of(op.meta.seq)) : '0;
  assign lookup_end = op.scan ? op.pos + SEQ_W'(op.scan_lanes) : op.pos + SEQ_W'(LOOKUP_WIDTH);
  assign held_jump = map_jump(ctx_in.held_map | arrival_block, lookup_end);
  assign start_jump = map_jump(ctx_in.start_map | arrival_block, lookup_end);

  // Count the held cells outside the runs of the context read, and of the same runs with no held
  // cell left after a peer reset
  rest_counts_t rest_read;
  rest_counts_t rest_fresh;

  logic [HELD_W-1:0] far_span;
  logic [HELD_W-1:0] mid_span;

  assign far_span = HELD_W'(ctx_in.far_held - ctx_in.far_run);
  assign mid_span = HELD_W'(ctx_in.mid_held - ctx_in.mid_run);
  assign rest_read.outside_far = ctx_in.held - far_span - 1'b1;
  assign rest_read.outside_runs = rest_read.outside_far - mid_span - 1'b1;
  assign rest_fresh.outside_far = ~far_span;
  assign rest_fresh.outside_runs = rest_fresh.outside_far - mid_span - 1'b1;

  // Age the stamps of the context read for the next cycle, and a stamp taken now in both cycles.
  // The stamps a decision writes take their ages along, so the next decision tests none itself.
  logic [TIME_W-1:0] now_next;
  afa_ctx_age_t age_read_next;
  afa_age_t fresh;
  afa_age_t fresh_next;

  assign now_next = now + 1'b1;
  assign age_read_next = ctx_age_of(
      ctx_in, now_next, gap_timeout_next, open_timeout_next, skew_hold_next
  );
  assign fresh = age_of('0, '0, gap_timeout, open_timeout, skew_hold);
  assign fresh_next = age_of('0, TIME_W'(1), gap_timeout_next, open_timeout_next, skew_hold_next);

  // Order the run stamps read against a stamp taken now, in this cycle and the next
  logic mid_before_now;
  logic far_before_now;
  logic mid_before_next;
  logic far_before_next;
  logic far_after_next;

  assign mid_before_now  = (ctx_in.mid_stamp != now);
  assign far_before_now  = (ctx_in.far_stamp != now);
  assign mid_before_next = (ctx_in.mid_stamp != now) && (ctx_in.mid_stamp != now_next);
  assign far_before_next = (ctx_in.far_stamp != now) && (ctx_in.far_stamp != now_next);
  assign far_after_next  = (ctx_in.far_stamp == now_next);

  // Decide from the context read whether the oldest held cell is past the timeout, and whether the
  // last decision left a block behind the expected cell
  logic oldest_overdue;
  logic block_left;

  assign oldest_overdue = ctx_in.oldest_known && (ctx_in.held != '0) && age_in.stamp.gap;
  assign block_left = ctx_in.last_run && (ctx_in.mode == MODE_RUN) && (block_of(
      ctx_in.expected
  ) != ctx_in.last_block) && !((ctx_in.held != '0) && (block_of(
      ctx_in.far_held
  ) == ctx_in.last_block));

  // Compare every looked-up position up front, so the decision only selects among the results
  always_comb begin
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      position_ahead[i] = seq_ahead(lane_seq[i], ctx_in.expected);
      position_old[i] = hit_old[i];
      position_owner[i] = hit[i].entry.stamp == ctx_in.stamp;
      position_before_sop[i] = ctx_in.sop_known && !seq_newer(lane_seq[i], ctx_in.first_sop);
      position_first_sop[i] = lane_seq[i] == ctx_in.first_sop;
    end
  end

  // Compare the arrival and the walk with the context read, and the arrival with the zero that a
  // peer reset leaves. A reset or a resynchronization stops the walk, so the walk compares are
  // only used while the walk read still stands.
  logic arrival_ahead_read;
  logic arrival_behind_read;
  logic arrival_ahead_zero;
  logic arrival_behind_zero;
  logic arrival_before_read;
  logic arrival_before_zero;
  logic next_after_expected;
  logic walk_at_expected;
  logic walk_at_pos;
  logic walk_past_arrival;
  logic expected_past_arrival;

  assign arrival_ahead_read = seq_ahead(arrival_seq, ctx_in.expected);
  assign arrival_behind_read = seq_behind(arrival_seq, ctx_in.expected);
  assign arrival_ahead_zero = seq_ahead(arrival_seq, '0);
  assign arrival_behind_zero = seq_behind(arrival_seq, '0);
  assign arrival_before_read = (ctx_in.expected == arrival_seq + 1'b1);
  assign arrival_before_zero = (arrival_seq == '1);
  assign next_after_expected = (ctx_in.next_held == ctx_in.expected + 1'b1);
  assign walk_at_expected = (ctx_in.walk_pos == ctx_in.expected);
  assign walk_at_pos = (ctx_in.walk_pos == op.pos);
  assign walk_past_arrival = seq_newer(ctx_in.walk_pos, arrival_seq);
  assign expected_past_arrival = seq_newer(ctx_in.expected, arrival_seq);

  // Compare a carried scan with the expected cell before and after the arrival released it
  logic carried_at_expected;
  logic carried_after_expected;
  logic carried_ahead;
  logic carried_ahead_after;
  logic released_in_order;

  assign carried_at_expected = (op.pos == ctx_in.expected);
  assign carried_after_expected = (pos_before == ctx_in.expected);
  assign carried_ahead = seq_ahead(op.pos, ctx_in.expected);
  assign carried_ahead_after = seq_ahead(pos_before, ctx_in.expected);

  always_comb begin
    ctx = ctx_in;
    ctx_write = 1'b0;
    lane_valid = '0;
    lane_deliver = '0;
    lane_abort = '0;
    tail_abort = 1'b0;
    remove = '0;
    insert = 1'b0;
    insert_entry = '0;
    follow_valid = 1'b0;
    follow_op = op;
    follow_at_end = 1'b0;
    follow_purge = (op.kind == OP_PURGE);
    none_held = 1'b0;
    found_run = 1'b1;
    in_found_run = '0;
    count_duplicate = 1'b0;
    count_gap_timeout = 1'b0;
    count_open_timeout = 1'b0;
    count_resync = 1'b0;
    slots = '0;
    gather_offset = '0;
    walk_valid = 1'b0;
    run_first = '0;
    in_walk = '0;
    run_going = 1'b1;
    gap_seen = 1'b0;
    beyond_found = 1'b0;
    beyond_seq = '0;
    beyond_old = 1'b0;
    is_start = 1'b0;
    seek_step = 1'b0;
    start_found = 1'b0;
    oldest_old = 1'b0;
    start_old = 1'b0;
    start_stamp = '0;
    start_age_next = '0;
    run_age = age_in;
    age_next = age_read_next;
    expected_marks = '0;
    lane_marks = '0;
    far_moved = 1'b0;
    mid_moved = 1'b0;
    far_old = 1'b0;
    mid_old = 1'b0;
    mid_older = 1'b0;
    runs_mid = 1'b0;
    far_run_before_sop = 1'b0;
    mid_run_before_sop = 1'b0;
    held_after_arrival = 1'b0;
    walk_restarted = 1'b0;
    restart_at_pos = 1'b0;
    beyond_before_sop = 1'b0;
    owner_gone = 1'b0;
    skip_now = 1'b0;
    cell_fits = 1'b0;
    purge_found = '0;
    next_pos = lookup_end;
    released_in_order = 1'b0;
    fresh_tag = 1'b0;
    duplicate_held = 1'b0;
    released = '0;
    searching = 1'b0;
    held_in_run = 1'b0;
    rest_far = '0;
    rest_mid = '0;
    mid_ahead = 1'b0;
    runs_stamp = '0;
    tracked_mid = 1'b0;
    tracked_far = 1'b0;
    tracked = 1'b0;
    tracked_old = 1'b0;
    tracked_seq = '0;
    walk_search = 1'b0;
    passed_by_search = 1'b0;
    next_ahead = seq_ahead(next_pos, ctx_in.expected);

    // Held descriptor built from an arrival
    insert_entry.valid = 1'b1;
    insert_entry.context_id = op.context_id;
    insert_entry.seq_hi = arrival_seq[SEQ_W-1:2];
    insert_entry.tag = ctx_in.tag;
    insert_entry.buffer = op.buffer;
    insert_entry.port = op.meta.port;
    insert_entry.epoch = op.meta.epoch;
    insert_entry.sop = op.meta.sop;
    insert_entry.eop = op.meta.eop;
    insert_entry.poison = op.meta.poison;
    insert_entry.length = op.meta.length;
    insert_entry.offset2 = op.meta.offset2;
    insert_entry.offset3 = op.meta.offset3;
    insert_entry.stamp = now;

    // Adopt or compare the peer generation
    if ((op.kind == OP_ARRIVE) || (op.kind == OP_SCAN) || (op.kind == OP_TIMER)) begin
      if (ctx.mode == MODE_IDLE) begin
        ctx.generation = generation;
      end else if (ctx.generation != generation) begin
        ctx_write = 1'b1;
        if (ctx.open) begin
          lane_abort[0] = 1'b1;
          slots = slots + 1'b1;
        end
        if (ctx.held != '0) begin
          follow_valid = 1'b1;
          follow_purge = 1'b1;
          follow_op = purge_op(
            follow_op,
            ctx.tag,
            ctx.held,
            (ctx.mode == MODE_GATHER) ? ctx.next_held : ctx.expected + 1'b1
          );
        end
        ctx = drop_held(ctx, spare_tag);
        fresh_tag = 1'b1;
        ctx.mode = MODE_RUN;
        ctx.generation = generation;
        ctx.expected = '0;
        ctx.sop_known = 1'b0;
        ctx.out_of_window = '0;
        ctx.stamp = now;
        age_next.stamp = fresh_next;
      end
    end

    // Count the held cells outside the runs from the count the generation check left
    rest = fresh_tag ? rest_fresh : rest_read;

    // Take the arrival compares for the expected cell the generation check left
    arrival_ahead = fresh_tag ? arrival_ahead_zero : arrival_ahead_read;
    arrival_behind = fresh_tag ? arrival_behind_zero : arrival_behind_read;
    arrival_at = fresh_tag ? (arrival_seq == '0) : (arrival_seq == ctx_in.expected);
    arrival_before = fresh_tag ? arrival_before_zero : arrival_before_read;

    unique case (op.kind)
      // Unicast arrival
      OP_ARRIVE: begin
        ctx_write = 1'b1;

        // Start of an unknown sequence, or repeated cells outside the window
        if ((ctx.mode == MODE_RUN) && !arrival_ahead && !arrival_behind && !arrival_at) begin
          if (ctx.out_of_window >= OOW_W'(OUT_OF_WINDOW_RESYNC - 1)) begin
            if (ctx.open) begin
              lane_abort[0] = 1'b1;
              slots = slots + 1'b1;
            end
            if (ctx.held != '0) begin
              follow_valid = 1'b1;
              follow_purge = 1'b1;
              follow_op = purge_op(follow_op, ctx.tag, ctx.held, ctx.expected + 1'b1);
            end
            ctx = drop_held(ctx, spare_tag);
            fresh_tag = 1'b1;
            ctx.mode = MODE_IDLE;
          end else begin
            ctx.out_of_window = ctx.out_of_window + 1'b1;
            lane_valid[0] = 1'b1;
            slots = slots + 1'b1;
          end
        end

        // The lookup used the old tag, so its hit is not a duplicate
        duplicate_held = hit[0].found && !fresh_tag;

        if (ctx.mode == MODE_IDLE) begin
          ctx.mode = MODE_GATHER;
          ctx.expected = arrival_seq;
          ctx.stamp = now;
          age_next.stamp = fresh_next;
          ctx.held = '0;
          ctx.sop_known = 1'b0;
          ctx.lapsed = 1'b0;
          ctx.oldest_known = 1'b1;
          ctx.out_of_window = '0;
        end

        // After a gap timeout, a cell that the search has passed lies below the first held cell
        passed_by_search = ctx.lapsed && ctx.walking && !walk_at_expected && walk_past_arrival
            && !expected_past_arrival;

        if (ctx.mode == MODE_GATHER) begin
          gather_offset = arrival_seq - ctx.expected;
          if (duplicate_held || ((gather_offset >= HALF_WINDOW)
              && (gather_offset <= SEQ_W'(-HALF_WINDOW)))) begin
            count_duplicate = duplicate_held;
            lane_valid[0] = 1'b1;
            slots = slots + 1'b1;
          end else begin
            insert   = 1'b1;
            is_start = starts_run(ctx.held, ctx.far_held, arrival_seq);
            rest     = rest_after_hold(ctx, rest, arrival_seq);
            if ((ctx.held == '0) || seq_newer(ctx.next_held, arrival_seq)) begin
              ctx.next_held = arrival_seq;
            end
            run_age = age_after_hold(ctx, run_age, arrival_seq, fresh, mid_before_now,
                                     far_before_now, 1'b0);
            age_next = age_after_hold(
              ctx,
              age_next,
              arrival_seq,
              fresh_next,
              mid_before_next,
              far_before_next,
              far_after_next
            );
            ctx = hold_far(ctx, arrival_seq, now);
            if (op.meta.sop && (!ctx.sop_known || seq_newer(ctx.first_sop, arrival_seq))) begin
              ctx.first_sop = arrival_seq;
              ctx.sop_known = 1'b1;
            end
            ctx.held = ctx.held + 1'b1;
          end
        end else if ((ctx.mode == MODE_RUN) && passed_by_search) begin
          // Dropped like a cell behind the window
          ctx.out_of_window = '0;
          count_duplicate = 1'b1;
          lane_valid[0] = 1'b1;
          slots = slots + 1'b1;
        end else if ((ctx.mode == MODE_RUN) && arrival_at && !duplicate_held) begin
          // In order, released at once. After a resynchronized start or a gap skip the expected
          // cell itself stays held until its scan comes, and a copy of it is then a duplicate.
          ctx.out_of_window = '0;
          if (ctx.open && op.meta.sop) begin
            lane_abort[0] = 1'b1;
            slots = slots + 1'b1;
          end
          lane_valid[0] = 1'b1;
          lane_deliver[0] = ctx.open || op.meta.sop;
          slots = slots + 1'b1;
          released_in_order = 1'b1;
          if (ctx.open || op.meta.sop) ctx.open = !op.meta.eop;
          if (arrival_seq == ctx.first_sop) ctx.sop_known = 1'b0;
          ctx.expected = ctx.expected + 1'b1;
          if (ctx.held == '0) begin
            ctx.stamp = now;
            age_next.stamp = fresh_next;
          end
          if (ctx.next_known && next_after_expected) begin
            ctx.next_known = 1'b0;
            ctx.walking = 1'b0;
          end
          // A scan still waiting at the released cell is stale
          if (ctx.walking && walk_at_expected) ctx.walking = 1'b0;
        end else if ((ctx.mode == MODE_RUN) && (duplicate_held || arrival_ahead)) begin
          // Ahead of the expected cell, held unless already held
          ctx.out_of_window = '0;
          if (duplicate_held) begin
            count_duplicate = 1'b1;
            lane_valid[0] = 1'b1;
            slots = slots + 1'b1;
          end else begin
            insert = 1'b1;
            is_start = starts_run(ctx.held, ctx.far_held, arrival_seq);
            rest = rest_after_hold(ctx, rest, arrival_seq);
            run_age = age_after_hold(ctx, run_age, arrival_seq, fresh, mid_before_now,
                                     far_before_now, 1'b0);
            age_next = age_after_hold(
              ctx,
              age_next,
              arrival_seq,
              fresh_next,
              mid_before_next,
              far_before_next,
              far_after_next
            );
            ctx = hold_far(ctx, arrival_seq, now);
            if (ctx.held == '0) begin
              ctx.next_known = 1'b1;
              ctx.next_held = arrival_seq;
              ctx.stamp = now;
              age_next.stamp = fresh_next;
              ctx.oldest_known = 1'b1;
            end else if (ctx.next_known) begin
              if (seq_newer(ctx.next_held, arrival_seq)) ctx.next_held = arrival_seq;
            end else if (ctx.walking && !walk_at_expected && walk_past_arrival) begin
              // Behind the walk, so this cell is the first past the gap. The walk goes on
              // looking for the oldest held cell if that left before.
              ctx.next_known = 1'b1;
              ctx.next_held  = arrival_seq;
              if (ctx.oldest_known) ctx.walking = 1'b0;
            end
            ctx.held = ctx.held + 1'b1;
          end
        end else if ((ctx.mode == MODE_RUN) && arrival_behind) begin
          // Behind the window, a duplicate
          ctx.out_of_window = '0;
          count_duplicate = 1'b1;
          lane_valid[0] = 1'b1;
          slots = slots + 1'b1;
        end

        // Restart the walk when held cells follow with none located. The count is tested without
        // the adder, from the count the generation check left and the insert.
        held_after_arrival = insert ? !(!fresh_tag && (ctx_in.held == '1))
            : !(fresh_tag || (ctx_in.held == '0));
        if ((ctx.mode == MODE_RUN) && held_after_arrival && !ctx.next_known && !ctx.walking) begin
          ctx.walking  = 1'b1;
          ctx.walk_pos = ctx.expected;
          if (op.scan ? (released_in_order ? carried_after_expected : carried_at_expected)
              : (released_in_order || arrival_before)) begin
            // The walk starts inside this lookup, so take its first step now and save a scan
            walk_valid = 1'b1;
            run_first  = 2'd1;
          end else begin
            walk_restarted = 1'b1;
            follow_valid   = 1'b1;
          end
        end
      end

      // Drain from the expected cell, or look for the first held cell past a gap
      OP_SCAN: begin
        walk_valid = (ctx.mode == MODE_RUN) && ctx.walking && walk_at_pos
            && (carried_at_expected || carried_ahead);
      end

      // Discard held cells of an abandoned tag
      OP_PURGE: begin
        for (int i = 0; i < LOOKUP_WIDTH; i++) begin
          if (hit[i].found && seq_newer(
                  op.limit, op.pos + SEQ_W'(i)
              ) && (purge_found < op.remaining)) begin
            remove[i] = 1'b1;
            purge_found = purge_found + 1'b1;
            lane_valid[i] = 1'b1;
          end
        end
        if ((purge_found != op.remaining) && seq_newer(op.limit, next_pos)) begin
          follow_valid = 1'b1;
          follow_op.pos = next_pos;
          follow_op.remaining = op.remaining - purge_found;
        end else begin
          ctx_write = 1'b1;
          ctx.purging[op.tag] = 1'b0;
        end
      end

      // Timer expiry found by the scan, checked again against the context. The stamp tests take the
      // ages of the stamp read, because a peer reset leaves no timer here to act on.
      OP_TIMER: begin
        searching = ctx.walking && ctx.oldest_known && !ctx.lapsed && !ctx.next_known
            && (ctx.walk_pos != ctx.expected);
        held_in_run = (ctx.far_held - ctx.far_run) == SEQ_W'(ctx.held - 1'b1);
        if ((ctx.mode == MODE_GATHER) && age_in.stamp.skew) begin
          ctx_write = 1'b1;
          count_resync = 1'b1;
          ctx.mode = MODE_RUN;
          ctx.expected = ctx.next_held;
          ctx.open = 1'b0;
          ctx.out_of_window = '0;
          ctx.lapsed = 1'b0;
          ctx = walk_from(ctx, ctx.next_held);
          follow_valid = 1'b1;
        end else if ((ctx.mode == MODE_RUN) && (ctx.held != '0)
            && ((ctx.next_known && ctx.oldest_known) || searching) && age_in.stamp.gap) begin
          ctx_write = 1'b1;
          count_gap_timeout = 1'b1;
          ctx.sop_known = 1'b0;
          if (ctx.open) begin
            lane_abort[0] = 1'b1;
            slots = slots + 1'b1;
          end
          ctx.open = 1'b0;
          if (ctx.next_known || held_in_run) begin
            // Skip to the first held cell, which starts the far run when that run holds them all
            ctx.expected = ctx.next_known ? ctx.next_held : ctx.far_run;
            ctx = walk_from(ctx, ctx.expected);
            follow_valid = 1'b1;
          end else begin
            // Leave the skip to the walk, which takes it as soon as it finds the cell
            ctx.lapsed = 1'b1;
          end
        end else if ((ctx.mode == MODE_RUN) && (ctx.held == '0) && ctx.open
            && age_in.stamp.open) begin
          ctx_write = 1'b1;
          count_open_timeout = 1'b1;
          lane_abort[0] = 1'b1;
          slots = slots + 1'b1;
          ctx.open = 1'b0;
        end
      end

      default: begin
      end
    endcase

    // Mark the block of a held arrival
    if (insert) begin
      ctx.held_map[block_of(arrival_seq)] = 1'b1;
      if (is_start) ctx.start_map[block_of(arrival_seq)] = 1'b1;
    end

    // Take the carried scan after the arrival, from lane 1
    if (op.scan && !walk_valid) begin
      if (fresh_tag) restart_at_pos = (op.pos == SEQ_W'(released_in_order));
      else restart_at_pos = released_in_order ? carried_after_expected : carried_at_expected;
      walk_valid = (ctx.mode == MODE_RUN) && ctx.walking
          && (walk_restarted ? restart_at_pos : walk_at_pos)
          && (released_in_order ? (carried_after_expected || carried_ahead_after)
          : (carried_at_expected || carried_ahead));
      run_first = 2'd1;
    end

    // Start the run without the adder. An arrival only walks when the expected cell is the one just
    // past it, a scan never moves the expected cell before its walk, and a carried scan knows both
    // places the arrival can leave the expected cell in.
    if (op.scan) begin
      walk_from_expected = released_in_order ? carried_after_expected : carried_at_expected;
    end else begin
      walk_from_expected = (op.kind == OP_ARRIVE) || (op.pos == ctx_in.expected);
    end

    // Walk from the expected cell, releasing the run of held cells, or look past a gap
    if (walk_valid) begin
      ctx_write   = 1'b1;
      ctx.walking = 1'b0;
      none_held   = (ctx.held == '0);
      seek_step   = ctx.next_known && !walk_from_expected;
      for (int i = 0; i < LOOKUP_WIDTH; i++) begin
        in_walk[i] = (i >= 32'(run_first)) && (!op.scan || (i <= 32'(op.scan_lanes)));
      end

      // Count the held cells outside the tracked runs before the drain
      rest_far = rest.outside_far;
      rest_mid = rest.outside_runs;

      // Compare every place the run can leave the expected cell, and take the ages of both run
      // stamps, before the run is known. The run then only selects among the results.
      expected_marks = mark_expected(ctx, ctx.expected);
      for (int i = 0; i < LOOKUP_WIDTH; i++) lane_marks[i] = mark_expected(ctx, lane_next[i]);
      far_old = run_age.far_stamp.gap;
      mid_old = run_age.mid_stamp.gap;
      mid_older = run_age.mid_older;
      far_run_before_sop = !seq_newer(ctx.far_run, ctx.first_sop);
      mid_run_before_sop = !seq_newer(ctx.mid_run, ctx.first_sop);

      // Mark the found cells from the start of the walk. When the run ends at a gap, exactly these
      // are released, so the search past the gap does not wait for the run.
      for (int i = 0; i < LOOKUP_WIDTH; i++) begin
        if (in_walk[i]) begin
          found_run = found_run && hit[i].found;
          in_found_run[i] = found_run && walk_from_expected;
        end
      end

      // Release the run of held cells from the expected one
      if (walk_from_expected) begin
        for (int i = 0; i < LOOKUP_WIDTH; i++) begin
          cell_fits = (32'(slots) + ((ctx.open && hit[i].entry.sop) ? 2 : 1)) <= LOOKUP_WIDTH;
          if (run_going && in_walk[i] && hit[i].found && cell_fits) begin
            remove[i] = 1'b1;
            if (position_owner[i]) owner_gone = 1'b1;
            if (position_first_sop[i]) ctx.sop_known = 1'b0;
            if (ctx.open && hit[i].entry.sop) begin
              lane_abort[i] = 1'b1;
              slots = slots + 1'b1;
            end
            lane_valid[i] = 1'b1;
            lane_deliver[i] = ctx.open || hit[i].entry.sop;
            slots = slots + 1'b1;
            if (ctx.open || hit[i].entry.sop) ctx.open = !hit[i].entry.eop;
            ctx.expected = lane_next[i];
            expected_marks = lane_marks[i];
            released = released + 1'b1;
          end else if (run_going && in_walk[i]) begin
            run_going = 1'b0;
            gap_seen  = !hit[i].found;
          end
        end

        // Count the run against the held cells once, and go on past the lookup unless it ended short.
        // Compare the count before the subtract, so the branches below wait for no borrow chain.
        none_held = (ctx.held == HELD_W'(released));
        if (none_held) begin
          ctx.stamp = now;
          age_next.stamp = fresh_next;
        end
        ctx.held   = ctx.held - HELD_W'(released);
        next_ahead = (32'(run_first) + 32'(released)) != LOOKUP_WIDTH;

        // Late cells filled the gap that timed out
        if (released != '0) ctx.lapsed = 1'b0;

        // Keep the runs from falling behind the expected cell
        if (expected_marks.past_far_run) begin
          ctx.far_run = ctx.expected;
          far_moved   = 1'b1;
        end
        if (ctx.mid_valid && expected_marks.past_mid_held) begin
          ctx.mid_valid = 1'b0;
        end else if (ctx.mid_valid && expected_marks.past_mid_run) begin
          ctx.mid_run = ctx.expected;
          mid_moved   = 1'b1;
        end
      end else begin
        gap_seen = 1'b1;
      end

      // First held cell and first held run start past the gap in this lookup. A walk that only
      // looks for the oldest held cell already knows the first held cell.
      if (gap_seen) begin
        for (int i = LOOKUP_WIDTH - 1; i >= 0; i--) begin
          if (in_walk[i] && hit[i].found && !in_found_run[i] && position_ahead[i]) begin
            if (!seek_step) begin
              beyond_found = 1'b1;
              beyond_seq = lane_seq[i];
              beyond_old = position_old[i];
              beyond_before_sop = position_before_sop[i];
            end
            if (hit[i].entry.start) begin
              start_found = 1'b1;
              start_stamp = hit[i].entry.stamp;
              start_age_next = hit_age_next[i];
              start_old = position_old[i];
            end
          end
        end
      end

      // Take the first held cell past the gap from the tracked runs when they hold every cell
      // left. The search then ends here, and the timer runs from the oldest arrival in the runs.
      mid_ahead = ctx.mid_valid && !mid_moved && expected_marks.mid_run_ahead;
      runs_mid = mid_ahead && mid_older;
      runs_stamp = runs_mid ? ctx.mid_stamp : ctx.far_stamp;
      tracked_mid = mid_ahead && (rest_mid == HELD_W'(released));
      tracked_far = (rest_far == HELD_W'(released));
      tracked = gap_seen && !seek_step && !none_held && (tracked_mid || tracked_far);
      tracked_seq = tracked_mid ? ctx.mid_run : ctx.far_run;
      tracked_old = tracked && (runs_mid ? mid_old : far_old);
      if (tracked && !beyond_found) begin
        beyond_found = 1'b1;
        beyond_seq   = tracked_seq;
        if (tracked_mid) beyond_before_sop = ctx.sop_known && mid_run_before_sop;
        else if (far_moved) beyond_before_sop = ctx.sop_known && !expected_marks.past_first_sop;
        else beyond_before_sop = ctx.sop_known && far_run_before_sop;
      end

      // Skip at once when a cell left is past the timeout, and also when the oldest held cell is
      // still held and its timer has run out, as that timer would expire again at once. Gaps
      // before the first held sop of a resynchronized start are skipped without a timeout.
      oldest_old = oldest_overdue && !owner_gone;
      skip_now = beyond_found && (beyond_old || tracked_old || beyond_before_sop || ctx.lapsed
          || oldest_old);

      // Keep the arrival of the oldest held cell, which is the lowest held run start. Once a drain
      // has released it, take the first run start past the gap from this lookup, or from the runs
      // when they hold every cell left, or else leave the timer stopped until a walk finds it. A
      // drain that goes on may have released part of the mid run, so it leaves the stamp to the
      // step that reaches the gap.
      if (!none_held && gap_seen && (tracked || owner_gone || !ctx.oldest_known)) begin
        if (start_found) begin
          ctx.stamp = start_stamp;
          age_next.stamp = start_age_next;
          ctx.oldest_known = 1'b1;
        end else if (tracked) begin
          ctx.stamp = runs_stamp;
          age_next.stamp = runs_mid ? age_next.mid_stamp : age_next.far_stamp;
          ctx.oldest_known = 1'b1;
        end else begin
          ctx.oldest_known = 1'b0;
        end
      end else if (!none_held && owner_gone) begin
        ctx.oldest_known = 1'b0;
      end

      if (none_held) begin
        ctx.next_known = 1'b0;
        ctx.lapsed = 1'b0;
      end else if (seek_step) begin
        // Look on for the oldest held cell from the next marked block, or skip to the first held
        // cell when the oldest one found is past the timeout
        if (!ctx.oldest_known && next_ahead) begin
          ctx = seek_from(ctx, start_jump);
          follow_at_end = (start_jump == next_pos);
          walk_search = 1'b1;
        end else if (start_found && start_old) begin
          count_gap_timeout = !ctx.lapsed;
          ctx.lapsed = 1'b0;
          ctx.sop_known = 1'b0;
          tail_abort = ctx.open;
          ctx.open = 1'b0;
          ctx.expected = ctx.next_held;
          ctx = walk_from(ctx, ctx.next_held);
        end
      end else if (!gap_seen || (skip_now && ctx.open && (slots == 3'(LOOKUP_WIDTH)))) begin
        // Run cut short, or no room for the abort yet
        ctx = walk_from(ctx, ctx.expected);
        follow_at_end = !gap_seen && run_going;
      end else if (skip_now) begin
        // Held cell already past the timeout, skip the gap at once, counted already when the
        // timer expired during the walk
        count_gap_timeout = !beyond_before_sop && !ctx.lapsed;
        ctx.lapsed = 1'b0;
        if (!beyond_before_sop) ctx.sop_known = 1'b0;
        tail_abort = ctx.open;
        ctx.open = 1'b0;
        ctx.expected = beyond_seq;
        ctx = walk_from(ctx, beyond_seq);
      end else if (beyond_found) begin
        ctx.next_known = 1'b1;
        ctx.next_held  = beyond_seq;
        if (!ctx.oldest_known && next_ahead) begin
          ctx = seek_from(ctx, start_jump);
          follow_at_end = (start_jump == next_pos);
          walk_search = 1'b1;
        end
      end else if (next_ahead) begin
        // Look on for the first held cell from the next block that holds one. A timer that has run
        // out counts the gap now, and the walk skips to the cell when it finds it.
        if (oldest_old && !ctx.lapsed && !(ctx.open && (slots == 3'(LOOKUP_WIDTH)))) begin
          count_gap_timeout = 1'b1;
          ctx.lapsed = 1'b1;
          ctx.sop_known = 1'b0;
          tail_abort = ctx.open;
          ctx.open = 1'b0;
        end
        ctx = walk_from(ctx, held_jump);
        follow_at_end = (held_jump == next_pos);
        walk_search = 1'b1;
      end

      if (ctx.walking) follow_valid = 1'b1;
    end

    // Take the kind from the purge branches alone. Every other follow-on is a scan, so the kind
    // stays off the walk.
    follow_op.kind   = follow_purge ? OP_PURGE : OP_SCAN;
    follow_op.scan   = 1'b0;
    follow_op.search = walk_search && !follow_purge;

    // Leave the position of a scan follow-on to the written context, whose walk starts there. Only
    // a purge sets its position here, so the walk stays off the queue entry.
    follow_at_walk   = follow_valid && !follow_purge;

    // Clear the block that the expected cell left in the decision before, unless the highest held
    // cell wrapped into it. The clear comes one decision late, which keeps it off the decision.
    if (!fresh_tag && block_left) begin
      ctx.held_map[ctx_in.last_block]  = 1'b0;
      ctx.start_map[ctx_in.last_block] = 1'b0;
    end
    ctx.last_run = (ctx_in.mode == MODE_RUN) && (ctx.mode == MODE_RUN) && !fresh_tag;
    ctx.last_block = block_of(ctx_in.expected);

    insert_entry.tag = ctx.tag;
    insert_entry.start = is_start;
    ctx_out = ctx;
    age_out = age_next;
  end

endmodule
