// Fabric link

module afa_link
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    /* verilator lint_off UNUSEDPARAM */
    // The index only names the instance for the checker and waveforms
    parameter int unsigned LINK_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the link-up period is used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [WORD_W-1:0] tx_word,
    output logic tx_ctrl,
    input logic [WORD_W-1:0] rx_word,
    input logic rx_ctrl,
    input logic rx_valid,
    input logic pcs_ok,
    input logic cell_data_valid,
    input afa_header_t cell_data_header,
    input logic [CELL_W-1:0] cell_data_payload,
    input logic cell_ctrl_valid,
    input afa_header_t cell_ctrl_header,
    input logic [CTRL_PAYLOAD_W-1:0] cell_ctrl_payload,
    output logic slot_release,
    output logic up,
    output logic ctrl_ready,
    output logic rx_cell_valid,
    input logic rx_cell_ready,
    output afa_header_t rx_cell_header,
    output logic [CELL_W-1:0] rx_cell_payload,
    output logic rx_ctrl_valid,
    input logic rx_ctrl_ready,
    output afa_header_t rx_ctrl_header,
    output logic [CTRL_PAYLOAD_W-1:0] rx_ctrl_payload,
    input logic hold,
    output logic [REG_DATA_W-1:0] rx_cells,
    output logic [REG_DATA_W-1:0] tx_cells,
    output logic [REG_DATA_W-1:0] crc_errors,
    output logic [REG_DATA_W-1:0] down_count,
    output logic link_event
);

  localparam int unsigned FIFO_WORDS = SZ.rx_fifo_words;
  localparam int unsigned ADDR_W = $clog2(FIFO_WORDS);

  // Words that can still arrive after XOFF is raised, besides the far end's cell in progress
  localparam int unsigned ROUND_TRIP_WORDS = 64;
  localparam int unsigned XOFF_LEVEL = FIFO_WORDS - ROUND_TRIP_WORDS - (CELL_WORDS + 1);

  localparam int unsigned LOSS_CYCLES = 64;
  localparam int unsigned BURST_ERRORS = 4;
  localparam int unsigned BURST_WINDOW = 1024;
  localparam int unsigned AGE_W = $clog2(BURST_WINDOW) + 1;

  logic                               remote_xoff;
  logic                               local_xoff;
  logic                               cell_sent;
  logic                               word_seen;
  logic                               cell_good;
  logic                               cell_error;

  logic                               fifo_write;
  logic [      ADDR_W-1:0]            fifo_write_address;
  logic [      WORD_W-1:0]            fifo_write_data;
  logic                               fifo_read;
  logic [      ADDR_W-1:0]            fifo_read_address;
  logic [      WORD_W-1:0]            fifo_read_data;
  logic [        ADDR_W:0]            write_pointer;
  logic [        ADDR_W:0]            commit_pointer;
  logic                               rewind;
  logic [        ADDR_W:0]            read_pointer;
  logic [        ADDR_W:0]            occupancy;

  logic                               pcs_good;
  logic [             6:0]            quiet_cycles;
  logic                               words_lost;
  logic [BURST_ERRORS-2:0][AGE_W-1:0] error_age;
  logic                               error_burst;
  logic                               fault;
  logic                               clean;
  logic [            19:0]            clean_cycles;
  logic                               up_next;

  // Transmit
  afa_link_tx u_tx (
      .clk              (clk),
      .rst_n            (rst_n),
      .up               (up),
      .local_xoff       (local_xoff),
      .remote_xoff      (remote_xoff),
      .cell_data_valid  (cell_data_valid),
      .cell_data_header (cell_data_header),
      .cell_data_payload(cell_data_payload),
      .cell_ctrl_valid  (cell_ctrl_valid),
      .cell_ctrl_header (cell_ctrl_header),
      .cell_ctrl_payload(cell_ctrl_payload),
      .tx_word          (tx_word),
      .tx_ctrl          (tx_ctrl),
      .slot_release     (slot_release),
      .ctrl_ready       (ctrl_ready),
      .cell_sent        (cell_sent)
  );

  // Receive framing and checks
  afa_link_rx #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_word       (rx_word),
      .rx_ctrl       (rx_ctrl),
      .rx_valid      (rx_valid && pcs_ok),
      .read_pointer  (read_pointer),
      .fifo_write    (fifo_write),
      .fifo_address  (fifo_write_address),
      .fifo_data     (fifo_write_data),
      .write_pointer (write_pointer),
      .commit_pointer(commit_pointer),
      .rewind        (rewind),
      .remote_xoff   (remote_xoff),
      .word_seen     (word_seen),
      .cell_good     (cell_good),
      .cell_error    (cell_error)
  );

  // Receive FIFO
  afa_ram_1r1w #(
      .DEPTH(FIFO_WORDS),
      .WIDTH(WORD_W)
  ) u_fifo_ram (
      .clk  (clk),
      .read (fifo_read),
      .raddr(fifo_read_address),
      .rdata(fifo_read_data),
      .write(fifo_write),
      .waddr(fifo_write_address),
      .wdata(fifo_write_data)
  );

  // Cell assembly
  afa_link_asm #(
      .FIFO_WORDS(FIFO_WORDS)
  ) u_asm (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_pointer  (write_pointer),
      .commit_pointer (commit_pointer),
      .rewind         (rewind),
      .read_pointer   (read_pointer),
      .fifo_read      (fifo_read),
      .fifo_address   (fifo_read_address),
      .fifo_data      (fifo_read_data),
      .rx_cell_valid  (rx_cell_valid),
      .rx_cell_ready  (rx_cell_ready),
      .rx_cell_header (rx_cell_header),
      .rx_cell_payload(rx_cell_payload),
      .rx_ctrl_valid  (rx_ctrl_valid),
      .rx_ctrl_ready  (rx_ctrl_ready),
      .rx_ctrl_header (rx_ctrl_header),
      .rx_ctrl_payload(rx_ctrl_payload)
  );

  // Raise XOFF near full or on hold
  assign occupancy = write_pointer - read_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) local_xoff <= 1'b0;
    else local_xoff <= hold || (occupancy >= (ADDR_W + 1)'(XOFF_LEVEL));
  end

  // Cycles since an earlier error, saturating at the burst window
  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (age == AGE_W'(BURST_WINDOW)) ? age : age + 1'b1;
  endfunction

  // Watch for loss of words and error bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pcs_good     <= 1'b0;
      quiet_cycles <= '0;
      error_age    <= '{default: AGE_W'(BURST_WINDOW)};
    end else begin
      pcs_good <= pcs_ok;
      if (word_seen) quiet_cycles <= '0;
      else if (!words_lost) quiet_cycles <= quiet_cycles + 1'b1;

      if (cell_error) begin
        error_age[0] <= AGE_W'(1);
        for (int i = 1; i < BURST_ERRORS - 1; i++) error_age[i] <= age_step(error_age[i-1]);
      end else begin
        for (int i = 0; i < BURST_ERRORS - 1; i++) error_age[i] <= age_step(error_age[i]);
      end
    end
  end

  assign words_lost = quiet_cycles >= 7'(LOSS_CYCLES);
  assign error_burst = cell_error && (error_age[BURST_ERRORS-2] < AGE_W'(BURST_WINDOW));
  assign fault = !pcs_good || words_lost || error_burst;
  assign clean = !fault && !cell_error;

  // Come up only after a clean period, go down at once
  always_comb begin
    up_next = up;
    if (fault) up_next = 1'b0;
    else if (!up && clean && (clean_cycles + 1'b1 >= cfg.link_up_cycles)) up_next = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up           <= 1'b0;
      clean_cycles <= '0;
    end else begin
      up <= up_next;
      if (!clean || up) clean_cycles <= '0;
      else if (clean_cycles != '1) clean_cycles <= clean_cycles + 1'b1;
    end
  end

  assign link_event = up_next != up;

  // Count cells, errors and down transitions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_cells   <= '0;
      tx_cells   <= '0;
      crc_errors <= '0;
      down_count <= '0;
    end else begin
      if (cell_good) rx_cells <= rx_cells + 1'b1;
      if (cell_sent) tx_cells <= tx_cells + 1'b1;
      if (cell_error) crc_errors <= crc_errors + 1'b1;
      if (up && !up_next) down_count <= down_count + 1'b1;
    end
  end

endmodule
