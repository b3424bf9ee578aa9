// Link choice and cell build

module afa_spray
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the identity, mesh, link map and session fields are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_pick_if.spray pick,
    afa_icell_if.sink icell,
    afa_ctl_if.sink status_tx,
    afa_ctl_if.sink credit_tx,
    afa_ctl_if.sink reach_tx,
    afa_ltx_if.spray ltx[SZ.links],
    afa_txcell_if.source txcell,
    afa_route_if.user route[SZ.links],
    afa_rxcell_if.source loopback,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned LINKS = SZ.links;
  localparam int unsigned ADAPTERS = SZ.adapters;
  localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1);
  localparam int unsigned BUCKETS = 64;
  localparam logic [MAX_LINKS-1:0] PRESENT = MAX_LINKS'((64'(1) << LINKS) - 1);

  localparam logic [REG_ADDR_W-1:0] ADDR_DATA_CELLS = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL_CELLS = 16'h0001;
  localparam logic [REG_ADDR_W-1:0] ADDR_DROPPED = 16'h0002;
  localparam logic [REG_ADDR_W-1:0] ADDR_BUCKETS = 16'h1000;

  // Lowest set bit above the given index, else the lowest set bit
  function automatic logic [MAX_LINKS-1:0] rotate_pick(input logic [MAX_LINKS-1:0] request,
                                                       input logic [LINK_W-1:0] last);
    logic [MAX_LINKS-1:0] masked;
    for (int l = 0; l < MAX_LINKS; l++) masked[l] = request[l] && (LINK_W'(l) > last);
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [LINK_W-1:0] encode(input logic [MAX_LINKS-1:0] onehot);
    logic [LINK_W-1:0] index;
    index = '0;
    for (int l = 0; l < MAX_LINKS; l++) if (onehot[l]) index = index | LINK_W'(l);
    return index;
  endfunction

  logic [MAX_LINKS-1:0]               link_set;
  logic [MAX_LINKS-1:0][QUEUED_W-1:0] slot_count;
  logic [MAX_LINKS-1:0][QUEUED_W-1:0] slot_count_next;
  logic [MAX_LINKS-1:0]               slot_free;
  logic [MAX_LINKS-1:0]               slot_good_next;
  logic [MAX_LINKS-1:0]               reserve;
  logic [MAX_LINKS-1:0]               drop_link;
  logic [MAX_LINKS-1:0]               data_next;
  logic [ QUEUED_W-1:0]               loop_count;
  logic                               loop_reserve;
  logic                               loop_release;
  logic                               loop_good_next;
  logic                               loop_next;

  // Gather the transmit state of the present links, the absent links idle
  logic [MAX_LINKS-1:0]               link_up;
  logic [MAX_LINKS-1:0]               link_slot_release;
  logic [MAX_LINKS-1:0]               link_ctrl_ready;
  logic [MAX_LINKS-1:0]               link_data_valid;
  logic [MAX_LINKS-1:0]               link_ctrl_valid;

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_lane
    if (l < LINKS) begin : g_present
      assign link_up[l]           = ltx[l].up;
      assign link_slot_release[l] = ltx[l].slot_release;
      assign link_ctrl_ready[l]   = ltx[l].ctrl_ready;
      assign ltx[l].data_valid    = link_data_valid[l];
      assign ltx[l].ctrl_valid    = link_ctrl_valid[l];
    end else begin : g_absent
      assign link_up[l]           = 1'b0;
      assign link_slot_release[l] = 1'b0;
      assign link_ctrl_ready[l]   = 1'b0;
    end
  end

  assign link_set = link_up & cfg.active_links & PRESENT;

  // Gather the links that reach each destination, none beyond the present links
  logic [MAX_LINKS-1:0][        255:0] link_rows;
  logic [        255:0][MAX_LINKS-1:0] link_mask;

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_route
    if (l < LINKS) begin : g_present
      assign link_rows[l] = route[l].dests;
    end else begin : g_absent
      assign link_rows[l] = '0;
    end
  end

  for (genvar d = 0; d < 256; d++) begin : g_column
    for (genvar l = 0; l < MAX_LINKS; l++) begin : g_link
      assign link_mask[d][l] = link_rows[l][d];
    end
  end

  // Answer a pick with a link in the same cycle, the first pick after reset takes the lowest link
  logic [ ADAPTERS-1:0][LINK_W-1:0] last_link;
  logic [MAX_LINKS-1:0]             pick_mask;
  logic [MAX_LINKS-1:0]             pick_candidates;
  logic [MAX_LINKS-1:0]             pick_chosen;
  logic                             pick_self;
  logic                             pick_rotate;
  logic [ADAPTER_W-1:0]             pick_dest;

  assign pick_dest = pick.dest;
  assign pick_mask = link_mask[pick_dest];
  assign pick_self = cfg.mesh_mode && (pick_dest == cfg.adapter_id);
  assign pick_candidates = pick_mask & link_set & slot_free;
  assign pick_rotate = pick.valid && !pick.mcast && !pick_self && (pick_candidates != '0);

  // A pick without an eligible link lands on a link with a free slot and is dropped in the lane
  always_comb begin
    logic [MAX_LINKS-1:0] fallback;
    fallback = slot_free & PRESENT & ~link_set;
    if (fallback == '0) fallback = slot_free & PRESENT;
    if (pick_candidates != '0) begin
      pick_chosen = rotate_pick(pick_candidates, last_link[pick_dest[$clog2(ADAPTERS)-1:0]]);
    end else begin
      pick_chosen = fallback & (~fallback + 1'b1);
    end
  end

  always_comb begin
    if (pick.mcast) pick.link = pick.mc_link;
    else if (pick_self) pick.link = LOOPBACK_LINK;
    else pick.link = encode(pick_chosen);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_link <= '1;
    end else if (pick_rotate) begin
      last_link[pick_dest[$clog2(ADAPTERS)-1:0]] <= encode(pick_chosen);
    end
  end

  // Count reserved slots per link
  always_comb begin
    reserve = '0;
    if (pick.valid && (pick.link < LINK_W'(LINKS))) reserve[pick.link] = 1'b1;
  end
  assign loop_reserve = pick.valid && (pick.link == LOOPBACK_LINK);

  always_comb begin
    for (int l = 0; l < MAX_LINKS; l++) begin
      slot_free[l] = slot_count[l] < QUEUED_W'(TX_SLOTS);
      slot_count_next[l] = slot_count[l] + QUEUED_W'(reserve[l]) - QUEUED_W'(link_slot_release[l])
          - QUEUED_W'(drop_link[l]);
      slot_good_next[l] = PRESENT[l] && (slot_count_next[l] <= QUEUED_W'(TX_SLOTS - 2));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count <= '0;
      loop_count <= '0;
    end else begin
      slot_count <= slot_count_next;
      loop_count <= loop_count + QUEUED_W'(loop_reserve) - QUEUED_W'(loop_release);
    end
  end

  assign loop_good_next = cfg.mesh_mode && ((loop_count + QUEUED_W'(loop_reserve)
      - QUEUED_W'(loop_release)) <= QUEUED_W'(TX_SLOTS - 2));

  // Publish eligibility one cycle ahead, keeping a spare slot for the pick in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick.dest_ok <= '0;
      pick.link_ok <= '0;
    end else begin
      pick.link_ok <= slot_good_next & link_set;
      for (int d = 0; d < 256; d++) begin
        if (d < ADAPTERS) begin
          pick.dest_ok[d] <= |(link_mask[d] & link_set & slot_good_next)
              || (loop_good_next && (ADAPTER_W'(d) == cfg.adapter_id));
        end else begin
          pick.dest_ok[d] <= 1'b0;
        end
      end
    end
  end

  // Data lane
  logic                     data_sent;
  logic                     data_dropped;
  logic                     loop_data_valid;
  afa_header_t              loop_data_header;
  logic        [CELL_W-1:0] loop_data_payload;

  afa_spray_data #(
      .SZ(SZ)
  ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .adapter_id  (cfg.adapter_id),
      .epoch       (cfg.session[0]),
      .cell_valid  (icell.valid),
      .cell_data   (icell.data),
      .cell_meta   (icell.meta),
      .cell_link   (icell.link),
      .link_up     (link_up),
      .data_valid  (link_data_valid),
      .data_header (txcell.data_header),
      .data_payload(txcell.data_payload),
      .data_next   (data_next),
      .loop_next   (loop_next),
      .loop_valid  (loop_data_valid),
      .loop_header (loop_data_header),
      .loop_payload(loop_data_payload),
      .cell_sent   (data_sent),
      .cell_dropped(data_dropped),
      .drop_link   (drop_link)
  );

  // Control lane
  logic                             ctrl_sent;
  logic                             ctrl_dropped;
  logic                             loop_ctrl_ready;
  logic                             loop_ctrl_valid;
  afa_header_t                      loop_ctrl_header;
  logic        [CTRL_PAYLOAD_W-1:0] loop_ctrl_payload;

  afa_spray_ctrl #(
      .SZ(SZ)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .mesh_mode        (cfg.mesh_mode),
      .adapter_id       (cfg.adapter_id),
      .status_valid     (status_tx.valid),
      .status_ready     (status_tx.ready),
      .status_header    (status_tx.header),
      .status_payload   (status_tx.payload),
      .credit_valid     (credit_tx.valid),
      .credit_ready     (credit_tx.ready),
      .credit_header    (credit_tx.header),
      .credit_payload   (credit_tx.payload),
      .reach_valid      (reach_tx.valid),
      .reach_ready      (reach_tx.ready),
      .reach_header     (reach_tx.header),
      .reach_payload    (reach_tx.payload),
      .reach_link       (reach_tx.link),
      .link_mask        (link_mask),
      .link_set         (link_set),
      .link_up          (link_up),
      .link_ctrl_ready  (link_ctrl_ready),
      .slot_count       (slot_count),
      .data_next        (data_next),
      .loop_next        (loop_next),
      .loop_ctrl_ready  (loop_ctrl_ready),
      .ctrl_valid       (link_ctrl_valid),
      .ctrl_header      (txcell.ctrl_header),
      .ctrl_payload     (txcell.ctrl_payload),
      .loop_ctrl_valid  (loop_ctrl_valid),
      .loop_ctrl_header (loop_ctrl_header),
      .loop_ctrl_payload(loop_ctrl_payload),
      .cell_sent        (ctrl_sent),
      .cell_dropped     (ctrl_dropped)
  );

  // Loopback lane
  afa_spray_loop u_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .data_valid  (loop_data_valid),
      .data_header (loop_data_header),
      .data_payload(loop_data_payload),
      .ctrl_valid  (loop_ctrl_valid),
      .ctrl_header (loop_ctrl_header),
      .ctrl_payload(loop_ctrl_payload),
      .ctrl_ready  (loop_ctrl_ready),
      .slot_release(loop_release),
      .out_valid   (loopback.valid),
      .out_ready   (loopback.ready),
      .out_header  (loopback.header),
      .out_payload (loopback.payload)
  );

  // Pin multicast buckets, moving every bucket whose link is outside the set
  logic [        BUCKETS-1:0][LINK_W-1:0] bucket_link;
  logic [        BUCKETS-1:0]             move_candidates;
  logic [        BUCKETS-1:0]             move_bucket;
  logic [      MAX_LINKS-1:0]             move_link;
  logic [         LINK_W-1:0]             move_last;
  logic                                   move;
  logic                                   bucket_write;
  logic [$clog2(BUCKETS)-1:0]             bucket_index;

  assign bucket_index = regs.addr[$clog2(BUCKETS)-1:0];
  assign bucket_write = regs.req && !regs.ack && regs.write
      && (regs.addr >= ADDR_BUCKETS) && (regs.addr < ADDR_BUCKETS + REG_ADDR_W'(BUCKETS));

  function automatic logic in_set(input logic [MAX_LINKS-1:0] links, input logic [LINK_W-1:0] link);
    return (link < LINK_W'(MAX_LINKS)) && links[link];
  endfunction

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      move_candidates[b] = !in_set(link_set, bucket_link[b]);
    end
  end

  assign move = !bucket_write && (move_candidates != '0) && (link_set != '0);
  assign move_bucket = move_candidates & (~move_candidates + 1'b1);
  assign move_link = rotate_pick(link_set, move_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BUCKETS; b++) bucket_link[b] <= LINK_W'(b % LINKS);
      move_last <= '0;
    end else begin
      if (bucket_write) begin
        bucket_link[bucket_index] <= regs.wdata[LINK_W-1:0];
      end else if (move) begin
        for (int b = 0; b < BUCKETS; b++) begin
          if (move_bucket[b]) bucket_link[b] <= encode(move_link);
        end
        move_last <= encode(move_link);
      end
    end
  end

  assign pick.mc_bucket_link = bucket_link;

  // Count cells and drops
  logic [REG_DATA_W-1:0] data_cells;
  logic [REG_DATA_W-1:0] ctrl_cells;
  logic [REG_DATA_W-1:0] dropped;
  logic [      LINK_W:0] drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained    <= '0;
      data_cells <= '0;
      ctrl_cells <= '0;
      dropped    <= '0;
    end else begin
      drained <= ($bits(
          drained
      ))'($countones(
          link_slot_release & ~link_up & PRESENT
      )) + ($bits(
          drained
      ))'(data_dropped);
      if (data_sent) data_cells <= data_cells + 1'b1;
      if (ctrl_sent) ctrl_cells <= ctrl_cells + 1'b1;
      dropped <= dropped + REG_DATA_W'(drained);
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events[0] <= drained != '0;
      events[1] <= move;
      events[2] <= ctrl_dropped;
      events[3] <= 1'b0;
    end
  end

  // Register window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= regs.req && !regs.ack;
      regs.rdata <= '0;
      if (regs.req && !regs.write) begin
        case (regs.addr)
          ADDR_DATA_CELLS: regs.rdata <= data_cells;
          ADDR_CTRL_CELLS: regs.rdata <= ctrl_cells;
          ADDR_DROPPED: regs.rdata <= dropped;
          default: begin
            if ((regs.addr >= ADDR_BUCKETS) && (regs.addr < ADDR_BUCKETS + REG_ADDR_W'(BUCKETS))) begin
              regs.rdata <= REG_DATA_W'(bucket_link[bucket_index]);
            end
          end
        endcase
      end
    end
  end

endmodule
