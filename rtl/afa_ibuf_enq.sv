// Ingress buffer enqueue pipeline

module afa_ibuf_enq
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

    afa_enq_if.sink enq,

    // Table clear after reset
    input logic               init_active,
    input logic [QADDR_W-1:0] init_queue,

    // Free lists and bank steering
    input  logic [1:0]             free_avail,
    input  logic [1:0][ROW_AW-1:0] free_row,
    input  logic [1:0][  ROW_AW:0] free_count,
    output logic [1:0]             free_pop,
    input  logic                   read_active,
    input  logic                   read_bank,
    output logic                   yield,

    // Data row write
    output logic                        data_write,
    output logic                        data_bank,
    output logic           [ROW_AW-1:0] data_row,
    output logic           [CELL_W-1:0] data_cell,
    output afa_cell_meta_t              data_meta,

    // Next-pointer and packet table writes
    output logic                          link_write,
    output logic             [BUF_AW-1:0] link_addr,
    output afa_ibuf_link_t                link_entry,
    output logic                          packet_write,
    output logic             [BUF_AW-1:0] packet_addr,
    output afa_ibuf_packet_t              packet_entry,

    // Commits of both pipelines
    output afa_ibuf_enq_commit_t               enq_now,
    output afa_ibuf_enq_commit_t               enq_last,
    input  afa_ibuf_deq_commit_t               deq_last,
    input  logic                               flush_now,
    input  logic                 [QADDR_W-1:0] flush_queue,

    // Dequeue counts kept by the dequeue pipeline
    output logic                          deq_count_read,
    output logic            [QADDR_W-1:0] deq_count_addr,
    input  afa_ibuf_count_t               deq_count,

    // Enqueue counts and heads read by the dequeue pipeline
    input  logic                          view_read,
    input  logic            [QADDR_W-1:0] view_addr,
    output afa_ibuf_count_t               view_count,
    output afa_ibuf_link_t  [  LANES-1:0] view_head,

    // Admission depth
    input  logic [QADDR_W-1:0] adm_addr,
    output logic [TOTAL_W-1:0] adm_cells,

    // Enqueue events and direct head announcements
    output logic                               event_valid,
    output logic                               event_mcast,
    output logic             [      VOQ_W-1:0] event_voq,
    output logic                               event_sop,
    output logic                               event_eop,
    output logic             [            2:0] event_units,
    output logic             [PKT_UNITS_W-1:0] event_pkt_units,
    output logic             [    COUNT_W-1:0] event_enqueued,
    output logic                               event_ahead,
    output logic                               direct_valid,
    output logic                               direct_mcast,
    output logic             [      VOQ_W-1:0] direct_voq,
    output afa_ibuf_packet_t                   direct_packet,
    output logic             [PKT_COUNT_W-1:0] direct_number
);

  // Own-state bypass record
  typedef struct packed {
    logic                valid;
    logic [QADDR_W-1:0]  queue_id;
    afa_ibuf_enq_state_t state;
  } own_commit_t;

  localparam int unsigned AHEAD_W = $clog2(HEAD_LOOKAHEAD);

  logic                              accept;
  logic                [QADDR_W-1:0] accept_queue;

  logic                              valid_1;
  logic                [QADDR_W-1:0] queue_1;
  logic                [ CELL_W-1:0] cell_1;
  afa_cell_meta_t                    meta_1;

  afa_ibuf_enq_state_t               state_rdata;
  afa_ibuf_link_t      [  LANES-1:0] tail_rdata;
  own_commit_t                       own_last;
  afa_ibuf_enq_state_t               state;
  afa_ibuf_count_t                   dequeued;
  afa_ibuf_enq_state_t               next_state;
  logic                [TOTAL_W-1:0] ahead;
  logic                [ LANE_W-1:0] lane;
  logic                              flush_hit;
  logic                              to_empty;
  logic                              direct;
  logic                [TOTAL_W-1:0] complete_ahead;
  logic                [TOTAL_W-1:0] lookahead;
  logic                [AHEAD_W-1:0] end_slot;
  logic                [        2:0] cell_units;
  logic                              bank;
  logic                [ IBUF_W-1:0] buffer;
  afa_ibuf_link_t                    entry;

  logic                              table_write;
  logic                [QADDR_W-1:0] table_addr;
  afa_ibuf_enq_state_t               table_state;

  // Accept while buffers remain beyond the pipeline margin
  assign enq.ready = !init_active && (32'(free_count[0]) + 32'(free_count[1]) >= READY_MARGIN);
  assign accept = enq.valid && enq.ready;
  assign accept_queue = enq.meta.mcast
      ? QADDR_W'(SZ.voqs) + QADDR_W'(enq.meta.voq[CLASS_W-1:0])
      : QADDR_W'(enq.meta.voq);

  assign deq_count_read = accept;
  assign deq_count_addr = accept_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else valid_1 <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      queue_1 <= accept_queue;
      cell_1  <= enq.data;
      meta_1  <= enq.meta;
    end
  end

  // Merge the commit of the last cycle, which the table read missed
  always_comb begin
    state = state_rdata;
    if (own_last.valid && own_last.queue_id == queue_1) state = own_last.state;
    dequeued = deq_count;
    if (deq_last.valid && QADDR_W'(deq_last.queue_id) == queue_1) dequeued = deq_last.count;
  end

  // Place the cell in its lane
  always_comb begin
    lane = state.count.cells[LANE_W-1:0];
    ahead = state.count.cells - dequeued.cells;
    flush_hit = flush_now && flush_queue == queue_1;
    // A flush committing in this cycle takes only older cells, so this cell starts a fresh lane
    to_empty = ahead < TOTAL_W'(LANES) || flush_hit;
    cell_units = 3'((10'(meta_1.length) + 10'd63) >> 6);
  end

  // A packet within the lookahead of the head is known to the scheduler from its enqueue event,
  // and a multicast one is announced at once. A deeper packet is stored at the last buffer of the
  // packet one lookahead earlier, whose dequeue announces it.
  always_comb begin
    lookahead = meta_1.mcast ? TOTAL_W'(1) : TOTAL_W'(HEAD_LOOKAHEAD);
    end_slot = meta_1.mcast ? '0 : state.count.packets[AHEAD_W-1:0];
    complete_ahead = state.count.packets - dequeued.packets;
    direct = meta_1.eop && (complete_ahead < lookahead || flush_hit);
  end

  // Write to the bank not being read, or yield the read when that bank is empty
  always_comb begin
    yield = 1'b0;
    if (read_active) begin
      bank = !read_bank;
      if (!free_avail[bank]) begin
        bank  = read_bank;
        yield = valid_1;
      end
    end else begin
      bank = !free_avail[0] || (free_avail[1] && free_count[1] > free_count[0]);
    end
    free_pop = valid_1 ? (bank ? 2'b10 : 2'b01) : 2'b00;
    buffer = IBUF_W'({free_row[bank], bank});
    entry = '{eop: meta_1.eop, buffer: buffer};
  end

  assign data_write = valid_1;
  assign data_bank  = bank;
  assign data_row   = free_row[bank];
  assign data_cell  = cell_1;
  assign data_meta  = meta_1;

  // Advance the queue counts
  always_comb begin
    next_state = state;
    next_state.count.cells = state.count.cells + 1'b1;
    next_state.count.packets = state.count.packets + TOTAL_W'(meta_1.eop);
    next_state.enqueued = state.enqueued + COUNT_W'(cell_units);
    if (meta_1.eop) next_state.ends[end_slot] = buffer;
  end

  assign enq_now = '{
          valid: valid_1,
          queue_id: QUEUE_W'(queue_1),
          index: state.count.cells,
          packets: state.count.packets,
          lane: lane,
          to_empty: to_empty,
          entry: entry
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enq_last.valid <= 1'b0;
      own_last.valid <= 1'b0;
    end else begin
      enq_last <= enq_now;
      own_last <= '{valid: valid_1, queue_id: queue_1, state: next_state};
    end
  end

  // Clear the tables after reset
  always_comb begin
    table_write = init_active || valid_1;
    table_addr  = init_active ? init_queue : queue_1;
    table_state = init_active ? '0 : next_state;
  end

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(afa_ibuf_enq_state_t)),
      .COLLISION("DISCARD")
  ) u_state (
      .clk  (clk),
      .read (accept),
      .raddr(accept_queue),
      .rdata(state_rdata),
      .write(table_write),
      .waddr(table_addr),
      .wdata(table_state)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(afa_ibuf_count_t)),
      .COLLISION("DISCARD")
  ) u_view (
      .clk  (clk),
      .read (view_read),
      .raddr(view_addr),
      .rdata(view_count),
      .write(table_write),
      .waddr(table_addr),
      .wdata(table_state.count)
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
      .wdata(table_state.count.cells)
  );

  // Lane tails, and lane heads for cells that found their lane empty
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    afa_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(ENTRY_W),
        .COLLISION("DISCARD")
    ) u_tail (
        .clk  (clk),
        .read (accept),
        .raddr(accept_queue),
        .rdata(tail_rdata[l]),
        .write(valid_1 && lane == LANE_W'(l)),
        .waddr(queue_1),
        .wdata(entry)
    );

    afa_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(ENTRY_W),
        .COLLISION("DISCARD")
    ) u_head (
        .clk  (clk),
        .read (view_read),
        .raddr(view_addr),
        .rdata(view_head[l]),
        .write(valid_1 && to_empty && lane == LANE_W'(l)),
        .waddr(queue_1),
        .wdata(entry)
    );
  end

  // Link behind the lane tail and record a packet beyond the lookahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_write   <= 1'b0;
      packet_write <= 1'b0;
      event_valid  <= 1'b0;
      direct_valid <= 1'b0;
    end else begin
      link_write   <= valid_1 && !to_empty;
      packet_write <= valid_1 && meta_1.eop && !direct;
      event_valid  <= valid_1;
      direct_valid <= valid_1 && direct && meta_1.mcast;
    end
  end

  always_ff @(posedge clk) begin
    link_addr       <= tail_rdata[lane].buffer[BUF_AW-1:0];
    link_entry      <= entry;
    packet_addr     <= state.ends[end_slot][BUF_AW-1:0];
    packet_entry    <= '{pkt_units: meta_1.pkt_units, mc_group: meta_1.mc_group};
    event_mcast     <= meta_1.mcast;
    event_voq       <= meta_1.voq;
    event_sop       <= meta_1.sop;
    event_eop       <= meta_1.eop;
    event_pkt_units <= meta_1.pkt_units;
    event_units     <= cell_units;
    event_enqueued  <= next_state.enqueued;
    event_ahead     <= meta_1.eop && direct && !meta_1.mcast;
    direct_mcast    <= meta_1.mcast;
    direct_voq      <= meta_1.voq;
    direct_packet   <= '{pkt_units: meta_1.pkt_units, mc_group: meta_1.mc_group};
    direct_number   <= PKT_COUNT_W'(state.count.packets);
  end

endmodule
