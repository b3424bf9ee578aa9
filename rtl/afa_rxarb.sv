// Receive arbiter

module afa_rxarb
  import afa_pkg::*;
#(
    parameter afa_size_t   SZ           = SIZE_FULL,
    parameter int unsigned CTRL_LANES   = 2,
    parameter int unsigned STATUS_DEPTH = 32,
    parameter int unsigned CREDIT_DEPTH = 16,
    parameter int unsigned REACH_DEPTH  = 16
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the run state and the adapter identity are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_lrx_if.arbiter lrx[SZ.links],
    afa_rxcell_if.sink loopback,
    afa_rxcell_if.source rx_data,
    afa_ctl_if.source status_rx,
    afa_ctl_if.source credit_rx,
    afa_ctl_if.source reach_rx,
    afa_peer_if.observer peer,
    input logic reorder_hold,
    input logic [SZ.links-1:0][REG_DATA_W-1:0] link_rx_cells,
    input logic [SZ.links-1:0][REG_DATA_W-1:0] link_tx_cells,
    input logic [SZ.links-1:0][REG_DATA_W-1:0] link_crc_errors,
    input logic [SZ.links-1:0][REG_DATA_W-1:0] link_down_count,
    input logic [SZ.links-1:0] link_events,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  // Requesters are the links present plus the loopback lane
  localparam int unsigned LINKS = SZ.links;
  localparam int unsigned SOURCES = LINKS + 1;
  localparam int unsigned LOOP_INDEX = LINKS;
  localparam int unsigned ADAPTERS = SZ.adapters;
  localparam int unsigned ADAPTER_INDEX_W = $clog2(ADAPTERS);
  localparam int unsigned DATA_W = WORD_W + CELL_W;
  localparam int unsigned CTRL_W = LINK_W + WORD_W + CTRL_PAYLOAD_W;
  localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_DEPTH + 1);
  localparam int unsigned CREDIT_LEVEL_W = $clog2(CREDIT_DEPTH + 1);
  localparam int unsigned REACH_LEVEL_W = $clog2(REACH_DEPTH + 1);

  localparam logic [REG_ADDR_W-1:0] ADDR_LINK_UP = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_DROPS = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] ADDR_CREDIT_DROPS = 16'h0011;
  localparam logic [REG_ADDR_W-1:0] ADDR_REACH_DROPS = 16'h0012;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS_PEAK = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] ADDR_CREDIT_PEAK = 16'h0015;
  localparam logic [REG_ADDR_W-1:0] ADDR_REACH_PEAK = 16'h0016;
  localparam logic [REG_ADDR_W-1:0] ADDR_COUNTERS = 16'h1000;

  // Lowest request above the last grant, else the lowest request
  function automatic logic [SOURCES-1:0] round_robin(input logic [SOURCES-1:0] request,
                                                     input logic [SOURCES-1:0] last);
    logic [SOURCES-1:0] above;
    logic [SOURCES-1:0] masked;
    above  = ~((last << 1) - 1'b1);
    masked = request & above;
    if (masked != '0) return masked & (~masked + 1'b1);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic is_ctrl_type(input afa_cell_type_e cell_type);
    return cell_type inside {CELL_STATUS, CELL_CREDIT, CELL_REACH};
  endfunction

  // Data side
  afa_header_t [       SOURCES-1:0]                     source_header;
  logic        [       SOURCES-1:0][        CELL_W-1:0] source_payload;
  logic        [       SOURCES-1:0]                     source_valid;
  logic        [       SOURCES-1:0]                     source_ready;
  logic        [       SOURCES-1:0]                     is_data;
  logic        [       SOURCES-1:0]                     discard;
  logic        [       SOURCES-1:0]                     data_request;
  logic        [       SOURCES-1:0]                     data_grant;
  logic        [       SOURCES-1:0]                     data_stay;
  logic        [       SOURCES-1:0]                     data_blocked;
  logic        [       SOURCES-1:0][       SOURCES-1:0] data_before;
  logic                                                 data_in_ready;
  afa_header_t                                          data_header;
  logic        [        CELL_W-1:0]                     data_payload;

  // Control side
  afa_header_t [       SOURCES-1:0]                     ctrl_source_header;
  logic        [       SOURCES-1:0][CTRL_PAYLOAD_W-1:0] ctrl_source_payload;
  logic        [       SOURCES-1:0]                     ctrl_source_valid;
  logic        [       SOURCES-1:0]                     ctrl_source_ready;
  logic        [       SOURCES-1:0][        LINK_W-1:0] source_link;
  logic        [       SOURCES-1:0]                     is_status;
  logic        [       SOURCES-1:0]                     is_credit;
  logic        [       SOURCES-1:0]                     is_reach;
  logic        [       SOURCES-1:0]                     foreign_credit;
  logic        [       SOURCES-1:0]                     ctrl_discard;

  // Control lanes, each taking one cell a cycle from its own links
  logic        [    CTRL_LANES-1:0][       SOURCES-1:0] lane_request;
  logic        [    CTRL_LANES-1:0][       SOURCES-1:0] lane_grant;
  logic        [    CTRL_LANES-1:0][       SOURCES-1:0] lane_last;
  logic        [    CTRL_LANES-1:0]                     lane_status;
  logic        [    CTRL_LANES-1:0]                     lane_credit;
  logic        [    CTRL_LANES-1:0]                     lane_reach;
  logic        [    CTRL_LANES-1:0][        CTRL_W-1:0] lane_entry;
  afa_header_t [    CTRL_LANES-1:0]                     lane_header;
  logic        [    CTRL_LANES-1:0]                     status_dropped;
  logic        [    CTRL_LANES-1:0]                     credit_dropped;
  logic        [    CTRL_LANES-1:0]                     reach_dropped;
  logic        [STATUS_LEVEL_W-1:0]                     status_level;
  logic        [CREDIT_LEVEL_W-1:0]                     credit_level;
  logic        [ REACH_LEVEL_W-1:0]                     reach_level;

  // Gather the links and the loopback lane
  logic                                                 loop_is_ctrl;
  logic        [         LINKS-1:0]                     link_valid;
  afa_header_t [         LINKS-1:0]                     link_header;
  logic        [         LINKS-1:0][        CELL_W-1:0] link_payload;
  logic        [         LINKS-1:0]                     link_ctrl_valid;
  afa_header_t [         LINKS-1:0]                     link_ctrl_header;
  logic        [         LINKS-1:0][CTRL_PAYLOAD_W-1:0] link_ctrl_payload;

  assign loop_is_ctrl = is_ctrl_type(loopback.header.cell_type);

  for (genvar l = 0; l < LINKS; l++) begin : g_lane
    assign link_valid[l]        = lrx[l].valid;
    assign link_header[l]       = lrx[l].header;
    assign link_payload[l]      = lrx[l].payload;
    assign link_ctrl_valid[l]   = lrx[l].ctrl_valid;
    assign link_ctrl_header[l]  = lrx[l].ctrl_header;
    assign link_ctrl_payload[l] = lrx[l].ctrl_payload;
    assign lrx[l].ready         = source_ready[l];
    assign lrx[l].ctrl_ready    = ctrl_source_ready[l];
    assign lrx[l].hold          = reorder_hold;
  end

  always_comb begin
    for (int i = 0; i < LINKS; i++) begin
      source_valid[i]        = link_valid[i];
      source_header[i]       = link_header[i];
      source_payload[i]      = link_payload[i];
      ctrl_source_valid[i]   = link_ctrl_valid[i];
      ctrl_source_header[i]  = link_ctrl_header[i];
      ctrl_source_payload[i] = link_ctrl_payload[i];
      source_link[i]         = LINK_W'(i);
    end
    source_valid[LOOP_INDEX]        = loopback.valid && !loop_is_ctrl;
    source_header[LOOP_INDEX]       = loopback.header;
    source_payload[LOOP_INDEX]      = loopback.payload;
    ctrl_source_valid[LOOP_INDEX]   = loopback.valid && loop_is_ctrl;
    ctrl_source_header[LOOP_INDEX]  = loopback.header;
    ctrl_source_payload[LOOP_INDEX] = loopback.payload[CTRL_PAYLOAD_W-1:0];
    source_link[LOOP_INDEX]         = LOOPBACK_LINK;
  end

  assign loopback.ready = source_ready[LOOP_INDEX] || ctrl_source_ready[LOOP_INDEX];

  // Sort data cells, and discard what no unit takes
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      is_data[i] = source_valid[i] && (source_header[i].cell_type inside {CELL_UNICAST, CELL_MCAST});
      discard[i] = source_valid[i] && (!cfg.running || !is_data[i]);
      data_request[i] = is_data[i] && !discard[i];
    end
  end

  // Keep the arrival order of every pair of sources
  //
  // Take the oldest data cell rather than the next after a pointer. Cells arrive on successive
  // links in step with such a pointer, so a cell that came late on a link just passed waited for
  // a whole round. A source with no waiting cell ranks after every waiting one, and the lower of
  // two such sources ranks first, so cells presented together go lowest source first.
  for (genvar first = 0; first < SOURCES; first++) begin : g_order
    for (genvar second = first + 1; second < SOURCES; second++) begin : g_pair
      logic earlier;

      always_ff @(posedge clk) begin
        if (!rst_n) earlier <= 1'b1;
        else if (!(data_stay[first] && data_stay[second]))
          earlier <= data_stay[first] || !data_stay[second];
      end

      assign data_before[first][second] = earlier;
      assign data_before[second][first] = !earlier;
    end
    assign data_before[first][first] = 1'b0;
  end

  // Grant the oldest data cell, one a cycle
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      data_blocked[i] = 1'b0;
      for (int j = 0; j < SOURCES; j++) begin
        data_blocked[i] = data_blocked[i] || (data_request[j] && data_before[j][i]);
      end
    end
  end

  assign data_grant   = data_in_ready ? (data_request & ~data_blocked) : '0;
  assign data_stay    = data_request & ~data_grant;
  assign source_ready = data_grant | discard;

  always_comb begin
    data_header  = '0;
    data_payload = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (data_grant[i]) begin
        data_header  = data_header | source_header[i];
        data_payload = data_payload | source_payload[i];
      end
    end
  end

  afa_rxarb_skid #(
      .WIDTH(DATA_W)
  ) u_data_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_grant != '0),
      .in_ready (data_in_ready),
      .in_data  ({data_header, data_payload}),
      .out_valid(rx_data.valid),
      .out_ready(rx_data.ready),
      .out_data ({rx_data.header, rx_data.payload})
  );

  // Sort control cells by type
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      is_status[i] = ctrl_source_header[i].cell_type == CELL_STATUS;
      is_credit[i] = ctrl_source_header[i].cell_type == CELL_CREDIT;
      is_reach[i] = ctrl_source_header[i].cell_type == CELL_REACH;
      foreign_credit[i] = is_credit[i] && (ctrl_source_header[i].dest != DEST_W'(cfg.adapter_id));
      ctrl_discard[i] = !cfg.running || foreign_credit[i]
          || !(is_status[i] || is_credit[i] || is_reach[i]);
    end
  end

  // Give source i to lane i mod CTRL_LANES. Every control cell presented is taken within a
  // round of its lane, whether its queue has room or not, so no link waits on a consumer.
  always_comb begin
    ctrl_source_ready = '0;
    for (int lane = 0; lane < CTRL_LANES; lane++) begin
      lane_request[lane] = '0;
      for (int i = lane; i < SOURCES; i += CTRL_LANES) begin
        lane_request[lane][i] = ctrl_source_valid[i];
      end
      lane_grant[lane]  = round_robin(lane_request[lane], lane_last[lane]);
      ctrl_source_ready = ctrl_source_ready | lane_grant[lane];
    end
  end

  // Register each lane's cell with its destination queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_last   <= '0;
      lane_status <= '0;
      lane_credit <= '0;
      lane_reach  <= '0;
    end else begin
      for (int lane = 0; lane < CTRL_LANES; lane++) begin
        if (lane_grant[lane] != '0) lane_last[lane] <= lane_grant[lane];
        lane_status[lane] <= |(lane_grant[lane] & is_status & ~ctrl_discard);
        lane_credit[lane] <= |(lane_grant[lane] & is_credit & ~ctrl_discard);
        lane_reach[lane]  <= |(lane_grant[lane] & is_reach & ~ctrl_discard);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CTRL_LANES; lane++) begin
      for (int i = lane; i < SOURCES; i += CTRL_LANES) begin
        if (lane_grant[lane][i]) begin
          lane_entry[lane] <= {source_link[i], ctrl_source_header[i], ctrl_source_payload[i]};
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < CTRL_LANES; lane++) begin
      lane_header[lane] = afa_header_t'(lane_entry[lane][CTRL_PAYLOAD_W+:WORD_W]);
    end
  end

  // Control queues
  afa_rxarb_queue #(
      .DEPTH(STATUS_DEPTH),
      .WIDTH(CTRL_W),
      .LANES(CTRL_LANES)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_status),
      .in_data  (lane_entry),
      .out_valid(status_rx.valid),
      .out_ready(status_rx.ready),
      .out_data ({status_rx.link, status_rx.header, status_rx.payload}),
      .dropped  (status_dropped),
      .level    (status_level)
  );

  afa_rxarb_queue #(
      .DEPTH(CREDIT_DEPTH),
      .WIDTH(CTRL_W),
      .LANES(CTRL_LANES)
  ) u_credit_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_credit),
      .in_data  (lane_entry),
      .out_valid(credit_rx.valid),
      .out_ready(credit_rx.ready),
      .out_data ({credit_rx.link, credit_rx.header, credit_rx.payload}),
      .dropped  (credit_dropped),
      .level    (credit_level)
  );

  afa_rxarb_queue #(
      .DEPTH(REACH_DEPTH),
      .WIDTH(CTRL_W),
      .LANES(CTRL_LANES)
  ) u_reach_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_reach),
      .in_data  (lane_entry),
      .out_valid(reach_rx.valid),
      .out_ready(reach_rx.ready),
      .out_data ({reach_rx.link, reach_rx.header, reach_rx.payload}),
      .dropped  (reach_dropped),
      .level    (reach_level)
  );

  // Count drops at full queues and keep the highest levels
  logic [REG_DATA_W-1:0] status_drops;
  logic [REG_DATA_W-1:0] credit_drops;
  logic [REG_DATA_W-1:0] reach_drops;
  logic [STATUS_LEVEL_W-1:0] status_peak;
  logic [CREDIT_LEVEL_W-1:0] credit_peak;
  logic [REACH_LEVEL_W-1:0] reach_peak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_drops <= '0;
      credit_drops <= '0;
      reach_drops  <= '0;
      status_peak  <= '0;
      credit_peak  <= '0;
      reach_peak   <= '0;
    end else begin
      status_drops <= status_drops + REG_DATA_W'($countones(status_dropped));
      credit_drops <= credit_drops + REG_DATA_W'($countones(credit_dropped));
      reach_drops  <= reach_drops + REG_DATA_W'($countones(reach_dropped));
      if (status_level > status_peak) status_peak <= status_level;
      if (credit_level > credit_peak) credit_peak <= credit_level;
      if (reach_level > reach_peak) reach_peak <= reach_level;
    end
  end

  function automatic logic source_in_range(input logic [ADAPTER_W-1:0] source);
    return (ADAPTER_W + 1)'(source) < (ADAPTER_W + 1)'(ADAPTERS);
  endfunction

  // Report the source and epoch of cells from adapters when they change
  logic                                            data_seen;
  logic [      ADAPTER_W-1:0]                      data_source;
  logic                                            data_epoch;
  logic [     CTRL_LANES-1:0]                      lane_seen;
  logic [       ADAPTERS-1:0]                      known;
  logic [       ADAPTERS-1:0]                      known_epoch;
  logic                                            data_changed;
  logic [     CTRL_LANES-1:0]                      lane_changed;
  logic [ADAPTER_INDEX_W-1:0]                      data_index;
  logic [     CTRL_LANES-1:0][ADAPTER_INDEX_W-1:0] lane_index;
  logic                                            report_valid;
  logic [      ADAPTER_W-1:0]                      report_source;
  logic                                            report_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) data_seen <= 1'b0;
    else data_seen <= (data_grant != '0) && source_in_range(data_header.source);
    data_source <= data_header.source;
    data_epoch  <= data_header.epoch;
  end

  assign data_index   = data_source[ADAPTER_INDEX_W-1:0];
  assign data_changed = data_seen && (!known[data_index] || known_epoch[data_index] != data_epoch);

  always_comb begin
    for (int lane = 0; lane < CTRL_LANES; lane++) begin
      lane_seen[lane] = (lane_status[lane] || lane_credit[lane]) &&
          source_in_range(lane_header[lane].source);
      lane_index[lane] = lane_header[lane].source[ADAPTER_INDEX_W-1:0];
      lane_changed[lane] = lane_seen[lane] && (!known[lane_index[lane]]
          || known_epoch[lane_index[lane]] != lane_header[lane].epoch);
    end
  end

  // Take the data cell first, then the lowest lane
  always_comb begin
    report_valid  = data_changed;
    report_source = data_source;
    report_epoch  = data_epoch;
    for (int lane = CTRL_LANES - 1; lane >= 0; lane--) begin
      if (!data_changed && lane_changed[lane]) begin
        report_valid  = 1'b1;
        report_source = lane_header[lane].source;
        report_epoch  = lane_header[lane].epoch;
      end
    end
  end

  // A change not reported this cycle shows again on the source's next cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known            <= '0;
      known_epoch      <= '0;
      peer.seen_valid  <= 1'b0;
      peer.seen_source <= '0;
      peer.seen_epoch  <= 1'b0;
    end else begin
      peer.seen_valid <= report_valid;
      if (report_valid) begin
        known[report_source[ADAPTER_INDEX_W-1:0]]       <= 1'b1;
        known_epoch[report_source[ADAPTER_INDEX_W-1:0]] <= report_epoch;
        peer.seen_source                                <= report_source;
        peer.seen_epoch                                 <= report_epoch;
      end
    end
  end

  // Track link state from the change pulses
  logic [LINKS-1:0] link_up;

  always_ff @(posedge clk) begin
    if (!rst_n) link_up <= '0;
    else link_up <= link_up ^ link_events;
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events[0] <= |(link_events & link_up);
      events[1] <= |(link_events & ~link_up);
      events[2] <= |(foreign_credit & ctrl_source_valid & ctrl_source_ready);
      events[3] <= |((source_valid & source_ready) | (ctrl_source_valid & ctrl_source_ready))
          && !cfg.running;
    end
  end

  // Register window
  logic [4:0] counter_link;
  logic [1:0] counter_select;

  assign counter_link   = regs.addr[6:2];
  assign counter_select = regs.addr[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= regs.req && !regs.ack;
      regs.rdata <= '0;
      if (regs.req && !regs.write) begin
        case (regs.addr)
          ADDR_LINK_UP: regs.rdata <= REG_DATA_W'(link_up);
          ADDR_STATUS_DROPS: regs.rdata <= status_drops;
          ADDR_CREDIT_DROPS: regs.rdata <= credit_drops;
          ADDR_REACH_DROPS: regs.rdata <= reach_drops;
          ADDR_STATUS_PEAK: regs.rdata <= REG_DATA_W'(status_peak);
          ADDR_CREDIT_PEAK: regs.rdata <= REG_DATA_W'(credit_peak);
          ADDR_REACH_PEAK: regs.rdata <= REG_DATA_W'(reach_peak);
          default: ;
        endcase
        // Absent links have no counters and read 0
        if ((regs.addr >= ADDR_COUNTERS)
            && (regs.addr < ADDR_COUNTERS + REG_ADDR_W'(4 * LINKS))) begin
          case (counter_select)
            2'd0: regs.rdata <= link_rx_cells[counter_link];
            2'd1: regs.rdata <= link_tx_cells[counter_link];
            2'd2: regs.rdata <= link_crc_errors[counter_link];
            default: regs.rdata <= link_down_count[counter_link];
          endcase
        end
      end
    end
  end

endmodule
