// Link receive framing and checks

module afa_link_rx
  import afa_pkg::*;
#(
    parameter  int unsigned FIFO_WORDS = 256,
    localparam int unsigned ADDR_W     = $clog2(FIFO_WORDS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [WORD_W-1:0] rx_word,
    input  logic              rx_ctrl,
    input  logic              rx_valid,
    input  logic [  ADDR_W:0] read_pointer,
    output logic              fifo_write,
    output logic [ADDR_W-1:0] fifo_address,
    output logic [WORD_W-1:0] fifo_data,
    output logic [  ADDR_W:0] write_pointer,
    output logic [  ADDR_W:0] commit_pointer,
    output logic              rewind,
    output logic              remote_xoff,
    output logic              word_seen,
    output logic              cell_good,
    output logic              cell_error
);

  typedef enum logic [1:0] {
    RX_EXPECT,
    RX_CELL,
    RX_HUNT
  } rx_state_e;

  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;

  // Stage 0: input registers
  logic        [WORD_W-1:0] word_0;
  logic                     ctrl_0;
  logic                     valid_0;

  // Stage 1: header CRC and payload CRC term
  logic        [WORD_W-1:0] word_1;
  logic                     ctrl_1;
  logic                     valid_1;
  logic                     header_ok_1;
  logic        [      31:0] crc_term_1;

  // Stage 2: framing
  rx_state_e                state;
  logic        [       4:0] words_left;
  logic        [      31:0] crc_running;
  logic        [      31:0] crc_expected;
  logic        [      31:0] crc_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // Framing reads only the type, fc, length and CRC-32 fields
  afa_header_t              header_1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     is_cell_type;
  logic                     take_header;
  logic                     take_payload;
  logic                     truncate;
  logic                     framing_error;

  // Stage 3: FIFO write and commit
  logic        [WORD_W-1:0] word_3;
  logic                     write_3;
  logic                     header_3;
  logic                     last_3;
  logic                     abort_3;
  logic                     error_3;
  logic        [      31:0] crc_3;
  logic        [      31:0] expected_3;
  logic                     cell_overflow;
  logic        [  ADDR_W:0] base_pointer;
  logic        [  ADDR_W:0] occupancy;
  logic        [  ADDR_W:0] unread;
  logic                     fifo_full;
  logic                     crc_good;
  logic                     overflow;

  // Register the link inputs
  always_ff @(posedge clk) begin
    if (!rst_n) valid_0 <= 1'b0;
    else valid_0 <= rx_valid;
    word_0 <= rx_word;
    ctrl_0 <= rx_ctrl;
  end

  assign word_seen = valid_0;

  // Check the header CRC and fold the word into a CRC-32 term
  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else valid_1 <= valid_0;
    word_1      <= word_0;
    ctrl_1      <= ctrl_0;
    header_ok_1 <= crc16_header(word_0[127:16]) == word_0[15:0];
    crc_term_1  <= crc32_update(32'h0, word_0);
  end

  // Frame cells by the control flag and length
  assign header_1 = afa_header_t'(word_1);
  assign crc_next = crc32_update(crc_running, '0) ^ crc_term_1;

  always_comb begin
    is_cell_type = 1'b0;
    case (header_1.cell_type)
      CELL_UNICAST, CELL_MCAST, CELL_STATUS, CELL_CREDIT, CELL_REACH: is_cell_type = 1'b1;
      default: is_cell_type = 1'b0;
    endcase
  end

  always_comb begin
    take_header   = 1'b0;
    take_payload  = 1'b0;
    truncate      = 1'b0;
    framing_error = 1'b0;
    if (valid_1) begin
      if (ctrl_1) begin
        truncate = state == RX_CELL;
        take_header = header_ok_1 && is_cell_type;
        framing_error = truncate || !header_ok_1 || (header_1.cell_type != CELL_IDLE && !is_cell_type);
      end else begin
        take_payload  = state == RX_CELL;
        framing_error = state == RX_EXPECT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= RX_EXPECT;
      words_left  <= '0;
      remote_xoff <= 1'b1;
    end else if (valid_1) begin
      if (ctrl_1) begin
        if (header_ok_1) remote_xoff <= header_1.fc[FC_XOFF];
        if (take_header) begin
          state      <= RX_CELL;
          words_left <= payload_words(header_1.length);
        end else if (header_ok_1 && header_1.cell_type == CELL_IDLE) begin
          state <= RX_EXPECT;
        end else begin
          state <= RX_HUNT;
        end
      end else if (state == RX_CELL) begin
        words_left <= words_left - 1'b1;
        if (words_left == 5'd1) state <= RX_EXPECT;
      end else begin
        state <= RX_HUNT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      crc_running  <= CRC32_INIT;
      crc_expected <= header_1.crc32;
    end else if (take_payload) begin
      crc_running <= crc_next;
    end
  end

  // Pass the framed word to the write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_3  <= 1'b0;
      header_3 <= 1'b0;
      last_3   <= 1'b0;
      abort_3  <= 1'b0;
      error_3  <= 1'b0;
    end else begin
      write_3  <= take_header || take_payload;
      header_3 <= take_header;
      last_3   <= take_payload && (words_left == 5'd1);
      abort_3  <= truncate;
      error_3  <= framing_error;
    end
    word_3     <= word_1;
    crc_3      <= crc_next;
    expected_3 <= crc_expected;
  end

  // Write the word, rolling back to the last good cell on an error. The assembly may have read
  // past commit_pointer into the cell being cut, in which case nothing committed is unread.
  assign base_pointer = abort_3 ? commit_pointer : write_pointer;
  assign unread = base_pointer - read_pointer;
  assign occupancy = (abort_3 && unread > (ADDR_W + 1)'(FIFO_WORDS)) ? '0 : unread;
  assign fifo_full = occupancy[ADDR_W];
  assign fifo_write = write_3 && !fifo_full;
  assign fifo_address = base_pointer[ADDR_W-1:0];
  assign fifo_data = word_3;
  assign crc_good = (crc_3 ^ CRC32_INIT) == expected_3;
  assign cell_good = last_3 && crc_good && !cell_overflow && !fifo_full;
  assign cell_error = error_3 || (last_3 && !cell_good);
  assign overflow = write_3 && fifo_full;
  assign rewind = abort_3 || (last_3 && !cell_good);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      commit_pointer <= '0;
      cell_overflow  <= 1'b0;
    end else begin
      if (header_3) cell_overflow <= overflow;
      else if (overflow) cell_overflow <= 1'b1;

      if (cell_good) begin
        write_pointer  <= base_pointer + 1'b1;
        commit_pointer <= base_pointer + 1'b1;
      end else if (last_3) begin
        write_pointer <= commit_pointer;
      end else if (fifo_write) begin
        write_pointer <= base_pointer + 1'b1;
      end else begin
        write_pointer <= base_pointer;
      end
    end
  end

endmodule
