// Link transmitter

module afa_link_tx
  import afa_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             up,
    input  logic                             local_xoff,
    input  logic                             remote_xoff,
    input  logic                             cell_data_valid,
    input  afa_header_t                      cell_data_header,
    input  logic        [        CELL_W-1:0] cell_data_payload,
    input  logic                             cell_ctrl_valid,
    input  afa_header_t                      cell_ctrl_header,
    input  logic        [CTRL_PAYLOAD_W-1:0] cell_ctrl_payload,
    output logic        [        WORD_W-1:0] tx_word,
    output logic                             tx_ctrl,
    output logic                             slot_release,
    output logic                             ctrl_ready,
    output logic                             cell_sent
);

  localparam int unsigned SLOT_W = $clog2(TX_SLOTS);
  localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1);
  localparam int unsigned CTRL_WORDS = CTRL_PAYLOAD_W / WORD_W;

  // CRC-16 is affine in the header bits, so the XOFF bit adds a constant term
  localparam logic [15:0] CRC_BASE = crc16_header('0);
  // fc[0] is header bit 79, bit 63 of the CRC input
  localparam logic [111:0] XOFF_BIT = 112'(1) << 63;
  localparam logic [15:0] CRC_XOFF_DELTA = crc16_header(XOFF_BIT) ^ CRC_BASE;
  localparam logic [WORD_W-1:0] XON_IDLE = {112'(0), CRC_BASE};

  // Header with fc cleared and its CRC-16 for fc = 0
  function automatic afa_header_t prepare_header(input afa_header_t header);
    afa_header_t prepared;
    prepared = header;
    prepared.fc = '0;
    prepared.crc16 = crc16_header(prepared[127:16]);
    return prepared;
  endfunction

  // Insert the current XOFF state into a prepared header
  function automatic afa_header_t stamp_header(input afa_header_t header, input logic xoff);
    afa_header_t stamped;
    stamped = header;
    stamped.fc[FC_XOFF] = xoff;
    if (xoff) stamped.crc16 = header.crc16 ^ CRC_XOFF_DELTA;
    return stamped;
  endfunction

  afa_header_t                              slot_header  [TX_SLOTS];
  logic        [    SLOT_W-1:0]             write_slot;
  logic        [    SLOT_W-1:0]             read_slot;
  logic        [  QUEUED_W-1:0]             queued;
  logic        [    CELL_W-1:0]             slot_payload;

  logic                                     ctrl_full;
  afa_header_t                              ctrl_header;
  logic        [CTRL_WORDS-1:0][WORD_W-1:0] ctrl_payload;

  logic        [           4:0]             words_left;
  logic        [           3:0]             word_index;
  logic                                     sending_ctrl;
  logic                                     prefer_ctrl;

  logic                                     can_start;
  logic                                     start_ctrl;
  logic                                     start_data;
  logic                                     drop_data;
  afa_header_t                              start_header;
  logic        [    WORD_W-1:0]             payload_word;
  logic        [    WORD_W-1:0]             next_word;
  logic                                     next_ctrl;
  logic        [    WORD_W-1:0]             out_word;
  logic                                     out_ctrl;

  // Accept data cells into the slot FIFO
  always_ff @(posedge clk) begin
    if (cell_data_valid) slot_header[write_slot] <= prepare_header(cell_data_header);
  end

  // Keep the slots as one flop array per word lane, a few entries would waste a RAM macro
  for (genvar lane = 0; lane < CELL_WORDS; lane++) begin : g_lane
    logic [WORD_W-1:0] store[TX_SLOTS];

    always_ff @(posedge clk) begin
      if (cell_data_valid) store[write_slot] <= cell_data_payload[lane*WORD_W+:WORD_W];
      if (start_data) slot_payload[lane*WORD_W+:WORD_W] <= store[read_slot];
    end
  end

  // Pick the next cell, alternating data and control when both wait
  assign can_start = up && !remote_xoff && (words_left == '0);
  assign start_ctrl = can_start && ctrl_full && (prefer_ctrl || (queued == '0));
  assign start_data = can_start && (queued != '0) && !start_ctrl;
  assign drop_data = !up && (queued != '0);
  assign slot_release = start_data || drop_data;
  assign cell_sent = start_ctrl || start_data;
  assign ctrl_ready = !ctrl_full;

  always_comb begin
    start_header = start_ctrl ? ctrl_header : slot_header[read_slot];
    start_header = stamp_header(start_header, local_xoff);
  end

  // Select the outgoing word
  always_comb begin
    if (sending_ctrl) payload_word = ctrl_payload[word_index[1:0]];
    else payload_word = slot_payload[word_index*WORD_W+:WORD_W];

    if (!up) begin
      next_word = local_xoff ? {XOFF_BIT, CRC_BASE ^ CRC_XOFF_DELTA} : {112'(0), CRC_BASE};
      next_ctrl = 1'b1;
    end else if (words_left != '0) begin
      next_word = payload_word;
      next_ctrl = 1'b0;
    end else if (cell_sent) begin
      next_word = start_header;
      next_ctrl = 1'b1;
    end else begin
      next_word = local_xoff ? {XOFF_BIT, CRC_BASE ^ CRC_XOFF_DELTA} : {112'(0), CRC_BASE};
      next_ctrl = 1'b1;
    end
  end

  // Register the word and the sequencer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_word     <= XON_IDLE;
      out_ctrl     <= 1'b1;
      write_slot   <= '0;
      read_slot    <= '0;
      queued       <= '0;
      ctrl_full    <= 1'b0;
      words_left   <= '0;
      word_index   <= '0;
      sending_ctrl <= 1'b0;
      prefer_ctrl  <= 1'b0;
    end else begin
      out_word <= next_word;
      out_ctrl <= next_ctrl;

      if (cell_data_valid) write_slot <= write_slot + 1'b1;
      if (slot_release) read_slot <= read_slot + 1'b1;
      queued <= queued + QUEUED_W'(cell_data_valid) - QUEUED_W'(slot_release);

      if (cell_ctrl_valid) ctrl_full <= 1'b1;
      else if (!up || (sending_ctrl && words_left == 5'd1)) ctrl_full <= 1'b0;

      if (!up) begin
        words_left <= '0;
      end else if (words_left != '0) begin
        words_left <= words_left - 1'b1;
        word_index <= word_index + 1'b1;
      end else if (cell_sent) begin
        words_left   <= payload_words(start_header.length);
        word_index   <= '0;
        sending_ctrl <= start_ctrl;
        prefer_ctrl  <= !start_ctrl;
      end
    end
  end

  // Hold the control cell
  always_ff @(posedge clk) begin
    if (cell_ctrl_valid) begin
      ctrl_header  <= prepare_header(cell_ctrl_header);
      ctrl_payload <= cell_ctrl_payload;
    end
  end

  // Send XON idle words from the moment rst_n falls. The synchronous reset clears out_word only
  // at the next edge, and before the first edge after power-up out_word holds any value.
  assign tx_word = rst_n ? out_word : XON_IDLE;
  assign tx_ctrl = out_ctrl || !rst_n;

endmodule
