// Egress output queues and arbiter

module afa_ebuf_queue
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enqueue_valid,
    input  afa_ebuf_packet_t            enqueue,
    input  logic             [    31:0] class_weight,
    input  logic             [EBUF_W:0] port_threshold,
    input  logic                        pop_enable,
    output logic                        pick_fire,
    output logic                        popped_valid,
    output afa_ebuf_packet_t            popped,
    output logic             [    31:0] port_full
);

  localparam int unsigned PORTS = SZ.ports;
  localparam int unsigned CLASSES = SZ.classes;
  localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned CLASS_INDEX_W = $clog2(CLASSES);
  localparam int unsigned QUEUES = PORTS * CLASSES;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);
  localparam int unsigned ADDR_W = $clog2(SZ.ebufs);

  typedef struct packed {
    logic [EBUF_W-1:0] tail;
    logic [EBUF_W-1:0] before_tail;
  } tail_pair_t;

  // Queue flags in flops, the second packet kept beside the head
  logic [QUEUES-1:0] nonempty;
  logic [QUEUES-1:0] plural;
  logic [PORTS-1:0][EBUF_W:0] port_cells;

  // Which writer last wrote each queue's head and second packet
  logic [QUEUES-1:0] head_from_pop;
  logic [QUEUES-1:0] second_from_fetch;

  // Enqueue
  logic [QUEUE_W-1:0] enqueue_queue;
  logic enqueue_same;
  logic skip_write;

  // Late enqueue stage, which moves the tail into before_tail and writes the link
  logic late_valid;
  logic [QUEUE_W-1:0] late_queue;
  logic [EBUF_W-1:0] late_head;
  logic late_link;
  tail_pair_t late_rdata;
  tail_pair_t late_pair;
  tail_pair_t late_write_pair;
  logic pair_bypass_valid;
  logic [QUEUE_W-1:0] pair_bypass_queue;
  tail_pair_t pair_bypass;

  // Table writes
  logic head_enqueue_write;
  logic head_pop_write;
  logic second_enqueue_write;
  logic second_fetch_write;
  logic link_write;
  logic [ADDR_W-1:0] link_waddr;

  // Pop stage reads, with the writes made in the cycle of the read
  logic [QUEUE_W-1:0] pick_next;
  logic [EBUF_W-1:0] head_enqueue_rdata;
  logic [EBUF_W-1:0] head_pop_rdata;
  logic [EBUF_W-1:0] second_enqueue_rdata;
  logic [EBUF_W-1:0] second_fetch_rdata;
  logic [EBUF_W-1:0] tail_rdata;
  logic head_hit;
  logic [EBUF_W-1:0] head_hit_data;
  logic second_hit;
  logic [EBUF_W-1:0] second_hit_data;
  logic tail_hit;
  logic [EBUF_W-1:0] tail_hit_data;
  logic [EBUF_W-1:0] pick_head;
  logic [EBUF_W-1:0] pick_stored_second;
  logic [EBUF_W-1:0] pick_tail;

  // Arbiter
  logic [QUEUES-1:0] eligible;
  logic [PORTS-1:0] port_ready;
  logic [PORTS-1:0][CLASS_INDEX_W-1:0] port_class;
  logic [PORTS-1:0][CLASS_INDEX_W-1:0] current_class;
  logic [PORTS-1:0][3:0] remaining;
  logic [PORT_INDEX_W-1:0] last_port;
  logic [PORT_INDEX_W-1:0] pick_port;
  logic [CLASS_INDEX_W-1:0] pick_class;

  // Pop pipeline
  logic pick_valid;
  logic [QUEUE_W-1:0] pick_queue;
  logic next_valid;
  logic [PORT_INDEX_W-1:0] next_port;
  logic [EBUF_W-1:0] pick_second;
  logic pick_single;
  logic pick_double;
  logic pick_more;
  logic fetch_valid;
  logic [QUEUE_W-1:0] fetch_queue;
  logic [EBUF_W-1:0] fetch_second;
  afa_ebuf_packet_t descriptor;

  function automatic logic [3:0] weight_of(input logic [31:0] weights, input int unsigned c);
    logic [3:0] w;
    w = weights[4*c+:4];
    return (w == 4'd0) ? 4'd1 : w;
  endfunction

  assign enqueue_queue = QUEUE_W'({enqueue.port[PORT_INDEX_W-1:0], enqueue.tclass});

  // Descriptor and packet link RAMs, both indexed by a packet's first buffer
  afa_ram_1r1w #(
      .DEPTH(SZ.ebufs),
      .WIDTH($bits(afa_ebuf_packet_t))
  ) u_descriptor (
      .clk  (clk),
      .read (pick_valid),
      .raddr(pick_head[ADDR_W-1:0]),
      .rdata(descriptor),
      .write(enqueue_valid),
      .waddr(enqueue.head[ADDR_W-1:0]),
      .wdata(enqueue)
  );

  // Each packet links to the packet two places behind it. A pop reads the link of the head it
  // takes, which is the second packet one cycle later, so one queue can pop every cycle without
  // a path from the RAM output back to its read address.
  afa_ram_1r1w #(
      .DEPTH(SZ.ebufs),
      .WIDTH(EBUF_W),
      .COLLISION("WRITE_FIRST")
  ) u_link (
      .clk  (clk),
      .read (pick_valid && pick_more),
      .raddr(pick_head[ADDR_W-1:0]),
      .rdata(fetch_second),
      .write(link_write),
      .waddr(link_waddr),
      .wdata(late_head)
  );

  // Queue tables, read for the pop one cycle ahead at the queue the arbiter picks. The head and
  // the second packet each have two writers a cycle, so each writer keeps its own RAM and a flag
  // per queue names the newer copy.
  assign pick_next = QUEUE_W'({pick_port, pick_class});

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(EBUF_W),
      .COLLISION("DISCARD")
  ) u_head_enqueue (
      .clk  (clk),
      .read (pick_fire),
      .raddr(pick_next),
      .rdata(head_enqueue_rdata),
      .write(head_enqueue_write),
      .waddr(enqueue_queue),
      .wdata(enqueue.head)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(EBUF_W),
      .COLLISION("DISCARD")
  ) u_head_pop (
      .clk  (clk),
      .read (pick_fire),
      .raddr(pick_next),
      .rdata(head_pop_rdata),
      .write(head_pop_write),
      .waddr(pick_queue),
      .wdata(pick_second)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(EBUF_W),
      .COLLISION("DISCARD")
  ) u_second_enqueue (
      .clk  (clk),
      .read (pick_fire),
      .raddr(pick_next),
      .rdata(second_enqueue_rdata),
      .write(second_enqueue_write),
      .waddr(enqueue_queue),
      .wdata(enqueue.head)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(EBUF_W),
      .COLLISION("DISCARD")
  ) u_second_fetch (
      .clk  (clk),
      .read (pick_fire),
      .raddr(pick_next),
      .rdata(second_fetch_rdata),
      .write(second_fetch_write),
      .waddr(fetch_queue),
      .wdata(fetch_second)
  );

  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(EBUF_W),
      .COLLISION("DISCARD")
  ) u_tail (
      .clk  (clk),
      .read (pick_fire),
      .raddr(pick_next),
      .rdata(tail_rdata),
      .write(enqueue_valid),
      .waddr(enqueue_queue),
      .wdata(enqueue.head)
  );

  // Tail and before_tail for the enqueue, read at the enqueue and written one cycle later
  afa_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH($bits(tail_pair_t)),
      .COLLISION("DISCARD")
  ) u_tail_pair (
      .clk  (clk),
      .read (enqueue_valid),
      .raddr(enqueue_queue),
      .rdata(late_rdata),
      .write(late_valid),
      .waddr(late_queue),
      .wdata(late_write_pair)
  );

  // Catch the writes made in the cycle of the pop read
  always_ff @(posedge clk) begin
    if (pick_fire) begin
      head_hit <= (head_enqueue_write && enqueue_queue == pick_next)
          || (head_pop_write && pick_queue == pick_next);
      head_hit_data <= head_pop_write && pick_queue == pick_next ? pick_second : enqueue.head;
      second_hit <= (second_enqueue_write && enqueue_queue == pick_next)
          || (second_fetch_write && fetch_queue == pick_next);
      second_hit_data <= second_enqueue_write && enqueue_queue == pick_next ? enqueue.head :
          fetch_second;
      tail_hit <= enqueue_valid && enqueue_queue == pick_next;
      tail_hit_data <= enqueue.head;
    end
  end

  assign pick_head = head_hit ? head_hit_data :
      head_from_pop[pick_queue] ? head_pop_rdata : head_enqueue_rdata;
  assign pick_stored_second = second_hit ? second_hit_data :
      second_from_fetch[pick_queue] ? second_fetch_rdata : second_enqueue_rdata;
  assign pick_tail = tail_hit ? tail_hit_data : tail_rdata;

  // Size of the popped queue, its second packet may still be on its way from the link RAM
  assign pick_second = (fetch_valid && fetch_queue == pick_queue) ? fetch_second :
      pick_stored_second;
  assign pick_single = !plural[pick_queue];
  assign pick_double = plural[pick_queue] && pick_second == pick_tail;
  assign pick_more = plural[pick_queue] && !pick_double;
  assign enqueue_same = enqueue_valid && pick_valid && enqueue_queue == pick_queue;

  // Skip the link of a head that leaves in the same cycle, the enqueued packet becomes second
  assign skip_write = enqueue_same && pick_double;

  // A queue in the pop stage can be picked again only when it holds another packet
  always_comb begin
    eligible = nonempty;
    if (pick_valid) eligible[pick_queue] = plural[pick_queue];
  end

  // Pick a class per port by weight
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [CLASSES-1:0] classes;
    assign classes = eligible[p*CLASSES+:CLASSES];
    assign port_ready[p] = |classes;

    always_comb begin
      port_class[p] = current_class[p];
      if (!(classes[current_class[p]] && remaining[p] != '0)) begin
        for (int k = CLASSES; k >= 1; k--) begin
          if (classes[CLASS_INDEX_W'(32'(current_class[p])+k)]) begin
            port_class[p] = CLASS_INDEX_W'(32'(current_class[p]) + k);
          end
        end
      end
    end
  end

  // Pick a port round robin, the port count is a power of two
  always_comb begin
    pick_port = last_port;
    for (int k = PORTS; k >= 1; k--) begin
      if (port_ready[PORT_INDEX_W'(32'(last_port)+k)]) begin
        pick_port = PORT_INDEX_W'(32'(last_port) + k);
      end
    end
  end

  assign pick_class = port_class[pick_port];
  assign pick_fire  = pop_enable && (|port_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_port     <= '0;
      current_class <= '0;
      remaining     <= '0;
      pick_valid    <= 1'b0;
      next_valid    <= 1'b0;
    end else begin
      pick_valid <= pick_fire;
      next_valid <= pick_valid;
      if (pick_fire) begin
        last_port <= pick_port;
        if (pick_class == current_class[pick_port] && remaining[pick_port] != '0) begin
          remaining[pick_port] <= remaining[pick_port] - 1'b1;
        end else begin
          current_class[pick_port] <= pick_class;
          remaining[pick_port] <= weight_of(class_weight, 32'(pick_class)) - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) pick_queue <= pick_next;
    next_port <= pick_queue[QUEUE_W-1-:PORT_INDEX_W];
  end

  // Update queue flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty    <= '0;
      plural      <= '0;
      fetch_valid <= 1'b0;
    end else begin
      fetch_valid <= pick_valid && pick_more;
      if (enqueue_valid) begin
        nonempty[enqueue_queue] <= 1'b1;
        plural[enqueue_queue]   <= nonempty[enqueue_queue];
      end
      if (pick_valid) begin
        if (pick_single && !enqueue_same) nonempty[pick_queue] <= 1'b0;
        if (pick_single && enqueue_same) plural[pick_queue] <= 1'b0;
        if (pick_double && !enqueue_same) plural[pick_queue] <= 1'b0;
      end
    end
  end

  // Table writes of this cycle
  assign head_enqueue_write = enqueue_valid
      && (!nonempty[enqueue_queue] || (pick_single && enqueue_same));
  assign head_pop_write = pick_valid && !pick_single;
  assign second_enqueue_write = enqueue_valid
      && ((nonempty[enqueue_queue] && !plural[enqueue_queue]) || (pick_double && enqueue_same));
  assign second_fetch_write = fetch_valid && !(pick_valid && pick_queue == fetch_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_from_pop     <= '0;
      second_from_fetch <= '0;
    end else begin
      if (head_enqueue_write) head_from_pop[enqueue_queue] <= 1'b0;
      if (head_pop_write) head_from_pop[pick_queue] <= 1'b1;
      if (second_fetch_write) second_from_fetch[fetch_queue] <= 1'b1;
      if (second_enqueue_write) second_from_fetch[enqueue_queue] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    fetch_queue <= pick_queue;
  end

  // Move the tail into before_tail, the pair written in the last cycle is not yet in the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid        <= 1'b0;
      pair_bypass_valid <= 1'b0;
    end else begin
      late_valid        <= enqueue_valid;
      pair_bypass_valid <= late_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_valid) begin
      late_queue <= enqueue_queue;
      late_head  <= enqueue.head;
      late_link  <= plural[enqueue_queue] && !skip_write;
    end
    pair_bypass_queue <= late_queue;
    pair_bypass <= late_write_pair;
  end

  assign late_pair = (pair_bypass_valid && pair_bypass_queue == late_queue) ? pair_bypass :
      late_rdata;
  assign late_write_pair = '{tail: late_head, before_tail: late_pair.tail};
  assign link_write = late_valid && late_link;
  assign link_waddr = late_pair.before_tail[ADDR_W-1:0];

  assign popped_valid = next_valid;
  assign popped = descriptor;

  // Count queued cells per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_cells <= '0;
      port_full  <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        port_cells[p] <= port_cells[p]
            + ((enqueue_valid && enqueue_queue[QUEUE_W-1-:PORT_INDEX_W] == PORT_INDEX_W'(p))
               ? (EBUF_W + 1)'(enqueue.cells) : '0)
            - ((next_valid && next_port == PORT_INDEX_W'(p))
               ? (EBUF_W + 1)'(descriptor.cells) : '0);
        port_full[p] <= port_cells[p] > port_threshold;
      end
    end
  end

endmodule
