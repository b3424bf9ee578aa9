// Ingress scheduler multicast lane

module afa_isched_mcast
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ           = SIZE_FULL,
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned STAGE        = 16,
    localparam int unsigned LINKS        = SZ.links,
    localparam int unsigned LINK_IW      = $clog2(LINKS),
    localparam int unsigned DEPTH_W      = $clog2(DEPTH),
    localparam int unsigned STAGE_W      = $clog2(STAGE),
    localparam int unsigned CELL_COUNT_W = IBUF_W + 1,
    localparam int unsigned PENDING      = 8,
    localparam int unsigned PENDING_W    = $clog2(PENDING),
    localparam int unsigned BUCKETS      = 64
) (
    input logic clk,
    input logic rst_n,

    // Multicast enqueue events, the VOQ field carries the class
    input logic               event_valid,
    input logic [CLASS_W-1:0] event_class,
    input logic               event_eop,

    // Announcements, multicast ones carry the class in the VOQ field
    input logic                  head_valid,
    input logic                  head_mcast,
    input logic [   CLASS_W-1:0] head_class,
    input logic [MC_GROUP_W-1:0] head_group,

    input logic [  BUCKETS-1:0][LINK_W-1:0] bucket_link,
    input logic [MAX_LINKS-1:0]             link_ok,
    input logic [         15:0]             settle_cycles,

    // Command of this cycle, taken when granted
    output logic               request,
    output logic               walk,
    output logic [CLASS_W-1:0] walk_class,
    output logic               send,
    output logic               send_free,
    output logic [ LINK_W-1:0] send_link,
    input  logic               granted,

    // Buffer of the send granted in the cycle before
    output logic [IBUF_W-1:0] send_buffer,

    // Buffers of walked cells, in command order
    input logic              walked,
    input logic [IBUF_W-1:0] walked_buffer,
    input logic              walked_eop
);

  // Complete cells of each class queue, counted from the enqueue events
  logic [7:0][CELL_COUNT_W-1:0] enqueued_cells;
  logic [7:0][CELL_COUNT_W-1:0] complete_cells;
  logic [7:0][CELL_COUNT_W-1:0] walked_cells;

  // Walked cells wait per class until the announcement of their packet names the bucket
  logic [7:0][STAGE_W-1:0] stage_read;
  logic [7:0][STAGE_W-1:0] stage_write;
  logic [7:0][STAGE_W:0] stage_filled;
  logic [7:0][STAGE_W:0] stage_claimed;
  logic [7:0][STAGE-1:0] stage_eop;
  logic [7:0][STAGE-1:0][5:0] announced;
  logic [7:0][STAGE_W-1:0] announce_read;
  logic [7:0][STAGE_W-1:0] announce_write;
  logic [7:0][STAGE_W:0] announce_count;
  logic [7:0][5:0] class_bucket;
  logic [7:0][LINK_W-1:0] class_link;
  logic [7:0] announce_arrive;
  logic [7:0] announce_leave;
  logic [7:0][STAGE_W-1:0] announce_next;
  logic [7:0][5:0] head_bucket;
  logic [5:0] new_bucket;

  // Per-link descriptor FIFOs, kept in one RAM addressed by link and position
  typedef struct packed {
    logic [5:0]         bucket;
    logic [CLASS_W-1:0] tclass;
    logic               last;
    logic [IBUF_W-1:0]  buffer;
  } entry_t;

  logic [LINKS-1:0][DEPTH_W-1:0] read_pointer;
  logic [LINKS-1:0][DEPTH_W-1:0] write_pointer;
  logic [LINKS-1:0][DEPTH_W:0] filled;
  logic [LINKS-1:0][DEPTH_W:0] claimed;
  logic [LINKS-1:0] pinned;
  logic [LINKS-1:0] pinned_last;
  entry_t read_entry;
  entry_t write_entry;

  // Packets with a cell sent on a link and their last cell not yet sent, per link and class
  logic [LINKS-1:0][7:0] open;
  logic sent;
  logic [LINK_IW-1:0] sent_link;

  // Link each class's packet in progress was queued on, so a packet never spans two FIFOs
  logic [7:0] lock_valid;
  logic [7:0][LINK_W-1:0] lock_link;
  logic [7:0][LINK_W-1:0] move_target;
  logic [7:0] lock_busy;

  // Relink of the FIFO of a link that lost its last bucket
  logic [LINKS-1:0] relink_due;
  logic [1:0] bucket_changed;
  logic move_pause;
  logic drain_active;
  logic [LINK_IW-1:0] drain_link;
  logic [LINK_IW-1:0] due_link;
  logic [DEPTH_W:0] drain_left;
  logic drain_fetch;
  logic fetched;
  logic drain_done;
  logic [7:0] seen;
  logic [7:0] lock_here;
  logic [7:0] relink_open;
  logic [7:0][LINK_W-1:0] relink_link;
  logic [7:0] deferred;
  logic [7:0][LINKS-1:0] pass_links;
  logic drain_clear;
  logic abandon;
  logic [LINK_W-1:0] live_link;
  logic live_blocked;
  logic defer;
  logic [LINK_W-1:0] relink_target;
  logic hold_valid;
  logic hold_write;
  entry_t hold_entry;
  logic [LINK_IW-1:0] hold_link;

  // Links that took over moved buckets, held while the fabric settles
  logic [BUCKETS-1:0][LINK_W-1:0] bucket_last;
  logic bucket_last_valid;
  logic [LINKS-1:0] gained;
  logic [LINKS-1:0] settling;
  logic [15:0] settle_left;

  // Classes of walks not yet reported
  logic [PENDING-1:0][CLASS_W-1:0] pending;
  logic [PENDING_W-1:0] pending_write;
  logic [PENDING_W-1:0] pending_read;
  logic [PENDING_W:0] pending_count;
  logic [CLASS_W-1:0] report_class;

  // Choices of this cycle
  logic [7:0] walk_ok;
  logic [2:0] walk_pointer;
  logic [7:0] move_ok;
  logic [2:0] move_pointer;
  logic move;
  logic [CLASS_W-1:0] move_class;
  logic [LINK_IW-1:0] move_link;
  logic move_last;
  logic [LINKS-1:0] send_ok;
  logic [LINK_IW-1:0] send_pointer;
  logic [LINK_IW-1:0] send_index;
  logic walk_granted;
  logic send_granted;

  // Move writes the link FIFO a cycle after the staging read
  logic moving;
  logic [LINK_IW-1:0] moving_link;
  logic [IBUF_W-1:0] moving_buffer;
  logic [5:0] moving_bucket;
  logic [CLASS_W-1:0] moving_class;
  logic moving_last;

  // Pick the first requesting class at or above the pointer, else the first at all
  function automatic logic [2:0] class_pick(input logic [7:0] ready, input logic [2:0] pointer);
    logic found_high;
    logic [2:0] first_high;
    logic [2:0] first_any;
    found_high = 1'b0;
    first_high = '0;
    first_any  = '0;
    for (int c = 7; c >= 0; c--) begin
      if (ready[c]) begin
        first_any = 3'(c);
        if (3'(c) >= pointer) begin
          found_high = 1'b1;
          first_high = 3'(c);
        end
      end
    end
    return found_high ? first_high : first_any;
  endfunction

  // Pick the first ready link at or above the pointer, or above it when past is set, else the
  // first at all
  function automatic logic [LINK_IW-1:0] link_pick(
      input logic [LINKS-1:0] ready, input logic [LINK_IW-1:0] pointer, input logic past);
    logic found_high;
    logic [LINK_IW-1:0] first_high;
    logic [LINK_IW-1:0] first_any;
    found_high = 1'b0;
    first_high = '0;
    first_any  = '0;
    for (int l = LINKS - 1; l >= 0; l--) begin
      if (ready[l]) begin
        first_any = LINK_IW'(l);
        if (LINK_IW'(l) > pointer || (!past && LINK_IW'(l) == pointer)) begin
          found_high = 1'b1;
          first_high = LINK_IW'(l);
        end
      end
    end
    return found_high ? first_high : first_any;
  endfunction

  // Hash (group, class) into the 64 buckets
  function automatic logic [5:0] flow_hash(input logic [MC_GROUP_W-1:0] group_id,
                                           input logic [2:0] class_id);
    return group_id[5:0] ^ group_id[11:6] ^ {group_id[12], class_id, 2'b00};
  endfunction

  // Count the cells of complete packets from the enqueue events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueued_cells <= '0;
      complete_cells <= '0;
    end else if (event_valid) begin
      enqueued_cells[event_class] <= enqueued_cells[event_class] + CELL_COUNT_W'(1);
      if (event_eop) complete_cells[event_class] <= enqueued_cells[event_class] + CELL_COUNT_W'(1);
    end
  end

  // Find the links that still hold a bucket
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned <= '0;
      pinned_last <= '0;
    end else begin
      pinned_last <= pinned;
      pinned <= '0;
      for (int b = 0; b < BUCKETS; b++) begin
        if (32'(bucket_link[b]) < LINKS) pinned[LINK_IW'(bucket_link[b])] <= 1'b1;
      end
    end
  end

  // Hold a link that took over a moved bucket for settle_cycles, so cells of the moved flows that
  // are still in the fabric on the old path arrive ahead of the cells that follow on the new one
  always_comb begin
    gained = '0;
    for (int b = 0; b < BUCKETS; b++) begin
      if (bucket_last_valid && bucket_last[b] != bucket_link[b] && 32'(bucket_link[b]) < LINKS)
        gained[LINK_IW'(bucket_link[b])] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_last_valid <= 1'b0;
      settling <= '0;
      settle_left <= '0;
    end else begin
      bucket_last_valid <= 1'b1;
      if (gained != '0) begin
        settling <= settling | gained;
        settle_left <= settle_cycles;
      end else if (settle_left != '0) begin
        settle_left <= settle_left - 16'd1;
      end else begin
        settling <= '0;
      end
    end
  end

  always_ff @(posedge clk) bucket_last <= bucket_link;

  // Walk any complete cell of a class ahead of its packet's announcement. One staging entry is
  // kept spare, which bounds the announced packets that wait to STAGE.
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      walk_ok[c] = complete_cells[c] != walked_cells[c] && 32'(stage_claimed[c]) < STAGE - 1;
    end
  end

  always_comb begin
    walk = |walk_ok && 32'(pending_count) < PENDING;
    walk_class = class_pick(walk_ok, walk_pointer);
  end

  // Queue the bucket of every announced packet of a class. A packet is announced only once the
  // packet before it has been walked, so every waiting packet but the newest has a cell staged.
  always_comb begin
    new_bucket = flow_hash(head_group, head_class);
    for (int c = 0; c < 8; c++) begin
      announce_arrive[c] = head_valid && head_mcast && head_class == 3'(c);
      announce_leave[c] = move && move_last && move_class == 3'(c);
      announce_next[c] = announce_read[c] + STAGE_W'(announce_leave[c]);
      head_bucket[c] = (announce_arrive[c] && announce_write[c] == announce_next[c]) ? new_bucket
          : announced[c][announce_next[c]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announce_read  <= '0;
      announce_write <= '0;
      announce_count <= '0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        announce_read[c] <= announce_next[c];
        if (announce_arrive[c]) announce_write[c] <= announce_write[c] + STAGE_W'(1);
        announce_count[c] <= announce_count[c] + (STAGE_W + 1)'(announce_arrive[c])
            - (STAGE_W + 1)'(announce_leave[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid && head_mcast) announced[head_class][announce_write[head_class]] <= new_bucket;
  end

  // Look up the bucket and link of the packet each class moves next, registered from the next
  // queue head. A cell moved to a link that has just lost its bucket is relinked with the others.
  always_ff @(posedge clk) begin
    for (int c = 0; c < 8; c++) begin
      class_bucket[c] <= head_bucket[c];
      class_link[c]   <= bucket_link[head_bucket[c]];
    end
  end

  // Move staged cells of an announced packet to the link FIFO, one a cycle. Moves wait while a
  // relink is due, because a moved flow's later cells must queue behind its relinked ones. A
  // packet already locked to a link that no relink will drain goes on moving until the drain
  // starts, because a relinked packet of its class must not land between its cells.
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      move_target[c] = lock_valid[c] ? lock_link[c] : class_link[c];
      lock_busy[c] = lock_valid[c] && !relink_due[LINK_IW'(lock_link[c])];
      move_ok[c] = stage_filled[c] != '0 && announce_count[c] != '0 && 32'(move_target[c]) < LINKS
          && 32'(claimed[LINK_IW'(move_target[c])]) < DEPTH
          && (!move_pause || (lock_busy[c] && !drain_active));
    end
  end

  always_comb begin
    move = |move_ok;
    move_class = class_pick(move_ok, move_pointer);
  end

  assign move_link = LINK_IW'(move_target[move_class]);
  assign move_last = stage_eop[move_class][stage_read[move_class]];

  // Send from a link with a free slot, or free the abandoned cells left on a link without a
  // bucket. A relink read takes the descriptor RAM's read port, so nothing is sent in its cycle.
  // Sends go on while a relinked cell waits for room, because they make that room. A link that
  // waits for its relink sends nothing, even when it holds a bucket again, because its queue
  // still holds cells that must move first.
  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      send_ok[l] = filled[l] != '0 && !drain_fetch && !relink_due[l]
          && ((pinned[l] && link_ok[l] && !settling[l]) || (!pinned[l] && !pinned_last[l]));
    end
  end

  always_comb begin
    send = |send_ok;
    send_index = link_pick(send_ok, send_pointer, 1'b0);
  end

  assign send_link = LINK_W'(send_index);
  assign send_free = !pinned[send_index];
  assign request = walk || send;

  assign walk_granted = granted && walk;
  assign send_granted = granted && send;
  assign report_class = pending[pending_read];

  // Remember the class of each walk until its buffer is reported
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_write <= '0;
      pending_read  <= '0;
      pending_count <= '0;
      walked_cells  <= '0;
      walk_pointer  <= '0;
    end else begin
      pending_write <= pending_write + PENDING_W'(walk_granted);
      pending_read  <= pending_read + PENDING_W'(walked);
      pending_count <= pending_count + (PENDING_W + 1)'(walk_granted) - (PENDING_W + 1)'(walked);
      if (walk_granted) begin
        walked_cells[walk_class] <= walked_cells[walk_class] + CELL_COUNT_W'(1);
        walk_pointer <= walk_class + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_granted) pending[pending_write] <= walk_class;
  end

  // Fill and drain the staging FIFOs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_read <= '0;
      stage_write <= '0;
      stage_filled <= '0;
      stage_claimed <= '0;
      move_pointer <= '0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        logic reported;
        logic taken;
        logic walked_here;
        reported = walked && report_class == 3'(c);
        taken = move && move_class == 3'(c);
        walked_here = walk_granted && walk_class == 3'(c);
        if (reported) stage_write[c] <= stage_write[c] + STAGE_W'(1);
        if (taken) stage_read[c] <= stage_read[c] + STAGE_W'(1);
        stage_filled[c]  <= stage_filled[c] + (STAGE_W + 1)'(reported) - (STAGE_W + 1)'(taken);
        stage_claimed[c] <= stage_claimed[c] + (STAGE_W + 1)'(walked_here) - (STAGE_W + 1)'(taken);
      end
      if (move) move_pointer <= move_class + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (walked) stage_eop[report_class][stage_write[report_class]] <= walked_eop;
  end

  afa_ram_1r1w #(
      .DEPTH(8 * STAGE),
      .WIDTH(IBUF_W)
  ) u_stage (
      .clk  (clk),
      .read (move),
      .raddr({move_class, stage_read[move_class]}),
      .rdata(moving_buffer),
      .write(walked),
      .waddr({report_class, stage_write[report_class]}),
      .wdata(walked_buffer)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) moving <= 1'b0;
    else moving <= move;
    moving_link   <= move_link;
    moving_bucket <= class_bucket[move_class];
    moving_class  <= move_class;
    moving_last   <= move_last;
  end

  // Lock each class to the link of its packet in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= '0;
    end else if (move) begin
      lock_valid[move_class] <= !move_last;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      lock_link[move_class] <= LINK_W'(move_link);
    end else if (fetched && !abandon && lock_here[read_entry.tclass]) begin
      lock_link[read_entry.tclass] <= relink_target;
    end
  end

  // Start a relink once a link holds no bucket, one link at a time in turn after the last one,
  // and only after every locked packet on a link that stays has moved in whole
  assign due_link = link_pick(relink_due, drain_link, 1'b1);

  assign move_pause = bucket_changed != '0 || relink_due != '0 || drain_active;
  assign drain_fetch = drain_active && drain_left != '0 && filled[drain_link] != '0 && !fetched
      && (!hold_valid || hold_write);
  assign drain_done = drain_active && drain_left == '0 && !fetched && !hold_valid;

  // A drain that put cells back on its own link runs again, after the other links it waits for
  assign drain_clear = drain_done && deferred == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relink_due <= '0;
      bucket_changed <= '0;
      drain_active <= 1'b0;
      drain_link <= '0;
      drain_left <= '0;
      fetched <= 1'b0;
      seen <= '0;
      lock_here <= '0;
      relink_open <= '0;
      deferred <= '0;
      pass_links <= '0;
    end else begin
      bucket_changed <= {bucket_changed[0], bucket_last_valid && bucket_last != bucket_link};
      relink_due <= (relink_due | (pinned_last & ~pinned)) & ~(LINKS'(drain_clear) << drain_link);
      fetched <= drain_fetch;
      if (drain_fetch) drain_left <= drain_left - (DEPTH_W + 1)'(1);
      if (fetched && read_entry.last) seen[read_entry.tclass] <= 1'b1;
      if (fetched && !abandon) relink_open[read_entry.tclass] <= !read_entry.last;
      if (fetched && defer) deferred[read_entry.tclass] <= 1'b1;
      if (fetched && !abandon && LINK_IW'(relink_target) != drain_link) begin
        pass_links[read_entry.tclass][LINK_IW'(relink_target)] <= 1'b1;
      end
      if (drain_done) begin
        drain_active <= 1'b0;
      end else if (!drain_active && relink_due != '0 && !moving && lock_busy == '0) begin
        drain_active <= 1'b1;
        drain_link <= due_link;
        drain_left <= claimed[due_link];
        seen <= '0;
        relink_open <= '0;
        deferred <= '0;
        pass_links <= '0;
        for (int c = 0; c < 8; c++) begin
          lock_here[c] <= lock_valid[c] && lock_link[c] == LINK_W'(due_link);
        end
      end
    end
  end

  // Free the rest of a packet already started on the lost link, because its tag names that link.
  // Every other packet goes whole to the link its bucket names at its first cell, so a bucket
  // that moves during the drain cannot split it.
  assign abandon = open[drain_link][read_entry.tclass] && !seen[read_entry.tclass];
  assign live_link = bucket_link[read_entry.bucket];

  // Put a packet back on the drained link instead when its class already sent cells this pass
  // to a link that has since been lost, so the flow stays in order behind them. The same holds
  // for a link that waits for its own relink but holds a bucket again, when it is full or its
  // class is locked there. Later packets of the class follow it back.
  assign live_blocked = relink_due[LINK_IW'(live_link)] && LINK_IW'(live_link) != drain_link
      && ((lock_valid[read_entry.tclass] && lock_link[read_entry.tclass] == live_link)
      || 32'(claimed[LINK_IW'(live_link)]) >= DEPTH);
  assign defer = !abandon && !relink_open[read_entry.tclass] && (deferred[read_entry.tclass]
      || live_blocked || (pass_links[read_entry.tclass] & relink_due) != '0);

  always_comb begin
    if (abandon || defer) relink_target = LINK_W'(drain_link);
    else if (relink_open[read_entry.tclass]) relink_target = relink_link[read_entry.tclass];
    else relink_target = live_link;
  end

  always_ff @(posedge clk) begin
    if (fetched && !abandon) relink_link[read_entry.tclass] <= relink_target;
  end

  assign hold_write = hold_valid && 32'(claimed[hold_link]) < DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n) hold_valid <= 1'b0;
    else if (fetched) hold_valid <= 1'b1;
    else if (hold_write) hold_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fetched) begin
      hold_entry <= read_entry;
      hold_link  <= LINK_IW'(relink_target);
    end
  end

  // Track packets in progress on each link from the sent descriptors
  always_ff @(posedge clk) begin
    if (!rst_n) sent <= 1'b0;
    else sent <= send_granted && !send_free;
    sent_link <= send_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      if (sent) open[sent_link][read_entry.tclass] <= !read_entry.last;
      if (drain_clear) open[drain_link] <= '0;
    end
  end

  // Fill and drain the descriptor FIFOs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      filled <= '0;
      claimed <= '0;
      send_pointer <= '0;
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        logic written;
        logic taken;
        logic claimed_here;
        written = (moving && moving_link == LINK_IW'(l)) || (hold_write && hold_link == LINK_IW'(l));
        taken = (send_granted && send_index == LINK_IW'(l))
            || (drain_fetch && drain_link == LINK_IW'(l));
        claimed_here = (move && move_link == LINK_IW'(l)) || (hold_write && hold_link == LINK_IW'(l));
        if (written) write_pointer[l] <= write_pointer[l] + DEPTH_W'(1);
        if (taken) read_pointer[l] <= read_pointer[l] + DEPTH_W'(1);
        filled[l]  <= filled[l] + (DEPTH_W + 1)'(written) - (DEPTH_W + 1)'(taken);
        claimed[l] <= claimed[l] + (DEPTH_W + 1)'(claimed_here) - (DEPTH_W + 1)'(taken);
      end
      if (send_granted) begin
        send_pointer <= (32'(send_index) == LINKS - 1) ? '0 : send_index + LINK_IW'(1);
      end
    end
  end

  // The relink reads only while nothing is sent, and writes only while nothing is moved
  always_comb begin
    if (hold_write) write_entry = hold_entry;
    else write_entry = '{moving_bucket, moving_class, moving_last, moving_buffer};
  end

  afa_ram_1r1w #(
      .DEPTH((1 << LINK_IW) * DEPTH),
      .WIDTH($bits(entry_t))
  ) u_descriptor (
      .clk(clk),
      .read(send_granted || drain_fetch),
      .raddr(drain_fetch ? {drain_link, read_pointer[drain_link]}
                         : {send_index, read_pointer[send_index]}),
      .rdata(read_entry),
      .write(moving || hold_write),
      .waddr(hold_write ? {hold_link, write_pointer[hold_link]}
                        : {moving_link, write_pointer[moving_link]}),
      .wdata(write_entry)
  );

  assign send_buffer = read_entry.buffer;

endmodule
