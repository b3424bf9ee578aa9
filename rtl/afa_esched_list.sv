// Backlogged flow lists and grant pick

module afa_esched_list
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned PORT_INDEX_W = (SZ.ports > 1) ? $clog2(SZ.ports) : 1,
    localparam int unsigned LIST_W = $clog2(SZ.ports * SZ.classes)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [       BANKS-1:0]             lane_push,
    input  logic [       BANKS-1:0][FLOW_W-1:0] lane_flow,
    input  logic [       BANKS-1:0][LIST_W-1:0] lane_list,
    output logic                                lane_room,
    input  logic                                reappend,
    input  logic [      FLOW_W-1:0]             reappend_flow,
    input  logic [      LIST_W-1:0]             reappend_list,
    input  logic [    SZ.ports-1:0]             credit,
    input  logic [            31:0]             class_weight,
    input  logic                                fire_enable,
    output logic                                consume,
    output logic [PORT_INDEX_W-1:0]             consume_port,
    output logic                                pick_valid,
    output logic [      FLOW_W-1:0]             pick_flow,
    output logic [      LIST_W-1:0]             pick_list
);

  localparam int unsigned PORTS = SZ.ports;
  localparam int unsigned CLASSES = SZ.classes;
  localparam int unsigned LISTS = PORTS * CLASSES;
  localparam int unsigned CLASS_INDEX_W = $clog2(CLASSES);
  localparam int unsigned LANE_DEPTH = 8;
  localparam int unsigned ADDR_W = $clog2(SZ.flows);

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [LIST_W-1:0] list;
  } lane_entry_t;

  // Lane FIFOs for flows that became backlogged
  logic [BANKS-1:0] lane_valid;
  logic [BANKS-1:0] lane_pop;
  lane_entry_t [BANKS-1:0] lane_head;
  logic [BANKS-1:0][$clog2(LANE_DEPTH+1)-1:0] lane_count;
  logic [BANKS-1:0] lane_busy;
  logic [$clog2(BANKS)-1:0] lane_turn;
  logic [$clog2(BANKS)-1:0] lane_pick;
  logic lane_found;

  // Lists, with the flags in flops and the heads and tails in RAM
  logic [LISTS-1:0] nonempty;
  logic [LISTS-1:0] head_from_update;
  logic append;
  logic [FLOW_W-1:0] append_flow;
  logic [LIST_W-1:0] append_list;
  logic append_link;
  logic head_append_write;
  logic head_update_write;
  logic pop_last;
  logic [FLOW_W-1:0] following;
  logic update_valid;
  logic update_last;
  logic [LIST_W-1:0] update_list;

  // Table reads for a pick
  logic [LIST_W-1:0] fire_list;
  logic [FLOW_W-1:0] head_append_rdata;
  logic [FLOW_W-1:0] head_update_rdata;
  logic [FLOW_W-1:0] pick_tail;

  // Link write, one cycle after its append
  logic tail_append_read;
  logic [FLOW_W-1:0] tail_append_rdata;
  logic tail_late_valid;
  logic [LIST_W-1:0] tail_late_list;
  logic tail_late_hit;
  logic [FLOW_W-1:0] tail_late_flow;
  logic [FLOW_W-1:0] old_tail;
  logic link_valid;
  logic [FLOW_W-1:0] link_flow;

  // Pick
  logic [LISTS-1:0] eligible;
  logic [PORTS-1:0] port_ready;
  logic [PORTS-1:0] class_valid;
  logic [PORTS-1:0][CLASS_INDEX_W-1:0] class_pick;
  logic [PORT_INDEX_W-1:0] last_port;
  logic [PORT_INDEX_W-1:0] port_pick;
  logic fire;

  for (genvar b = 0; b < BANKS; b++) begin : g_lane
    afa_ebuf_fifo #(
        .DEPTH(LANE_DEPTH),
        .WIDTH($bits(lane_entry_t))
    ) u_lane (
        .clk  (clk),
        .rst_n(rst_n),
        .push (lane_push[b]),
        .wdata(lane_entry_t'({lane_flow[b], lane_list[b]})),
        .pop  (lane_pop[b]),
        .valid(lane_valid[b]),
        .rdata(lane_head[b]),
        .count(lane_count[b])
    );
    assign lane_busy[b] = lane_count[b] >= ($bits(lane_count[b]))'(LANE_DEPTH - 1);
  end

  // Room for one more status, whose pushes land one cycle after it is taken
  assign lane_room = !(|lane_busy);

  // Take one lane a cycle in turn, a flow back from a grant goes first
  always_comb begin
    lane_pick  = lane_turn;
    lane_found = 1'b0;
    for (int step = BANKS - 1; step >= 0; step--) begin
      if (lane_valid[3'(32'(lane_turn)+step)]) begin
        lane_pick  = 3'(32'(lane_turn) + step);
        lane_found = 1'b1;
      end
    end
  end

  assign append = reappend || lane_found;
  assign append_flow = reappend ? reappend_flow : lane_head[lane_pick].flow;
  assign append_list = reappend ? reappend_list : lane_head[lane_pick].list;

  always_comb begin
    lane_pop = '0;
    if (!reappend && lane_found) lane_pop[lane_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) lane_turn <= '0;
    else if (|lane_pop) lane_turn <= lane_pick + 1'b1;
  end

  // Read the head and tail tables in the fire cycle at the list the arbiter picks, so the pick
  // still shows its head one cycle later. A list is not eligible while its head is rewritten,
  // so no head write meets this read.
  assign fire_list = LIST_W'({port_pick, class_pick[port_pick]});

  // Each head writer keeps its own copy, and a flag per list names the newer one
  assign head_append_write = append && !append_link;
  assign head_update_write = update_valid && !update_last;

  afa_ram_1r1w #(
      .DEPTH(LISTS),
      .WIDTH(FLOW_W)
  ) u_head_append (
      .clk  (clk),
      .read (fire),
      .raddr(fire_list),
      .rdata(head_append_rdata),
      .write(head_append_write),
      .waddr(append_list),
      .wdata(append_flow)
  );

  afa_ram_1r1w #(
      .DEPTH(LISTS),
      .WIDTH(FLOW_W)
  ) u_head_update (
      .clk  (clk),
      .read (fire),
      .raddr(fire_list),
      .rdata(head_update_rdata),
      .write(head_update_write),
      .waddr(update_list),
      .wdata(following)
  );

  // Tails in two copies written together, one read by the pick and one by the append
  afa_ram_1r1w #(
      .DEPTH(LISTS),
      .WIDTH(FLOW_W),
      .COLLISION("WRITE_FIRST")
  ) u_tail_pick (
      .clk  (clk),
      .read (fire),
      .raddr(fire_list),
      .rdata(pick_tail),
      .write(append),
      .waddr(append_list),
      .wdata(append_flow)
  );

  // Write the append copy a cycle late, so its read never meets a write of the same row, where the
  // register file does not define the word read. An append behind the previous append to the same
  // list takes that flow from a register and skips the read.
  assign tail_append_read = append && !(tail_late_valid && tail_late_list == append_list);

  afa_ram_1r1w #(
      .DEPTH(LISTS),
      .WIDTH(FLOW_W)
  ) u_tail_append (
      .clk  (clk),
      .read (tail_append_read),
      .raddr(append_list),
      .rdata(tail_append_rdata),
      .write(tail_late_valid),
      .waddr(tail_late_list),
      .wdata(link_flow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) tail_late_valid <= 1'b0;
    else tail_late_valid <= append;
  end

  always_ff @(posedge clk) begin
    if (append) tail_late_list <= append_list;
    tail_late_hit  <= append && !tail_append_read;
    tail_late_flow <= link_flow;
  end

  assign old_tail = tail_late_hit ? tail_late_flow : tail_append_rdata;

  assign pick_flow = head_from_update[pick_list] ? head_update_rdata : head_append_rdata;
  assign pop_last = pick_valid && (pick_flow == pick_tail);
  assign append_link = nonempty[append_list] && !(pop_last && pick_list == append_list);

  // Link the old tail to the appended flow once the tail has been read
  always_ff @(posedge clk) begin
    if (!rst_n) link_valid <= 1'b0;
    else link_valid <= append && append_link;
  end

  always_ff @(posedge clk) begin
    if (append) link_flow <= append_flow;
  end

  // Link RAM, one read at a pick and one write a cycle after an append
  afa_ram_1r1w #(
      .DEPTH(SZ.flows),
      .WIDTH(FLOW_W),
      .COLLISION("WRITE_FIRST")
  ) u_next (
      .clk  (clk),
      .read (pick_valid),
      .raddr(pick_flow[ADDR_W-1:0]),
      .rdata(following),
      .write(link_valid),
      .waddr(old_tail[ADDR_W-1:0]),
      .wdata(link_flow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty         <= '0;
      head_from_update <= '0;
    end else begin
      if (pop_last) nonempty[pick_list] <= 1'b0;
      if (append) nonempty[append_list] <= 1'b1;
      if (head_append_write) head_from_update[append_list] <= 1'b0;
      if (head_update_write) head_from_update[update_list] <= 1'b1;
    end
  end

  // Exclude lists whose head is being replaced
  always_comb begin
    eligible = nonempty;
    if (pick_valid) eligible[pick_list] = 1'b0;
    if (update_valid) eligible[update_list] = 1'b0;
  end

  // Class by weight inside each port
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [CLASSES-1:0][3:0] weight;

    for (genvar c = 0; c < CLASSES; c++) begin : g_weight
      assign weight[c] = class_weight[4*c+:4];
    end

    afa_isched_wrr #(
        .N       (CLASSES),
        .WEIGHT_W(4)
    ) u_class (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (eligible[p*CLASSES+:CLASSES]),
        .weight     (weight),
        .advance    (fire && port_pick == PORT_INDEX_W'(p)),
        .grant_valid(class_valid[p]),
        .grant      (class_pick[p])
    );

    assign port_ready[p] = class_valid[p] && credit[p];
  end

  // Ports round robin, the port count is a power of two
  always_comb begin
    port_pick = last_port;
    for (int step = PORTS; step >= 1; step--) begin
      if (port_ready[PORT_INDEX_W'(32'(last_port)+step)]) begin
        port_pick = PORT_INDEX_W'(32'(last_port) + step);
      end
    end
  end

  assign fire = fire_enable && (|port_ready);
  assign consume = fire;
  assign consume_port = port_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_port    <= '0;
      pick_valid   <= 1'b0;
      update_valid <= 1'b0;
      update_last  <= 1'b0;
    end else begin
      if (fire) last_port <= port_pick;
      pick_valid   <= fire;
      update_valid <= pick_valid;
      update_last  <= pop_last;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) pick_list <= fire_list;
    update_list <= pick_list;
  end

endmodule
