// Ingress buffer dequeue pipeline

module afa_ibuf_deq
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter  afa_size_t   SZ      = SIZE_FULL,
    localparam int unsigned QUEUES  = SZ.voqs + MC_QUEUES,
    localparam int unsigned QADDR_W = $clog2(QUEUES),
    localparam int unsigned ROWS    = SZ.ibufs / 2,
    localparam int unsigned ROW_AW  = $clog2(ROWS),
    localparam int unsigned BUF_AW  = $clog2(SZ.ibufs)
) (
    input logic clk,
    input logic rst_n,

    afa_deq_if.sink deq,

    // Table clear after reset
    input logic               init_active,
    input logic [QADDR_W-1:0] init_queue,

    // Read yield and free-path room
    input  logic       yield,
    input  logic [2:0] flush_queued,
    output logic       read_active,
    output logic       read_bank,

    // Commits of both pipelines, the lane of this cycle's enqueue is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  afa_ibuf_enq_commit_t               enq_now,
    /* verilator lint_on UNUSEDSIGNAL */
    input  afa_ibuf_enq_commit_t               enq_last,
    output afa_ibuf_deq_commit_t               deq_last,
    output logic                               flush_now,
    output logic                 [QADDR_W-1:0] flush_queue,

    // Enqueue counts and heads kept by the enqueue pipeline
    output logic                          view_read,
    output logic            [QADDR_W-1:0] view_addr,
    input  afa_ibuf_count_t               view_count,
    input  afa_ibuf_link_t  [  LANES-1:0] view_head,

    // Dequeue counts read by the enqueue pipeline
    input  logic                          count_read,
    input  logic            [QADDR_W-1:0] count_addr,
    output afa_ibuf_count_t               count_rdata,

    // Admission depth
    input  logic [QADDR_W-1:0] adm_addr,
    output logic [TOTAL_W-1:0] adm_cells,

    // Data row read
    output logic                        data_read,
    output logic           [ROW_AW-1:0] data_row,
    input  logic           [CELL_W-1:0] data_cell,
    input  afa_cell_meta_t              data_meta,
    input  logic                        data_uncorrectable,

    // Next-pointer and packet table reads
    output logic                          link_read,
    output logic             [BUF_AW-1:0] link_addr,
    input  afa_ibuf_link_t                link_entry,
    output logic                          packet_read,
    output logic             [BUF_AW-1:0] packet_addr,
    input  afa_ibuf_packet_t              packet_entry,

    // Freed buffer
    output logic              free_push,
    output logic [BUF_AW-1:0] free_buffer,

    // Flushed queue to the free path
    output logic            flush_push,
    output afa_ibuf_flush_t flush_entry,

    // Cell out and head announcements
           afa_icell_if.source                   icell,
    output logic                                 announce_valid,
    output logic                                 announce_mcast,
    output logic               [      VOQ_W-1:0] announce_voq,
    output afa_ibuf_packet_t                     announce_packet,
    output logic               [PKT_COUNT_W-1:0] announce_number
);

  localparam int unsigned FLUSH_DEPTH = 4;
  localparam int unsigned STAGES = 5;

  typedef logic [CELL_WORDS:0][31:0] zero_crc_table_t;

  // Build the CRC-32 of n zero payload words
  function automatic zero_crc_table_t zero_crc_table();
    zero_crc_table_t table_out;
    logic [31:0] state;
    state = '1;
    for (int words = 0; words <= CELL_WORDS; words++) begin
      table_out[words] = ~state;
      for (int step = 0; step < WORD_W; step++) begin
        state = state[0] ? ((state >> 1) ^ CRC32_POLY) : (state >> 1);
      end
    end
    return table_out;
  endfunction

  localparam zero_crc_table_t ZERO_CRC = zero_crc_table();

  typedef struct packed {
    logic               valid;
    afa_deq_op_e        op;
    logic               mcast;
    logic [VOQ_W-1:0]   voq;
    logic [LINK_W-1:0]  link;
    logic [QADDR_W-1:0] queue_id;
    logic               walk;
    logic               by_buffer;
    logic [IBUF_W-1:0]  buffer;
  } command_t;

  typedef struct packed {
    logic                          valid;
    afa_deq_op_e                   op;
    logic                          mcast;
    logic [VOQ_W-1:0]              voq;
    logic [LINK_W-1:0]             link;
    logic [QADDR_W-1:0]            queue_id;
    logic                          walk;
    logic                          by_buffer;
    logic                          release_cell;
    logic [IBUF_W-1:0]             target;
    logic                          active;
    logic [LANE_W-1:0]             lane;
    afa_ibuf_link_t                head;
    logic                          successor;
    logic                          announce;
    logic [TOTAL_W-1:0]            ann_number;
    afa_ibuf_head_t [LANES-1:0]    flush_head;
    afa_ibuf_link_t [LANES-1:0]    flush_first;
    logic [LANES-1:0][TOTAL_W-1:0] flush_cells;
  } stage_t;

  // Queue state as seen by the command being committed
  typedef struct packed {
    afa_ibuf_count_t            own;
    afa_ibuf_count_t            enqueued;
    afa_ibuf_head_t [LANES-1:0] head;
    afa_ibuf_link_t [LANES-1:0] first;
  } view_t;

  logic                               accept;
  logic                 [QADDR_W-1:0] accept_queue;
  logic                               freeze;
  logic                               advance;

  command_t                           stage_1;
  stage_t                             next_1;
  stage_t               [   STAGES:2] stage;
  logic                               first_1;
  view_t                              held;
  view_t                              view;
  afa_ibuf_count_t                    own_rdata;
  afa_ibuf_head_t       [  LANES-1:0] head_rdata;
  afa_ibuf_deq_commit_t               own_last;
  afa_ibuf_head_write_t               head_write;
  afa_ibuf_head_write_t               head_write_last;

  logic                 [TOTAL_W-1:0] index;
  logic                 [TOTAL_W-1:0] queued;
  logic                 [TOTAL_W-1:0] done_after;
  logic                 [TOTAL_W-1:0] lookahead;
  logic                               commit;
  logic                               state_write;
  afa_ibuf_count_t                    next_own;
  logic                               table_write;
  logic                 [QADDR_W-1:0] table_addr;
  afa_ibuf_count_t                    table_count;
  logic                 [        2:0] flushes_in_flight;

  logic                 [ CELL_W-1:0] cell_4;
  afa_cell_meta_t                     meta_4;
  logic                               lost_4;
  afa_ibuf_link_t                     successor_5;

  assign freeze  = yield;
  assign advance = !freeze;

  // Count flushes still in the pipeline against the free-path room
  always_comb begin
    flushes_in_flight = 3'(stage_1.valid && stage_1.op == DEQ_FLUSH);
    for (int k = 2; k <= STAGES; k++) begin
      flushes_in_flight += 3'(stage[k].valid && stage[k].op == DEQ_FLUSH);
    end
  end

  assign deq.ready = !init_active && !freeze
      && (32'(flushes_in_flight) + 32'(flush_queued) < FLUSH_DEPTH);
  assign accept = deq.valid && deq.ready;
  assign accept_queue = deq.mcast
      ? QADDR_W'(SZ.voqs) + QADDR_W'(deq.voq[CLASS_W-1:0])
      : QADDR_W'(deq.voq);

  assign view_read = accept;
  assign view_addr = accept_queue;

  // Stage 1 holds the command while the pipeline is frozen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_1.valid <= 1'b0;
      first_1 <= 1'b0;
    end else if (advance) begin
      stage_1.valid <= accept;
      first_1 <= accept;
    end else begin
      first_1 <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && accept) begin
      stage_1.op        <= deq.op;
      stage_1.mcast     <= deq.mcast;
      stage_1.voq       <= deq.voq;
      stage_1.link      <= deq.link;
      stage_1.queue_id  <= accept_queue;
      stage_1.walk      <= deq.mcast && deq.walk;
      stage_1.by_buffer <= deq.mcast && deq.by_buffer;
      stage_1.buffer    <= deq.buffer;
    end
    held <= view;
  end

  // Bring the queue state up to date with writes the table read missed
  always_comb begin
    view = held;
    if (first_1) begin
      view.own      = own_rdata;
      view.enqueued = view_count;
      view.head     = head_rdata;
      view.first    = view_head;
      if (own_last.valid && QADDR_W'(own_last.queue_id) == stage_1.queue_id) begin
        view.own = own_last.count;
      end
      if (head_write_last.valid && QADDR_W'(head_write_last.queue_id) == stage_1.queue_id) begin
        for (int l = 0; l < LANES; l++) begin
          if (head_write_last.flush) view.head[l].valid = 1'b0;
          else if (head_write_last.lane == LANE_W'(l)) view.head[l] = head_write_last.head;
        end
      end
    end

    if (enq_last.valid && QADDR_W'(enq_last.queue_id) == stage_1.queue_id) begin
      view.enqueued.cells   = enq_last.index + 1'b1;
      view.enqueued.packets = enq_last.packets + TOTAL_W'(enq_last.entry.eop);
      if (enq_last.to_empty) view.first[enq_last.lane] = enq_last.entry;
    end

    // Older pipeline stages write the head table later, so they are applied here
    if (head_write.valid && QADDR_W'(head_write.queue_id) == stage_1.queue_id) begin
      for (int l = 0; l < LANES; l++) begin
        if (head_write.flush) view.head[l].valid = 1'b0;
        else if (head_write.lane == LANE_W'(l)) view.head[l] = head_write.head;
      end
    end
    for (int k = STAGES - 1; k >= 2; k--) begin
      if (stage[k].valid && stage[k].op == DEQ_FLUSH && stage[k].queue_id == stage_1.queue_id) begin
        for (int l = 0; l < LANES; l++) view.head[l].valid = 1'b0;
      end
    end
  end

  // Commit the command against the queue state
  always_comb begin
    index = view.own.cells;
    queued = view.enqueued.cells - index;
    done_after = view.own.packets;

    next_1 = '{
        valid: stage_1.valid,
        op: stage_1.op,
        mcast: stage_1.mcast,
        voq: stage_1.voq,
        link: stage_1.link,
        queue_id: stage_1.queue_id,
        walk: stage_1.walk,
        by_buffer: stage_1.by_buffer,
        default: '0
    };
    next_1.lane = index[LANE_W-1:0];
    next_1.head = view.head[next_1.lane].valid ? view.head[next_1.lane].entry
                                               : view.first[next_1.lane];
    next_1.active = stage_1.op != DEQ_FLUSH && queued != '0 && (stage_1.walk || !stage_1.by_buffer);

    // The cell read and freed is the head, or the walked buffer named by the command
    next_1.release_cell = stage_1.op != DEQ_FLUSH
        && (stage_1.by_buffer || (next_1.active && !stage_1.walk));
    next_1.target = stage_1.by_buffer ? stage_1.buffer : next_1.head.buffer;

    // Both pipelines commit against counts from before this cycle. An enqueue of the lane successor
    // or of the next last cell in this same cycle is matched here, because the enqueue side links
    // it behind this cell instead of making it a lane head.
    next_1.successor = queued > TOTAL_W'(LANES)
        || (enq_now.valid && QADDR_W'(enq_now.queue_id) == stage_1.queue_id
            && enq_now.index == index + TOTAL_W'(LANES));
    done_after = view.own.packets + TOTAL_W'(next_1.head.eop);

    // The end of a packet announces the packet one lookahead later, which the enqueue side stored
    // at this cell's buffer if it was complete before this cycle or completes in it
    lookahead = stage_1.mcast ? TOTAL_W'(1) : TOTAL_W'(HEAD_LOOKAHEAD);
    next_1.ann_number = view.own.packets + lookahead;
    next_1.announce = next_1.head.eop
        && (view.enqueued.packets - done_after >= lookahead
            || (enq_now.valid && QADDR_W'(enq_now.queue_id) == stage_1.queue_id
                && enq_now.entry.eop && enq_now.packets == next_1.ann_number));

    // Split the cells of a flushed queue over its lanes
    next_1.flush_head = view.head;
    next_1.flush_first = view.first;
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_W-1:0] offset;
      offset = LANE_W'(l) - index[LANE_W-1:0];
      next_1.flush_cells[l] = queued > TOTAL_W'(offset)
          ? ((queued - TOTAL_W'(offset) - 1'b1) >> LANE_W) + 1'b1 : '0;
    end

    next_own = '{cells: index + 1'b1, packets: done_after};
    if (stage_1.op == DEQ_FLUSH) next_own = view.enqueued;

    state_write = commit && (next_1.active || stage_1.op == DEQ_FLUSH);
  end

  assign commit = stage_1.valid && advance;
  assign flush_now = commit && stage_1.op == DEQ_FLUSH;
  assign flush_queue = stage_1.queue_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_last.valid <= 1'b0;
    end else begin
      own_last <= '{valid: state_write, queue_id: QUEUE_W'(stage_1.queue_id), count: next_own};
    end
  end

  assign deq_last = own_last;

  // Clear the tables after reset
  always_comb begin
    table_write = init_active || state_write;
    table_addr  = init_active ? init_queue : stage_1.queue_id;
    table_count = init_active ? '0 : next_own;
  end

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(afa_ibuf_count_t)),
      .COLLISION("DISCARD")
  ) u_state (
      .clk  (clk),
      .read (accept),
      .raddr(accept_queue),
      .rdata(own_rdata),
      .write(table_write),
      .waddr(table_addr),
      .wdata(table_count)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(afa_ibuf_count_t)),
      .COLLISION("DISCARD")
  ) u_view (
      .clk  (clk),
      .read (count_read),
      .raddr(count_addr),
      .rdata(count_rdata),
      .write(table_write),
      .waddr(table_addr),
      .wdata(table_count)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(TOTAL_W),
      .COLLISION("WRITE_FIRST")
  ) u_adm (
      .clk  (clk),
      .read (1'b1),
      .raddr(adm_addr),
      .rdata(adm_cells),
      .write(table_write),
      .waddr(table_addr),
      .wdata(table_count.cells)
  );

  // Later stages, frozen together during a read yield
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 2; k <= STAGES; k++) stage[k].valid <= 1'b0;
    end else if (advance) begin
      stage[2] <= next_1;
      stage[2].valid <= commit;
      for (int k = 3; k <= STAGES; k++) begin
        stage[k] <= stage[k-1];
        stage[k].flush_head <= snoop_flush(stage[k-1].queue_id, stage[k-1].flush_head);
      end
    end else begin
      for (int k = 2; k <= STAGES; k++) begin
        stage[k].flush_head <= snoop_flush(stage[k].queue_id, stage[k].flush_head);
      end
    end
  end

  // Carry head updates of older commands into a flush on its way down
  function automatic afa_ibuf_head_t [LANES-1:0] snoop_flush(
      input logic [QADDR_W-1:0] queue_id, input afa_ibuf_head_t [LANES-1:0] current);
    afa_ibuf_head_t [LANES-1:0] heads;
    heads = current;
    if (head_write.valid && !head_write.flush && QADDR_W'(head_write.queue_id) == queue_id) begin
      heads[head_write.lane] = head_write.head;
    end
    return heads;
  endfunction

  // Read the data row of a sent cell
  assign read_active = stage[2].valid && stage[2].op == DEQ_SEND && stage[2].release_cell;
  assign read_bank = stage[2].target[0];
  assign data_read = read_active && advance;
  assign data_row = stage[2].target[BUF_AW-1:1];

  // Report a walked multicast cell
  assign deq.walked = stage[2].valid && stage[2].walk && stage[2].active && advance;
  assign deq.walked_buffer = stage[2].head.buffer;
  assign deq.walked_eop = stage[2].head.eop;

  // Read the next pointer and the packet stored at this cell, and free the buffer
  assign link_read = stage[3].valid && stage[3].active && stage[3].successor && advance;
  assign link_addr = stage[3].head.buffer[BUF_AW-1:0];
  assign packet_read = stage[3].valid && stage[3].active && stage[3].announce && advance;
  assign packet_addr = stage[3].head.buffer[BUF_AW-1:0];
  assign free_push = stage[3].valid && stage[3].release_cell && advance;
  assign free_buffer = stage[3].target[BUF_AW-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      cell_4 <= data_cell;
      meta_4 <= data_meta;
      meta_4.poison <= data_meta.poison || data_uncorrectable;
      lost_4 <= data_uncorrectable;
      successor_5 <= link_entry;
    end
  end

  // Send a cell with an uncorrectable word as zeros with their CRC-32. The CRC-32 taken at
  // ingress would fail over the uncorrected bytes, and the far end would then drop the cell as
  // damaged and lose the packet to a gap timeout instead of discarding it by its poison.
  always_comb begin
    icell.data = lost_4 ? '0 : cell_4;
    icell.meta = meta_4;
    if (lost_4) icell.meta.crc32 = ZERO_CRC[payload_words(meta_4.length)];
  end

  // Send the cell
  assign icell.valid = stage[4].valid && stage[4].op == DEQ_SEND && stage[4].release_cell
      && advance;
  assign icell.link = stage[4].link;

  assign announce_valid = stage[4].valid && stage[4].announce && stage[4].active && advance;
  assign announce_mcast = stage[4].mcast;
  assign announce_voq = stage[4].voq;
  assign announce_packet = packet_entry;
  assign announce_number = PKT_COUNT_W'(stage[4].ann_number);

  // Report a flush in step with the enqueue event of a cell that stayed queued
  always_ff @(posedge clk) begin
    if (!rst_n) deq.flushed <= 1'b0;
    else deq.flushed <= flush_now;
  end

  // Write the lane head, or clear every lane of a flushed queue
  always_comb begin
    head_write.valid = stage[5].valid && (stage[5].active || stage[5].op == DEQ_FLUSH);
    head_write.flush = stage[5].op == DEQ_FLUSH;
    head_write.queue_id = QUEUE_W'(stage[5].queue_id);
    head_write.lane = stage[5].lane;
    head_write.head = '{valid: stage[5].successor, entry: successor_5};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) head_write_last.valid <= 1'b0;
    else if (advance) head_write_last <= head_write;
    else head_write_last.valid <= 1'b0;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    afa_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH($bits(afa_ibuf_head_t)),
        .COLLISION("DISCARD")
    ) u_head (
        .clk(clk),
        .read(accept),
        .raddr(accept_queue),
        .rdata(head_rdata[l]),
        .write(init_active || (head_write.valid && advance
                               && (head_write.flush || head_write.lane == LANE_W'(l)))),
        .waddr(init_active ? init_queue : stage[5].queue_id),
        .wdata(init_active || head_write.flush ? '0 : head_write.head)
    );
  end

  // Hand the lanes of a flushed queue to the free path
  assign flush_push = stage[5].valid && stage[5].op == DEQ_FLUSH && advance;
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      flush_entry.head[l] = stage[5].flush_head[l].valid ? stage[5].flush_head[l].entry
                                                         : stage[5].flush_first[l];
      flush_entry.cells[l] = stage[5].flush_cells[l];
    end
  end

endmodule
