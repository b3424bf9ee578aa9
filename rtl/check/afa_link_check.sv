// Fabric link checker

module afa_link_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned ADDR_W = $clog2(SZ.rx_fifo_words)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pcs_ok,
    input logic                     up,
    input logic                     tx_ctrl,
    input logic                     cell_data_valid,
    input logic                     slot_release,
    input logic                     cell_ctrl_valid,
    input logic                     ctrl_ready,
    input logic                     rx_cell_valid,
    input logic                     rx_cell_ready,
    input afa_header_t              rx_cell_header,
    input logic        [CELL_W-1:0] rx_cell_payload,
    input logic                     rx_ctrl_valid,
    input logic                     rx_ctrl_ready,
    input afa_header_t              rx_ctrl_header,
    input logic                     ctrl_waiting,
    input logic        [  ADDR_W:0] occupancy,

    input logic local_xoff,
    input logic remote_xoff,

    input logic pcs_good,
    input logic words_lost,
    input logic error_burst,
    input logic clean,
    input logic counting
);

  localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1);

  logic [QUEUED_W-1:0] queued;

  // Track transmit slots from the hand-off and release pulses
  always_ff @(posedge clk) begin
    if (!rst_n) queued <= '0;
    else queued <= queued + QUEUED_W'(cell_data_valid) - QUEUED_W'(slot_release);
  end

  a_slot_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_data_valid |-> (queued < QUEUED_W'(TX_SLOTS)) || slot_release);

  a_slot_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) slot_release |-> (queued != '0));

  a_ctrl_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) cell_ctrl_valid |-> ctrl_ready);

  // Receive FIFO never passes its capacity
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy <= (ADDR_W + 1)'(SZ.rx_fifo_words));

  // A presented cell holds until taken
  afa_header_t              last_header;
  logic        [CELL_W-1:0] last_payload;

  always_ff @(posedge clk) begin
    last_header  <= rx_cell_header;
    last_payload <= rx_cell_payload;
  end

  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_cell_valid && !rx_cell_ready |=> rx_cell_valid
      && (rx_cell_header == last_header) && (rx_cell_payload == last_payload));

  // Each output carries only its own kind of cell
  a_rx_data_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_cell_valid |-> rx_cell_header.cell_type inside {CELL_UNICAST, CELL_MCAST});

  a_rx_ctrl_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_valid |-> rx_ctrl_header.cell_type inside {CELL_STATUS, CELL_CREDIT, CELL_REACH});

  afa_header_t last_ctrl_header;

  always_ff @(posedge clk) last_ctrl_header <= rx_ctrl_header;

  a_rx_ctrl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_valid && !rx_ctrl_ready |=> rx_ctrl_valid && (rx_ctrl_header == last_ctrl_header));

  // A whole control cell waits in the assembly only behind another one
  a_ctrl_waits_behind_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_waiting |-> rx_ctrl_valid);

  c_data_beside_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_valid && !rx_ctrl_ready && rx_cell_valid && rx_cell_ready);

  c_ctrl_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_waiting);

  // Down two cycles after pcs_ok falls, and a down link sends only control words
  a_down_on_pcs :
  assert property (@(posedge clk) disable iff (!rst_n) !pcs_ok |-> ##2 !up);

  a_down_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !up |=> tx_ctrl);

  // A link in reset sends control words, the first edge after power-up included
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> tx_ctrl);

  // Link states and flow control
  c_link_up :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(up));

  c_link_down :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(up));

  c_pcs_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(pcs_ok));

  c_down_by_pcs :
  cover property (@(posedge clk) disable iff (!rst_n) up && !pcs_good);

  c_down_by_silence :
  cover property (@(posedge clk) disable iff (!rst_n) up && pcs_good && words_lost);

  c_down_by_errors :
  cover property (@(posedge clk) disable iff (!rst_n) up && error_burst);

  c_coming_up :
  cover property (@(posedge clk) disable iff (!rst_n) !up && counting && clean);

  c_coming_up_restarted :
  cover property (@(posedge clk) disable iff (!rst_n) !up && counting && !clean);

  c_xoff_sent :
  cover property (@(posedge clk) disable iff (!rst_n) local_xoff);

  c_xoff_received :
  cover property (@(posedge clk) disable iff (!rst_n) remote_xoff);

endmodule

bind afa_link afa_link_check #(
    .SZ(SZ)
) u_link_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .pcs_ok         (pcs_ok),
    .up             (up),
    .tx_ctrl        (tx_ctrl),
    .cell_data_valid(cell_data_valid),
    .slot_release   (slot_release),
    .cell_ctrl_valid(cell_ctrl_valid),
    .ctrl_ready     (ctrl_ready),
    .rx_cell_valid  (rx_cell_valid),
    .rx_cell_ready  (rx_cell_ready),
    .rx_cell_header (rx_cell_header),
    .rx_cell_payload(rx_cell_payload),
    .rx_ctrl_valid  (rx_ctrl_valid),
    .rx_ctrl_ready  (rx_ctrl_ready),
    .rx_ctrl_header (rx_ctrl_header),
    .ctrl_waiting   (u_asm.cell_full && u_asm.cell_is_ctrl),
    .occupancy      (occupancy),
    .local_xoff     (local_xoff),
    .remote_xoff    (remote_xoff),
    .pcs_good       (pcs_good),
    .words_lost     (words_lost),
    .error_burst    (error_burst),
    .clean          (clean),
    .counting       (clean_cycles != '0)
);
