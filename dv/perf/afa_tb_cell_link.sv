// Testbench link adapter, link words to whole cells and back

module afa_tb_cell_link
  import afa_pkg::*;
#(
    parameter int unsigned LINKS  = 24,
    parameter int unsigned SLOTS  = 4,
    parameter int unsigned SLOT_W = 1 + LINK_W + 5 + WORD_W + CELL_W
) (
    input logic clk,
    input logic rst_n,

    // Adapter link ports
    input  logic [LINKS-1:0][WORD_W-1:0] tx_data,
    input  logic [LINKS-1:0]             tx_ctrl,
    output logic [LINKS-1:0][WORD_W-1:0] rx_data,
    output logic [LINKS-1:0]             rx_ctrl,
    output logic [LINKS-1:0]             rx_valid,
    output logic [LINKS-1:0]             pcs_ok,

    // Fabric state from the testbench
    input logic [LINKS-1:0] link_up,
    input logic [LINKS-1:0] fabric_xoff,

    // Line state of a link that is not up: PCS good with no words, or idle words only
    input logic [LINKS-1:0] line_silent,
    input logic [LINKS-1:0] line_idle,
    input logic [LINKS-1:0] cut_allowed,

    // Whole cells, {payload, header, words, link, valid}
    output logic [SLOTS-1:0][SLOT_W-1:0] cell_out,
    input  logic [SLOTS-1:0][SLOT_W-1:0] cell_in,

    // Link state for the testbench
    output logic [LINKS-1:0]      rx_ready,
    output logic [LINKS-1:0]      adapter_xoff,
    output logic [LINKS-1:0]      tx_start,
    output logic [LINKS-1:0][7:0] rx_ends,
    output logic [      7:0]      errors,
    output logic [     31:0]      error_info
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned XOFF_ALLOWANCE = 40;

  // Error kinds
  localparam int unsigned ERR_IDLE_IN_CELL = 0;
  localparam int unsigned ERR_CTRL_IN_CELL = 1;
  localparam int unsigned ERR_HEADER_CRC = 2;
  localparam int unsigned ERR_MALFORMED = 3;
  localparam int unsigned ERR_WORD_OUTSIDE = 4;
  localparam int unsigned ERR_XOFF = 5;
  localparam int unsigned ERR_OVERFLOW = 6;

  typedef struct packed {
    logic [CELL_W-1:0] payload;
    logic [WORD_W-1:0] header;
    logic [4:0]        words;
  } cell_t;

  function automatic logic [WORD_W-1:0] idle_word(input logic xoff);
    logic [WORD_W-1:0] word;
    word = '0;
    word[79] = xoff;
    word[15:0] = crc16_header(word[WORD_W-1:16]);
    return word;
  endfunction

  function automatic logic [WORD_W-1:0] with_fc(input logic [WORD_W-1:0] header, input logic xoff);
    logic [WORD_W-1:0] word;
    word = header;
    word[80:79] = {1'b0, xoff};
    word[15:0] = crc16_header(word[WORD_W-1:16]);
    return word;
  endfunction

  function automatic logic [4:0] words_of(input logic [WORD_W-1:0] header);
    logic [LEN_W-1:0] length;
    length = header[78:70];
    if (length == '0 || length > LEN_W'(CELL_BYTES)) return 5'(MIN_CELL_WORDS);
    return payload_words(length);
  endfunction

  // Transmit side: collect words into cells
  cell_t                   collect    [LINKS];
  logic  [ LINKS-1:0][4:0] remaining;
  logic  [ LINKS-1:0][4:0] index;
  logic  [ LINKS-1:0][7:0] xoff_age;
  cell_t                   done_fifo  [LINKS] [DEPTH];
  logic  [ LINKS-1:0][2:0] done_count;
  logic  [ LINKS-1:0][1:0] done_head;
  logic  [ LINKS-1:0]      sent_xoff;
  logic  [LINK_W-1:0]      out_rr;

  // Receive side: queue cells and send them word by word
  cell_t                   send_fifo  [LINKS] [DEPTH];
  logic  [ LINKS-1:0][2:0] send_count;
  logic  [ LINKS-1:0][1:0] send_head;
  logic  [ LINKS-1:0][4:0] send_left;
  logic  [ LINKS-1:0][4:0] send_index;

  always_ff @(posedge clk) begin
    logic [4:0] picked;
    logic [LINK_W-1:0] link;
    logic [WORD_W-1:0] word;
    logic [1:0] tail;
    logic [2:0] pushed;
    logic [LINKS-1:0] in_push;
    logic [LINKS-1:0] cut;
    cell_t in_cell[LINKS];
    cell_t head;
    if (!rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        remaining[l] <= '0;
        index[l] <= '0;
        xoff_age[l] <= '0;
        done_count[l] <= '0;
        done_head[l] <= '0;
        send_count[l] <= '0;
        send_head[l] <= '0;
        send_left[l] <= '0;
        send_index[l] <= '0;
        rx_ends[l] <= '0;
        sent_xoff[l] <= 1'b0;
        adapter_xoff[l] <= 1'b0;
        rx_data[l] <= '0;
        rx_ctrl[l] <= 1'b0;
      end
      for (int s = 0; s < SLOTS; s++) cell_out[s] <= '0;
      out_rr <= '0;
      errors <= '0;
      error_info <= '0;
    end else begin
      // Collect each link's words, also on a link that is down, so that a cell cut there is seen
      for (int l = 0; l < LINKS; l++) begin
        word   = tx_data[l];
        cut[l] = 1'b0;
        if (tx_ctrl[l]) begin
          if (word[WORD_W-1-:3] == 3'(CELL_IDLE) && word[WORD_W-4:81] == '0
              && word[78:16] == '0 && word[15:0] == crc16_header(
                  word[WORD_W-1:16]
              )) begin
            if (remaining[l] != '0) begin
              if (link_up[l] && !cut_allowed[l]) begin
                errors[ERR_IDLE_IN_CELL] <= 1'b1;
                error_info <= {8'(l), 24'(ERR_IDLE_IN_CELL)};
              end else begin
                cut[l] = 1'b1;
              end
              remaining[l] <= '0;
            end
            adapter_xoff[l] <= word[79];
          end else begin
            if (remaining[l] != '0) begin
              if (link_up[l] && !cut_allowed[l]) begin
                errors[ERR_CTRL_IN_CELL] <= 1'b1;
                error_info <= {8'(l), 24'(ERR_CTRL_IN_CELL)};
              end else begin
                cut[l] = 1'b1;
              end
            end
            if (word[15:0] != crc16_header(word[WORD_W-1:16])) begin
              if (link_up[l]) begin
                errors[ERR_HEADER_CRC] <= 1'b1;
                error_info <= {8'(l), 24'(ERR_HEADER_CRC)};
              end
              remaining[l] <= '0;
            end else if (word[WORD_W-1-:3] == 3'(CELL_IDLE)) begin
              if (link_up[l]) begin
                errors[ERR_MALFORMED] <= 1'b1;
                error_info <= {8'(l), 24'(ERR_MALFORMED)};
              end
              remaining[l] <= '0;
            end else begin
              // Allow one cell in progress plus the receive pipeline before XOFF must hold
              if (link_up[l] && sent_xoff[l] && xoff_age[l] > 8'(XOFF_ALLOWANCE)) begin
                errors[ERR_XOFF] <= 1'b1;
                error_info <= {8'(l), 24'(ERR_XOFF)};
              end
              collect[l].header <= word;
              collect[l].payload <= '0;
              collect[l].words <= words_of(word);
              remaining[l] <= words_of(word);
              index[l] <= '0;
              adapter_xoff[l] <= word[79];
            end
          end
        end else if (remaining[l] == '0) begin
          if (link_up[l]) begin
            errors[ERR_WORD_OUTSIDE] <= 1'b1;
            error_info <= {8'(l), 24'(ERR_WORD_OUTSIDE)};
          end
        end else begin
          collect[l].payload[index[l]*WORD_W+:WORD_W] <= word;
          index[l] <= index[l] + 5'd1;
          remaining[l] <= remaining[l] - 5'd1;
        end
      end

      // Queue each finished cell, then hand up to SLOTS of them to the testbench
      for (int s = 0; s < SLOTS; s++) cell_out[s] <= '0;
      picked = '0;
      for (int step = 0; step < LINKS; step++) begin
        link   = LINK_W'((int'(out_rr) + step) % LINKS);
        pushed = done_count[link];
        if (pushed != '0 && int'(picked) < SLOTS) begin
          head = done_fifo[link][done_head[link]];
          cell_out[picked] <= {head.payload, head.header, head.words, link, 1'b1};
          done_head[link]  <= done_head[link] + 2'd1;
          pushed = pushed - 3'd1;
          picked = picked + 5'd1;
        end
        // A cut cell keeps the words sent before the cut, and its word count says so
        if (cut[link]) begin
          if (pushed == 3'(DEPTH)) begin
            errors[ERR_OVERFLOW] <= 1'b1;
            error_info <= {8'(link), 24'(ERR_OVERFLOW)};
          end else begin
            tail = done_head[link] + 2'(done_count[link]);
            done_fifo[link][tail] <= '{
                payload: collect[link].payload,
                header: collect[link].header,
                words: index[link]
            };
            pushed = pushed + 3'd1;
          end
        end else if (!tx_ctrl[link] && remaining[link] == 5'd1) begin
          if (pushed == 3'(DEPTH)) begin
            errors[ERR_OVERFLOW] <= 1'b1;
            error_info <= {8'(link), 24'(ERR_OVERFLOW)};
          end else begin
            tail = done_head[link] + 2'(done_count[link]);
            done_fifo[link][tail] <= '{
                payload:
                collect[link].payload
                | (
                CELL_W'(tx_data[link]) << (index[link] * WORD_W)
                ),
                header: collect[link].header,
                words: collect[link].words
            };
            pushed = pushed + 3'd1;
          end
        end
        done_count[link] <= pushed;
      end
      out_rr <= LINK_W'((int'(out_rr) + 1) % LINKS);

      // Take the testbench's cells
      in_push = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (cell_in[s][0]) begin
          link = cell_in[s][LINK_W:1];
          in_push[link] = 1'b1;
          in_cell[link] = '{
              payload: cell_in[s][SLOT_W-1-:CELL_W],
              header: cell_in[s][SLOT_W-1-CELL_W-:WORD_W],
              words: cell_in[s][LINK_W+5:LINK_W+1]
          };
        end
      end

      // Send each link's queued cells word by word, holding data cells while the adapter is in XOFF
      for (int l = 0; l < LINKS; l++) begin
        pushed = send_count[l];
        tail   = send_head[l] + 2'(send_count[l]);
        head   = send_fifo[l][send_head[l]];
        if (!link_up[l]) begin
          pushed = '0;
          send_left[l] <= '0;
          rx_data[l]   <= line_idle[l] ? idle_word(1'b0) : '0;
          rx_ctrl[l]   <= line_idle[l];
        end else if (send_left[l] != '0) begin
          rx_data[l] <= head.payload[send_index[l]*WORD_W+:WORD_W];
          rx_ctrl[l] <= 1'b0;
          send_index[l] <= send_index[l] + 5'd1;
          send_left[l] <= send_left[l] - 5'd1;
          if (send_left[l] == 5'd1) begin
            send_head[l] <= send_head[l] + 2'd1;
            rx_ends[l]   <= rx_ends[l] + 8'd1;
            pushed = pushed - 3'd1;
          end
        end else if (send_count[l] != '0 && !(adapter_xoff[l]
                     && head.header[WORD_W-1-:3] inside {3'(CELL_UNICAST), 3'(CELL_MCAST)})) begin
          rx_data[l] <= with_fc(head.header, fabric_xoff[l]);
          rx_ctrl[l] <= 1'b1;
          send_index[l] <= '0;
          send_left[l] <= head.words;
          sent_xoff[l] <= fabric_xoff[l];
        end else begin
          rx_data[l]   <= idle_word(fabric_xoff[l]);
          rx_ctrl[l]   <= 1'b1;
          sent_xoff[l] <= fabric_xoff[l];
        end
        if (in_push[l] && link_up[l]) begin
          if (pushed == 3'(DEPTH)) begin
            errors[ERR_OVERFLOW] <= 1'b1;
            error_info <= {8'(l), 24'(ERR_OVERFLOW)};
          end else begin
            send_fifo[l][tail] <= in_cell[l];
            pushed = pushed + 3'd1;
          end
        end
        send_count[l] <= pushed;

        // Age the XOFF as sent, counting from its first word
        if (!sent_xoff[l]) xoff_age[l] <= '0;
        else if (xoff_age[l] != '1) xoff_age[l] <= xoff_age[l] + 8'd1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      rx_ready[l] = link_up[l] && send_count[l] < 3'd2;
      tx_start[l] = tx_ctrl[l] && tx_data[l][WORD_W-1-:3] != 3'(CELL_IDLE);
    end
  end

  // Raise valid with the first idle word, one cycle after reset or link up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_valid <= '0;
      pcs_ok   <= '0;
    end else begin
      rx_valid <= link_up | line_idle;
      pcs_ok   <= link_up | line_idle | line_silent;
    end
  end

endmodule
