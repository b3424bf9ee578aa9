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

  // Queue state in flops, the second packet kept beside the head
  logic [QUEUES-1:0] nonempty;
  logic [QUEUES-1:0] plural;
  logic [QUEUES-1:0][EBUF_W-1:0] head;
  logic [QUEUES-1:0][EBUF_W-1:0] second;
  logic [QUEUES-1:0][EBUF_W-1:0] before_tail;
  logic [QUEUES-1:0][EBUF_W-1:0] tail;
  logic [PORTS-1:0][EBUF_W:0] port_cells;

  // Enqueue
  logic [QUEUE_W-1:0] enqueue_queue;
  logic enqueue_same;
  logic skip_write;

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
      .raddr(head[pick_queue][ADDR_W-1:0]),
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
      .WIDTH(EBUF_W)
  ) u_link (
      .clk  (clk),
      .read (pick_valid && pick_more),
      .raddr(head[pick_queue][ADDR_W-1:0]),
      .rdata(fetch_second),
      .write(enqueue_valid && plural[enqueue_queue] && !skip_write),
      .waddr(before_tail[enqueue_queue][ADDR_W-1:0]),
      .wdata(enqueue.head)
  );

  // Size of the popped queue, its second packet may still be on its way from the link RAM
  assign pick_second = (fetch_valid && fetch_queue == pick_queue) ? fetch_second :
      second[pick_queue];
  assign pick_single = !plural[pick_queue];
  assign pick_double = plural[pick_queue] && pick_second == tail[pick_queue];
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
    if (pick_fire) pick_queue <= QUEUE_W'({pick_port, pick_class});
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

  // Update heads, second packets and tails
  always_ff @(posedge clk) begin
    fetch_queue <= pick_queue;
    if (fetch_valid && !(pick_valid && pick_queue == fetch_queue)) begin
      second[fetch_queue] <= fetch_second;
    end
    if (enqueue_valid) begin
      tail[enqueue_queue] <= enqueue.head;
      before_tail[enqueue_queue] <= tail[enqueue_queue];
      if (!nonempty[enqueue_queue]) head[enqueue_queue] <= enqueue.head;
      else if (!plural[enqueue_queue]) second[enqueue_queue] <= enqueue.head;
    end
    if (pick_valid) begin
      if (!pick_single) head[pick_queue] <= pick_second;
      if (pick_single && enqueue_same) head[pick_queue] <= enqueue.head;
      if (pick_double && enqueue_same) second[pick_queue] <= enqueue.head;
    end
  end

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
