// Ingress scheduler multicast lane

module afa_isched_mcast
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ        = SIZE_FULL,
    parameter  int unsigned DEPTH     = 16,
    localparam int unsigned LINKS     = SZ.links,
    localparam int unsigned LINK_IW   = $clog2(LINKS),
    localparam int unsigned DEPTH_W   = $clog2(DEPTH),
    localparam int unsigned CELLS_W   = 6,
    localparam int unsigned PENDING   = 8,
    localparam int unsigned PENDING_W = $clog2(PENDING),
    localparam int unsigned BUCKETS   = 64
) (
    input logic clk,
    input logic rst_n,

    // Announcements, multicast ones carry the class in the VOQ field
    input logic                   head_valid,
    input logic                   head_mcast,
    input logic [    CLASS_W-1:0] head_class,
    input logic [PKT_UNITS_W-1:0] head_units,
    input logic [ MC_GROUP_W-1:0] head_group,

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
    input logic [IBUF_W-1:0] walked_buffer
);

  // Packet being walked in each class queue
  logic [7:0] known;
  logic [7:0][5:0] bucket;
  logic [7:0][5:0] bucket_next;
  logic [7:0][LINK_W-1:0] class_link;
  logic [7:0][CELLS_W-1:0] remaining;

  // Per-link descriptor FIFOs, kept in one RAM addressed by link and position
  logic [LINKS-1:0][DEPTH_W-1:0] read_pointer;
  logic [LINKS-1:0][DEPTH_W-1:0] write_pointer;
  logic [LINKS-1:0][DEPTH_W:0] filled;
  logic [LINKS-1:0][DEPTH_W:0] claimed;
  logic [LINKS-1:0] pinned;

  // Links that took over moved buckets, held while the fabric settles
  logic [BUCKETS-1:0][LINK_W-1:0] bucket_last;
  logic bucket_last_valid;
  logic [LINKS-1:0] gained;
  logic [LINKS-1:0] settling;
  logic [15:0] settle_left;

  // Links of walks not yet reported
  logic [PENDING-1:0][LINK_IW-1:0] pending;
  logic [PENDING_W-1:0] pending_write;
  logic [PENDING_W-1:0] pending_read;
  logic [PENDING_W:0] pending_count;
  logic [LINK_IW-1:0] report_link;

  // Choices of this cycle
  logic [7:0] walk_ok;
  logic [2:0] walk_pointer;
  logic [LINKS-1:0] send_ok;
  logic [LINK_IW-1:0] send_pointer;
  logic [LINK_IW-1:0] send_index;
  logic [LINK_IW-1:0] walk_index;
  logic walk_granted;
  logic send_granted;

  function automatic logic [CELLS_W-1:0] packet_cells(input logic [PKT_UNITS_W-1:0] unit_count);
    return CELLS_W'((unit_count + PKT_UNITS_W'(3)) >> 2);
  endfunction

  // Hash (group, class) into the 64 buckets
  function automatic logic [5:0] flow_hash(input logic [MC_GROUP_W-1:0] group_id,
                                           input logic [2:0] class_id);
    return group_id[5:0] ^ group_id[11:6] ^ {group_id[12], class_id, 2'b00};
  endfunction

  // Find the links that still hold a bucket. A link without one has lost its flows to other
  // links, so its queued cells are freed unsent to keep every flow in order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned <= '0;
    end else begin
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

  // Look up the link of each class's packet a cycle ahead, to keep the bucket table off the walk
  // choice. A cell walked on a link that has just lost its bucket is freed like the others there.
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      bucket_next[c] = (head_valid && head_mcast && head_class == 3'(c)) ?
          flow_hash(head_group, head_class) : bucket[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 8; c++) begin
      bucket[c] <= bucket_next[c];
      class_link[c] <= bucket_link[bucket_next[c]];
    end
  end

  // Walk a class whose packet's link has room
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      walk_ok[c] = known[c] && 32'(class_link[c]) < LINKS
          && 32'(claimed[LINK_IW'(class_link[c])]) < DEPTH;
    end
  end

  always_comb begin
    logic found_high;
    logic [2:0] first_high;
    logic [2:0] first_any;
    found_high = 1'b0;
    first_high = '0;
    first_any  = '0;
    for (int c = 7; c >= 0; c--) begin
      if (walk_ok[c]) begin
        first_any = 3'(c);
        if (3'(c) >= walk_pointer) begin
          found_high = 1'b1;
          first_high = 3'(c);
        end
      end
    end
    walk = |walk_ok && 32'(pending_count) < PENDING;
    walk_class = found_high ? first_high : first_any;
  end

  assign walk_index = LINK_IW'(class_link[walk_class]);

  // Send from a link with a free slot, or free the cells of a link that lost its flows
  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      send_ok[l] = filled[l] != '0 && ((link_ok[l] && !settling[l]) || !pinned[l]);
    end
  end

  always_comb begin
    logic found_high;
    logic [LINK_IW-1:0] first_high;
    logic [LINK_IW-1:0] first_any;
    found_high = 1'b0;
    first_high = '0;
    first_any  = '0;
    for (int l = LINKS - 1; l >= 0; l--) begin
      if (send_ok[l]) begin
        first_any = LINK_IW'(l);
        if (LINK_IW'(l) >= send_pointer) begin
          found_high = 1'b1;
          first_high = LINK_IW'(l);
        end
      end
    end
    send = |send_ok;
    send_index = found_high ? first_high : first_any;
  end

  assign send_link = LINK_W'(send_index);
  assign send_free = !pinned[send_index];
  assign request = walk || send;

  assign walk_granted = granted && walk;
  assign send_granted = granted && send;
  assign report_link = pending[pending_read];

  // Track the packet of each class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
      walk_pointer <= '0;
    end else begin
      if (walk_granted) begin
        if (remaining[walk_class] == CELLS_W'(1)) known[walk_class] <= 1'b0;
        walk_pointer <= walk_class + 3'd1;
      end
      if (head_valid && head_mcast) known[head_class] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_granted) remaining[walk_class] <= remaining[walk_class] - CELLS_W'(1);
    if (head_valid && head_mcast) begin
      remaining[head_class] <= packet_cells(head_units);
    end
  end

  // Remember the link of each walk until its buffer is reported
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_write <= '0;
      pending_read  <= '0;
      pending_count <= '0;
    end else begin
      pending_write <= pending_write + PENDING_W'(walk_granted);
      pending_read  <= pending_read + PENDING_W'(walked);
      pending_count <= pending_count + (PENDING_W + 1)'(walk_granted) - (PENDING_W + 1)'(walked);
    end
  end

  always_ff @(posedge clk) begin
    if (walk_granted) pending[pending_write] <= walk_index;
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
        logic reported;
        logic taken;
        logic walked_here;
        reported = walked && report_link == LINK_IW'(l);
        taken = send_granted && send_index == LINK_IW'(l);
        walked_here = walk_granted && walk_index == LINK_IW'(l);
        if (reported) write_pointer[l] <= write_pointer[l] + DEPTH_W'(1);
        if (taken) read_pointer[l] <= read_pointer[l] + DEPTH_W'(1);
        filled[l]  <= filled[l] + (DEPTH_W + 1)'(reported) - (DEPTH_W + 1)'(taken);
        claimed[l] <= claimed[l] + (DEPTH_W + 1)'(walked_here) - (DEPTH_W + 1)'(taken);
      end
      if (send_granted) begin
        send_pointer <= (32'(send_index) == LINKS - 1) ? '0 : send_index + LINK_IW'(1);
      end
    end
  end

  afa_ram_1r1w #(
      .DEPTH((1 << LINK_IW) * DEPTH),
      .WIDTH(IBUF_W)
  ) u_descriptor (
      .clk  (clk),
      .read (send_granted),
      .raddr({send_index, read_pointer[send_index]}),
      .rdata(send_buffer),
      .write(walked),
      .waddr({report_link, write_pointer[report_link]}),
      .wdata(walked_buffer)
  );

endmodule
