// Spray loopback lane

module afa_spray_loop
  import afa_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             data_valid,
    input  afa_header_t                      data_header,
    input  logic        [        CELL_W-1:0] data_payload,
    input  logic                             ctrl_valid,
    input  afa_header_t                      ctrl_header,
    input  logic        [CTRL_PAYLOAD_W-1:0] ctrl_payload,
    output logic                             ctrl_ready,
    output logic                             slot_release,
    output logic                             out_valid,
    input  logic                             out_ready,
    output afa_header_t                      out_header,
    output logic        [        CELL_W-1:0] out_payload
);

  localparam int unsigned SLOT_W = $clog2(TX_SLOTS);
  localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1);

  afa_header_t                      slot_header       [TX_SLOTS];
  logic        [        SLOT_W-1:0] write_slot;
  logic        [        SLOT_W-1:0] read_slot;
  logic        [      QUEUED_W-1:0] queued;
  logic        [        CELL_W-1:0] slot_payload;

  logic                             ctrl_full;
  afa_header_t                      ctrl_held_header;
  logic        [CTRL_PAYLOAD_W-1:0] ctrl_held_payload;

  logic                             load;
  logic                             load_ctrl;
  logic                             load_data;
  logic                             prefer_ctrl;
  logic                             out_is_ctrl;

  // Queue data cells
  always_ff @(posedge clk) begin
    if (data_valid) slot_header[write_slot] <= data_header;
  end

  // Keep the slots as one flop array per word lane, a few entries would waste a RAM macro
  for (genvar lane = 0; lane < CELL_WORDS; lane++) begin : g_lane
    logic [WORD_W-1:0] store[TX_SLOTS];

    always_ff @(posedge clk) begin
      if (data_valid) store[write_slot] <= data_payload[lane*WORD_W+:WORD_W];
      if (load_data) slot_payload[lane*WORD_W+:WORD_W] <= store[read_slot];
    end
  end

  // Load the output, alternating data and control when both wait
  assign load = !out_valid || out_ready;
  assign load_ctrl = load && ctrl_full && (prefer_ctrl || (queued == '0));
  assign load_data = load && (queued != '0) && !load_ctrl;
  assign slot_release = load_data;
  assign ctrl_ready = !ctrl_full && !(out_valid && out_is_ctrl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot  <= '0;
      read_slot   <= '0;
      queued      <= '0;
      ctrl_full   <= 1'b0;
      prefer_ctrl <= 1'b0;
      out_valid   <= 1'b0;
      out_is_ctrl <= 1'b0;
    end else begin
      if (data_valid) write_slot <= write_slot + 1'b1;
      if (load_data) read_slot <= read_slot + 1'b1;
      queued <= queued + QUEUED_W'(data_valid) - QUEUED_W'(load_data);

      if (ctrl_valid) ctrl_full <= 1'b1;
      else if (load_ctrl) ctrl_full <= 1'b0;

      if (load) begin
        out_valid   <= load_ctrl || load_data;
        out_is_ctrl <= load_ctrl;
      end
      if (load_ctrl || load_data) prefer_ctrl <= !load_ctrl;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_valid) begin
      ctrl_held_header  <= ctrl_header;
      ctrl_held_payload <= ctrl_payload;
    end
    if (load_ctrl) out_header <= ctrl_held_header;
    else if (load_data) out_header <= slot_header[read_slot];
  end

  // The held control payload stays until its cell is taken, data payloads sit in the RAM output
  assign out_payload = out_is_ctrl ? CELL_W'(ctrl_held_payload) : slot_payload;

endmodule
