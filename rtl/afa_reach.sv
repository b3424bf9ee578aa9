// Reachability table and peer epochs

module afa_reach
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the link, timer, mesh and identity fields are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_ctl_if.sink reach_rx,
    afa_ctl_if.source reach_tx,
    afa_ltx_if.monitor links[SZ.links],
    afa_peer_if.keeper peer,
    afa_reach_if.keeper reach,
    afa_route_if.keeper route[SZ.links],
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned ADAPTERS = 256;
  localparam int unsigned ROW_WORDS = ADAPTERS / REG_DATA_W;
  localparam int unsigned AGE_W = 20;
  localparam logic [REG_ADDR_W-1:0] ADDR_PEER_RESETS = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_ROW_BASE = 16'h1000;

  localparam int unsigned EVENT_PEER_RESET = 0;
  localparam int unsigned EVENT_ROW_TIMEOUT = 1;
  localparam int unsigned EVENT_ROW_LEARNED = 2;

  // Present adapters
  logic [ADAPTERS-1:0] adapter_present;

  always_comb begin
    for (int a = 0; a < ADAPTERS; a++) adapter_present[a] = (a < SZ.adapters);
  end

  // Decode the received row
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved payload bits are ignored
  afa_reach_payload_t rx_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ADAPTERS-1:0] rx_row;
  logic rx_take;

  assign reach_rx.ready = 1'b1;
  assign rx_payload = afa_reach_payload_t'(reach_rx.payload);
  assign rx_take = reach_rx.valid && (reach_rx.header.cell_type == CELL_REACH)
      && (reach_rx.link < LINK_W'(SZ.links));

  // An adapter names only itself, so its row is rebuilt from the sender field
  always_comb begin
    if (rx_payload.from_adapter) rx_row = ADAPTERS'(1) << rx_payload.sender;
    else rx_row = rx_payload.reach;
    rx_row &= adapter_present;
  end

  // Row registers, one per link
  logic [MAX_LINKS-1:0][ADAPTERS-1:0] row;
  logic [MAX_LINKS-1:0] row_timeout;
  logic [MAX_LINKS-1:0] row_learned;

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_row
    if (l < SZ.links) begin : g_present
      logic [AGE_W-1:0] age;
      logic refresh;

      assign refresh = rx_take && (reach_rx.link == LINK_W'(l));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          row[l] <= '0;
          age <= '0;
          row_timeout[l] <= 1'b0;
          row_learned[l] <= 1'b0;
        end else begin
          row_timeout[l] <= 1'b0;
          row_learned[l] <= 1'b0;
          if (refresh) begin
            row[l] <= rx_row;
            age <= '0;
            row_learned[l] <= (row[l] != rx_row);
          end else if (row[l] != '0) begin
            if (age >= cfg.reach_timeout_cycles) begin
              row[l] <= '0;
              age <= '0;
              row_timeout[l] <= 1'b1;
            end else begin
              age <= age + 1'b1;
            end
          end
        end
      end
    end else begin : g_absent
      assign row[l] = '0;
      assign row_timeout[l] = 1'b0;
      assign row_learned[l] = 1'b0;
    end
  end

  // Publish the rows of the present links
  for (genvar l = 0; l < SZ.links; l++) begin : g_route
    assign route[l].dests = row[l];
  end

  // Transpose into per-destination masks
  logic [MAX_LINKS-1:0]                links_up;
  logic [MAX_LINKS-1:0]                usable_links;
  logic [ ADAPTERS-1:0][MAX_LINKS-1:0] link_mask;

  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_up
    if (l < SZ.links) begin : g_present
      assign links_up[l] = links[l].up;
    end else begin : g_absent
      assign links_up[l] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) usable_links <= '0;
    else usable_links <= links_up & cfg.active_links;
  end

  for (genvar d = 0; d < ADAPTERS; d++) begin : g_column
    for (genvar l = 0; l < MAX_LINKS; l++) begin : g_link
      assign link_mask[d][l] = row[l][d];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach.reachable <= '0;
    end else begin
      for (int d = 0; d < ADAPTERS; d++) begin
        reach.reachable[d] <= |(link_mask[d] & usable_links);
      end
    end
  end

  // Observed source and epoch, already registered in afa_rxarb
  logic seen_valid;
  logic [ADAPTER_W-1:0] seen_source;
  logic seen_epoch;

  assign seen_valid  = peer.seen_valid;
  assign seen_source = peer.seen_source;
  assign seen_epoch  = peer.seen_epoch;

  // Per-peer epoch and generation
  logic [ADAPTERS-1:0] peer_known;
  logic peer_reset;

  assign peer_reset = seen_valid && peer_known[seen_source]
      && (peer.epoch[seen_source] != seen_epoch);

  // The first cell after this adapter's own reset only records the epoch, because nothing is
  // known about the sender yet and a bump would restart contexts that are still valid.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_known <= '0;
      peer.epoch <= '0;
      peer.generation <= '0;
    end else if (seen_valid) begin
      peer_known[seen_source] <= 1'b1;
      peer.epoch[seen_source] <= seen_epoch;
      if (peer_reset) peer.generation[seen_source] <= peer.generation[seen_source] + 1'b1;
    end
  end

  // Mesh beacon payload
  afa_reach_payload_t beacon_payload;

  always_comb begin
    beacon_payload = '0;
    beacon_payload.from_adapter = 1'b1;
    beacon_payload.sender = cfg.adapter_id;
    beacon_payload.reach = ADAPTERS'(1) << cfg.adapter_id;
  end

  // Beacon CRC-32, one payload word a cycle and refreshed every four cycles
  localparam int unsigned BEACON_WORDS = CTRL_PAYLOAD_W / WORD_W;

  logic [1:0] crc_word;
  logic [31:0] crc_running;
  logic [31:0] crc_next;
  logic [31:0] beacon_crc;
  logic [CTRL_PAYLOAD_W-1:0] beacon_bits;

  assign beacon_bits = beacon_payload;
  assign crc_next = crc32_update(
      (crc_word == 2'd0) ? 32'hFFFF_FFFF : crc_running, beacon_bits[crc_word*WORD_W+:WORD_W]
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_word <= '0;
      crc_running <= '0;
      beacon_crc <= '0;
    end else begin
      crc_word <= crc_word + 1'b1;
      crc_running <= crc_next;
      if (crc_word == 2'(BEACON_WORDS - 1)) beacon_crc <= ~crc_next;
    end
  end

  // Refresh period
  logic [15:0] refresh_count;
  logic refresh_due;
  logic [MAX_LINKS-1:0] beacon_pending;

  assign refresh_due = ({1'b0, refresh_count} + 17'd1) >= {1'b0, cfg.refresh_cycles};

  always_ff @(posedge clk) begin
    if (!rst_n) refresh_count <= '0;
    else if (refresh_due) refresh_count <= '0;
    else refresh_count <= refresh_count + 1'b1;
  end

  // Pick the lowest pending link
  logic [LINK_W-1:0] beacon_link;
  logic beacon_any;

  always_comb begin
    beacon_link = '0;
    beacon_any  = 1'b0;
    for (int l = MAX_LINKS - 1; l >= 0; l--) begin
      if (beacon_pending[l]) begin
        beacon_link = LINK_W'(l);
        beacon_any  = 1'b1;
      end
    end
  end

  // Beacon output register
  logic beacon_send;

  assign beacon_send = reach_tx.valid && reach_tx.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beacon_pending <= '0;
      reach_tx.valid <= 1'b0;
      reach_tx.link  <= '0;
    end else begin
      if (refresh_due && cfg.mesh_mode && cfg.running) begin
        beacon_pending <= usable_links;
      end else if ((!reach_tx.valid || beacon_send) && beacon_any) begin
        beacon_pending[beacon_link] <= 1'b0;
      end

      if (!reach_tx.valid || beacon_send) begin
        reach_tx.valid <= beacon_any && !refresh_due && cfg.mesh_mode;
        reach_tx.link  <= beacon_link;
      end
    end
  end

  always_comb begin
    reach_tx.header = '0;
    reach_tx.header.cell_type = CELL_REACH;
    reach_tx.header.source = cfg.adapter_id;
    reach_tx.header.epoch = cfg.session[0];
    reach_tx.header.sop = 1'b1;
    reach_tx.header.eop = 1'b1;
    reach_tx.header.length = LEN_W'(CTRL_PAYLOAD_W / 8);
    reach_tx.header.crc32 = beacon_crc;
    reach_tx.payload = beacon_payload;
  end

  // Counter
  logic [REG_DATA_W-1:0] peer_resets;

  always_ff @(posedge clk) begin
    if (!rst_n) peer_resets <= '0;
    else if (peer_reset) peer_resets <= peer_resets + 1'b1;
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= '0;
      events[EVENT_PEER_RESET] <= peer_reset;
      events[EVENT_ROW_TIMEOUT] <= |row_timeout;
      events[EVENT_ROW_LEARNED] <= |row_learned;
    end
  end

  // Register reads, answered one cycle after the request
  logic [7:0] row_offset;
  logic [LINK_W-1:0] read_link;
  logic [2:0] read_word;

  assign row_offset = 8'(regs.addr - ADDR_ROW_BASE);
  assign read_link  = row_offset[3+:LINK_W];
  assign read_word  = row_offset[2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= regs.req && !regs.ack;
      regs.rdata <= '0;
      if (regs.req && !regs.write) begin
        if (regs.addr == ADDR_PEER_RESETS) begin
          regs.rdata <= peer_resets;
        end else if ((regs.addr >= ADDR_ROW_BASE)
            && (regs.addr < ADDR_ROW_BASE + REG_ADDR_W'(ROW_WORDS * MAX_LINKS))) begin
          regs.rdata <= row[read_link][read_word*REG_DATA_W+:REG_DATA_W];
        end
      end
    end
  end

endmodule
