// Link receive cell assembly

module afa_link_asm
  import afa_pkg::*;
#(
    parameter  int unsigned FIFO_WORDS = 256,
    localparam int unsigned ADDR_W     = $clog2(FIFO_WORDS),
    localparam int unsigned CTRL_WORDS = CTRL_PAYLOAD_W / WORD_W
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic        [      ADDR_W:0]             write_pointer,
    input  logic        [      ADDR_W:0]             commit_pointer,
    input  logic                                     rewind,
    output logic        [      ADDR_W:0]             read_pointer,
    output logic                                     fifo_read,
    output logic        [    ADDR_W-1:0]             fifo_address,
    input  logic        [    WORD_W-1:0]             fifo_data,
    output logic                                     rx_cell_valid,
    input  logic                                     rx_cell_ready,
    output afa_header_t                              rx_cell_header,
    output logic        [CELL_WORDS-1:0][WORD_W-1:0] rx_cell_payload,
    output logic                                     rx_ctrl_valid,
    input  logic                                     rx_ctrl_ready,
    output afa_header_t                              rx_ctrl_header,
    output logic        [CTRL_WORDS-1:0][WORD_W-1:0] rx_ctrl_payload
);

  localparam int unsigned INDEX_W = $clog2(CELL_WORDS);

  logic                                     word_held;
  logic                                     word_is_header;
  logic        [           4:0]             issue_left;
  logic        [           4:0]             issue_count;
  logic        [           4:0]             capture_left;
  logic        [           3:0]             capture_index;
  logic                                     capture;
  logic                                     cell_full;
  afa_header_t                              cell_header;
  logic        [CELL_WORDS-1:0][WORD_W-1:0] cell_payload;
  logic                                     out_free;
  logic                                     data_free;
  logic                                     ctrl_free;
  logic                                     cell_is_ctrl;
  logic                                     last_word;
  logic                                     move_full;
  logic                                     move_last;
  logic                                     issue_header;
  logic        [      ADDR_W:0]             ahead;
  logic                                     read_ahead;
  logic                                     discard;
  afa_header_t                              fifo_header;

  // Read words of a cell still being checked, and drop them when the receiver rewinds.
  // A dropped cell's last word is never written, so a cell read to its end is committed.
  // No word is read in a rewind cycle, because the write pointer may fall below it.
  assign ahead = read_pointer - commit_pointer;
  assign read_ahead = ahead != '0 && !ahead[ADDR_W];
  assign discard = rewind && read_ahead;

  // The RAM output register holds one word until it is captured. A whole cell waits in the
  // assembly register only while the output register is taken, so the next cell can be read
  // while the arbiter has not yet granted the last one.
  assign fifo_header = afa_header_t'(fifo_data);
  assign data_free = !rx_cell_valid || rx_cell_ready;
  assign ctrl_free = !rx_ctrl_valid || rx_ctrl_ready;
  assign out_free = cell_is_ctrl ? ctrl_free : data_free;
  assign capture = word_held && (!cell_full || out_free) && !discard;
  assign last_word = capture && !word_is_header && (capture_left == 5'd1);
  assign move_full = cell_full && out_free;
  assign move_last = last_word && out_free;
  assign issue_count = (word_held && word_is_header) ? payload_words(
      fifo_header.length
  ) : issue_left;
  assign issue_header = issue_count == '0;
  assign fifo_read = (!word_held || capture) && (read_pointer != write_pointer) && !rewind;
  assign fifo_address = read_pointer[ADDR_W-1:0];

  // Issue reads one word a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer   <= '0;
      word_held      <= 1'b0;
      word_is_header <= 1'b0;
      issue_left     <= '0;
    end else if (discard) begin
      read_pointer <= commit_pointer;
      word_held    <= 1'b0;
      issue_left   <= '0;
    end else begin
      // A header taken without a read, as in a rewind cycle, keeps its length here. Otherwise
      // the next word read would be taken for a header and the cells would lose their framing.
      if (fifo_read) begin
        read_pointer   <= read_pointer + 1'b1;
        word_is_header <= issue_header;
        issue_left     <= issue_header ? '0 : issue_count - 1'b1;
      end else if (capture) begin
        issue_left <= issue_count;
      end
      if (fifo_read) word_held <= 1'b1;
      else if (capture) word_held <= 1'b0;
    end
  end

  // Capture words into the assembly register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_full     <= 1'b0;
      capture_left  <= '0;
      capture_index <= '0;
    end else begin
      if (discard) begin
        capture_left <= '0;
      end else if (capture && word_is_header) begin
        capture_left  <= payload_words(fifo_header.length);
        capture_index <= '0;
      end else if (capture) begin
        capture_left  <= capture_left - 1'b1;
        capture_index <= capture_index + 1'b1;
      end

      if (last_word && !out_free) cell_full <= 1'b1;
      else if (move_full) cell_full <= 1'b0;
    end
  end

  // Note the output that the cell in assembly will take
  always_ff @(posedge clk) begin
    if (!rst_n) cell_is_ctrl <= 1'b0;
    else if (capture && word_is_header) begin
      cell_is_ctrl <= fifo_header.cell_type inside {CELL_STATUS, CELL_CREDIT, CELL_REACH};
    end
  end

  // Clear stale words at each header so bytes past the cell read as zero
  always_ff @(posedge clk) begin
    if (capture && word_is_header) begin
      cell_header  <= fifo_header;
      cell_payload <= '0;
    end else if (capture) begin
      cell_payload[capture_index] <= fifo_data;
    end
  end

  // Hand whole data cells to the arbiter, straight from the last word when the output is free
  always_ff @(posedge clk) begin
    if (!rst_n) rx_cell_valid <= 1'b0;
    else if (!cell_is_ctrl && (move_full || move_last)) rx_cell_valid <= 1'b1;
    else if (rx_cell_ready) rx_cell_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!cell_is_ctrl && move_full) begin
      rx_cell_header  <= cell_header;
      rx_cell_payload <= cell_payload;
    end else if (!cell_is_ctrl && move_last) begin
      rx_cell_header <= cell_header;
      rx_cell_payload <= cell_payload;
      rx_cell_payload[capture_index] <= fifo_data;
    end
  end

  // Hand control cells to their own output, so data cells behind them keep moving
  always_ff @(posedge clk) begin
    if (!rst_n) rx_ctrl_valid <= 1'b0;
    else if (cell_is_ctrl && (move_full || move_last)) rx_ctrl_valid <= 1'b1;
    else if (rx_ctrl_ready) rx_ctrl_valid <= 1'b0;
  end

  // Keep the first four payload words, the whole of a well-formed control cell
  always_ff @(posedge clk) begin
    if (cell_is_ctrl && move_full) begin
      rx_ctrl_header  <= cell_header;
      rx_ctrl_payload <= cell_payload[CTRL_WORDS-1:0];
    end else if (cell_is_ctrl && move_last) begin
      rx_ctrl_header  <= cell_header;
      rx_ctrl_payload <= cell_payload[CTRL_WORDS-1:0];
      if (capture_index < INDEX_W'(CTRL_WORDS)) begin
        rx_ctrl_payload[capture_index[$clog2(CTRL_WORDS)-1:0]] <= fifo_data;
      end
    end
  end

endmodule
