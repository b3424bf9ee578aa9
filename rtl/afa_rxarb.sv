// Receive arbiter

module afa_rxarb
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the run state and the adapter identity are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_lrx_if.arbiter lrx,
    afa_rxcell_if.sink loopback,
    afa_rxcell_if.source rx_data,
    afa_ctl_if.source status_rx,
    afa_ctl_if.source credit_rx,
    afa_ctl_if.source reach_rx,
    afa_peer_if.observer peer,
    input logic reorder_hold,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_rx_cells,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_tx_cells,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_crc_errors,
    input logic [MAX_LINKS-1:0][REG_DATA_W-1:0] link_down_count,
    input logic [MAX_LINKS-1:0] link_events,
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

  localparam logic [REG_ADDR_W-1:0] ADDR_LINK_UP = 16'h0000;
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

  afa_header_t [SOURCES-1:0]             source_header;
  logic        [SOURCES-1:0][CELL_W-1:0] source_payload;
  logic        [SOURCES-1:0]             source_valid;
  logic        [SOURCES-1:0]             source_ready;
  logic        [SOURCES-1:0][LINK_W-1:0] source_link;

  logic        [SOURCES-1:0]             is_data;
  logic        [SOURCES-1:0]             is_status;
  logic        [SOURCES-1:0]             is_credit;
  logic        [SOURCES-1:0]             is_reach;
  logic        [SOURCES-1:0]             discard;
  logic        [SOURCES-1:0]             foreign_credit;
  logic        [SOURCES-1:0]             data_request;
  logic        [SOURCES-1:0]             ctrl_request;
  logic        [SOURCES-1:0]             data_grant;
  logic        [SOURCES-1:0]             ctrl_grant;
  logic        [SOURCES-1:0]             data_last;
  logic        [SOURCES-1:0]             ctrl_last;

  logic                                  data_in_ready;
  logic                                  status_in_ready;
  logic                                  credit_in_ready;
  logic                                  reach_in_ready;
  afa_header_t                           data_header;
  logic        [ CELL_W-1:0]             data_payload;
  afa_header_t                           ctrl_header;
  logic        [ CELL_W-1:0]             ctrl_payload;
  logic        [ LINK_W-1:0]             ctrl_link;
  logic        [ CTRL_W-1:0]             ctrl_entry;
  logic                                  ctrl_is_status;
  logic                                  ctrl_is_credit;
  logic                                  ctrl_is_reach;

  // Gather the links and the loopback lane
  always_comb begin
    for (int i = 0; i < LINKS; i++) begin
      source_valid[i]   = lrx.valid[i];
      source_header[i]  = lrx.header[i];
      source_payload[i] = lrx.payload[i];
      source_link[i]    = LINK_W'(i);
    end
    source_valid[LOOP_INDEX]   = loopback.valid;
    source_header[LOOP_INDEX]  = loopback.header;
    source_payload[LOOP_INDEX] = loopback.payload;
    source_link[LOOP_INDEX]    = LOOPBACK_LINK;
  end

  always_comb begin
    lrx.ready = '0;
    for (int i = 0; i < LINKS; i++) lrx.ready[i] = source_ready[i];
  end
  assign loopback.ready = source_ready[LOOP_INDEX];
  assign lrx.hold = reorder_hold;

  // Sort cells by type, and discard what no unit takes
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      is_data[i] = source_valid[i] && (source_header[i].cell_type inside {CELL_UNICAST, CELL_MCAST});
      is_status[i] = source_valid[i] && (source_header[i].cell_type == CELL_STATUS);
      is_credit[i] = source_valid[i] && (source_header[i].cell_type == CELL_CREDIT);
      is_reach[i] = source_valid[i] && (source_header[i].cell_type == CELL_REACH);
      foreign_credit[i] = is_credit[i] && (source_header[i].dest != DEST_W'(cfg.adapter_id));
      discard[i] = source_valid[i] && (!cfg.running || foreign_credit[i]
          || !(is_data[i] || is_status[i] || is_credit[i] || is_reach[i]));
      data_request[i] = is_data[i] && !discard[i];
      ctrl_request[i] = !discard[i] && ((is_status[i] && status_in_ready)
          || (is_credit[i] && credit_in_ready) || (is_reach[i] && reach_in_ready));
    end
  end

  // Grant one data cell and one control cell a cycle
  assign data_grant   = data_in_ready ? round_robin(data_request, data_last) : '0;
  assign ctrl_grant   = round_robin(ctrl_request, ctrl_last);
  assign source_ready = data_grant | ctrl_grant | discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_last <= '0;
      ctrl_last <= '0;
    end else begin
      if (data_grant != '0) data_last <= data_grant;
      if (ctrl_grant != '0) ctrl_last <= ctrl_grant;
    end
  end

  // Select the granted cells
  always_comb begin
    data_header  = '0;
    data_payload = '0;
    ctrl_header  = '0;
    ctrl_payload = '0;
    ctrl_link    = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (data_grant[i]) begin
        data_header  = data_header | source_header[i];
        data_payload = data_payload | source_payload[i];
      end
      if (ctrl_grant[i]) begin
        ctrl_header  = ctrl_header | source_header[i];
        ctrl_payload = ctrl_payload | source_payload[i];
        ctrl_link    = ctrl_link | source_link[i];
      end
    end
  end

  assign ctrl_is_status = |(ctrl_grant & is_status);
  assign ctrl_is_credit = |(ctrl_grant & is_credit);
  assign ctrl_is_reach = |(ctrl_grant & is_reach);
  assign ctrl_entry = {ctrl_link, ctrl_header, ctrl_payload[CTRL_PAYLOAD_W-1:0]};

  // Output stages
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

  afa_rxarb_skid #(
      .WIDTH(CTRL_W)
  ) u_status_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl_is_status),
      .in_ready (status_in_ready),
      .in_data  (ctrl_entry),
      .out_valid(status_rx.valid),
      .out_ready(status_rx.ready),
      .out_data ({status_rx.link, status_rx.header, status_rx.payload})
  );

  afa_rxarb_skid #(
      .WIDTH(CTRL_W)
  ) u_credit_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl_is_credit),
      .in_ready (credit_in_ready),
      .in_data  (ctrl_entry),
      .out_valid(credit_rx.valid),
      .out_ready(credit_rx.ready),
      .out_data ({credit_rx.link, credit_rx.header, credit_rx.payload})
  );

  afa_rxarb_skid #(
      .WIDTH(CTRL_W)
  ) u_reach_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctrl_is_reach),
      .in_ready (reach_in_ready),
      .in_data  (ctrl_entry),
      .out_valid(reach_rx.valid),
      .out_ready(reach_rx.ready),
      .out_data ({reach_rx.link, reach_rx.header, reach_rx.payload})
  );

  function automatic logic source_in_range(input logic [ADAPTER_W-1:0] source);
    return (ADAPTER_W + 1)'(source) < (ADAPTER_W + 1)'(ADAPTERS);
  endfunction

  // Report the source and epoch of cells from adapters when they change
  logic                       data_seen;
  logic [      ADAPTER_W-1:0] data_source;
  logic                       data_epoch;
  logic                       ctrl_seen;
  logic [      ADAPTER_W-1:0] ctrl_source;
  logic                       ctrl_epoch;
  logic [       ADAPTERS-1:0] known;
  logic [       ADAPTERS-1:0] known_epoch;
  logic                       data_changed;
  logic                       ctrl_changed;
  logic [ADAPTER_INDEX_W-1:0] data_index;
  logic [ADAPTER_INDEX_W-1:0] ctrl_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_seen <= 1'b0;
      ctrl_seen <= 1'b0;
    end else begin
      data_seen <= (data_grant != '0) && source_in_range(data_header.source);
      ctrl_seen <= (ctrl_is_status || ctrl_is_credit) && source_in_range(ctrl_header.source);
    end
    data_source <= data_header.source;
    data_epoch  <= data_header.epoch;
    ctrl_source <= ctrl_header.source;
    ctrl_epoch  <= ctrl_header.epoch;
  end

  assign data_index   = data_source[ADAPTER_INDEX_W-1:0];
  assign ctrl_index   = ctrl_source[ADAPTER_INDEX_W-1:0];
  assign data_changed = data_seen && (!known[data_index] || known_epoch[data_index] != data_epoch);
  assign ctrl_changed = ctrl_seen && (!known[ctrl_index] || known_epoch[ctrl_index] != ctrl_epoch);

  // A change not reported this cycle shows again on the source's next cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known            <= '0;
      known_epoch      <= '0;
      peer.seen_valid  <= 1'b0;
      peer.seen_source <= '0;
      peer.seen_epoch  <= 1'b0;
    end else begin
      peer.seen_valid <= data_changed || ctrl_changed;
      if (data_changed) begin
        known[data_index]       <= 1'b1;
        known_epoch[data_index] <= data_epoch;
        peer.seen_source        <= data_source;
        peer.seen_epoch         <= data_epoch;
      end else if (ctrl_changed) begin
        known[ctrl_index]       <= 1'b1;
        known_epoch[ctrl_index] <= ctrl_epoch;
        peer.seen_source        <= ctrl_source;
        peer.seen_epoch         <= ctrl_epoch;
      end
    end
  end

  // Track link state from the change pulses
  logic [MAX_LINKS-1:0] link_up;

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
      events[2] <= |(foreign_credit & source_ready);
      events[3] <= |(source_valid & source_ready) && !cfg.running;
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
        if (regs.addr == ADDR_LINK_UP) begin
          regs.rdata <= REG_DATA_W'(link_up);
        end else if ((regs.addr >= ADDR_COUNTERS)
            && (regs.addr < ADDR_COUNTERS + REG_ADDR_W'(4 * MAX_LINKS))) begin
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
