// Egress staging buffer and packet output

module afa_ebuf_out
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic             [           1:0]                   row_write,
    input  logic             [           1:0][STAGE_ADDR_W-1:0] stage_waddr,
    input  logic             [           1:0][      CODE_W-1:0] stage_wdata,
    input  logic                                                commit_valid,
    input  afa_ebuf_commit_t                                    commit,
    output logic             [   CELLS_W-1:0]                   release_rows,
    output logic                                                packet_done,
    output logic                                                early_done,
    output logic             [    SLOT_W-1:0]                   done_slot,
    output logic                                                m_axis_tvalid,
    input  logic                                                m_axis_tready,
    output logic             [    CELL_W-1:0]                   m_axis_tdata,
    output logic             [CELL_BYTES-1:0]                   m_axis_tkeep,
    output logic                                                m_axis_tlast,
    output logic             [          31:0]                   m_axis_tuser,
    output logic                                                tx_packet,
    output logic                                                ecc_drop
);

  typedef struct packed {
    logic [OFFSET_W-1:0] rotate;
    logic [LEN_W-1:0]    length;
    logic                last;
    afa_m_tuser_t        tuser;
  } beat_t;

  logic advance;
  logic pending;
  afa_ebuf_commit_t entry;
  logic [STAGE_W-1:0] read_row;
  logic [STAGE_ADDR_W-1:0] read_address;
  logic read_odd;
  logic [1:0][CODE_W-1:0] half_code;
  logic [CELLS_W-1:0] beat_index;

  // Sequencer
  logic packed_cell;
  logic final_beat;
  logic issue;
  logic skip;
  beat_t beat;
  logic [OFFSET_W:0] sub_start;
  logic [OFFSET_W:0] sub_end;

  // Output pipeline
  logic out_valid;
  logic read_valid;
  beat_t read_beat;
  logic [CODE_W-1:0] read_code;
  logic [CELL_W-1:0] corrected_data;
  logic [ECC_WORDS-1:0] word_uncorrectable;
  logic shift_valid;
  beat_t shift_beat;
  logic shift_error;
  logic [CELL_W-1:0] shift_data;
  logic [CELL_W-1:0] fine_data;
  logic [CELL_BYTES-1:0] keep;
  logic packet_error;

  /* verilator lint_off UNUSEDSIGNAL */
  // The packet credit bounds the commit FIFO, and corrections are counted at the reader
  logic [$clog2(PACKETS_IN_FLIGHT+1)-1:0] commit_count;
  logic [ECC_WORDS-1:0] word_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  afa_ebuf_fifo #(
      .DEPTH(PACKETS_IN_FLIGHT),
      .WIDTH($bits(afa_ebuf_commit_t))
  ) u_commit (
      .clk  (clk),
      .rst_n(rst_n),
      .push (commit_valid),
      .wdata(commit),
      .pop  (packet_done),
      .valid(pending),
      .rdata(entry),
      .count(commit_count)
  );

  // Split the staging rows by the parity of their address, so that a walked pair of cells
  // writes two neighbouring rows in one cycle
  for (genvar h = 0; h < 2; h++) begin : g_stage
    logic write_second;
    logic [STAGE_ADDR_W-2:0] write_address;

    assign write_second = row_write[1] && stage_waddr[1][0] == 1'(h);
    assign write_address = write_second ? stage_waddr[1][STAGE_ADDR_W-1:1] :
        stage_waddr[0][STAGE_ADDR_W-1:1];

    afa_ram_1r1w #(
        .DEPTH((STAGE_ROWS + EARLY_SLOTS * EARLY_ROWS) / 2),
        .WIDTH(CODE_W)
    ) u_stage (
        .clk  (clk),
        .read (issue && read_address[0] == 1'(h)),
        .raddr(read_address[STAGE_ADDR_W-1:1]),
        .rdata(half_code[h]),
        .write(write_second || (row_write[0] && stage_waddr[0][0] == 1'(h))),
        .waddr(write_address),
        .wdata(write_second ? stage_wdata[1] : stage_wdata[0])
    );
  end

  always_ff @(posedge clk) begin
    if (issue) read_odd <= read_address[0];
  end

  assign read_code = half_code[read_odd];

  // Every stage moves together and holds while the output is stalled
  assign advance = !out_valid || m_axis_tready;

  // Cut packed cells into their packets
  assign packed_cell = (entry.packet.cells == CELLS_W'(1)) && (entry.packet.offset2 != '0);

  always_comb begin
    sub_start = '0;
    sub_end   = (OFFSET_W + 1)'(entry.packet.last_length);
    if (packed_cell) begin
      unique case (beat_index[1:0])
        2'd0: begin
          sub_end = (OFFSET_W + 1)'(entry.packet.offset2);
        end
        2'd1: begin
          sub_start = (OFFSET_W + 1)'(entry.packet.offset2);
          if (entry.packet.offset3 != '0) sub_end = (OFFSET_W + 1)'(entry.packet.offset3);
        end
        default: begin
          sub_start = (OFFSET_W + 1)'(entry.packet.offset3);
        end
      endcase
    end
  end

  always_comb begin
    if (packed_cell) begin
      final_beat = (beat_index == CELLS_W'(2)) ||
          (beat_index == CELLS_W'(1) && entry.packet.offset3 == '0);
    end else begin
      final_beat = beat_index == entry.packet.cells - 1'b1;
    end

    beat.rotate = packed_cell ? sub_start[OFFSET_W-1:0] : '0;
    if (packed_cell) beat.length = LEN_W'(sub_end - sub_start);
    else if (final_beat) beat.length = entry.packet.last_length;
    else beat.length = LEN_W'(CELL_BYTES);
    beat.last = packed_cell || final_beat;
    beat.tuser = '{
        error: 1'b0,
        mc_group: entry.packet.mcast ? entry.packet.mc_group : '0,
        mcast: entry.packet.mcast,
        tclass: entry.packet.tclass,
        source: entry.packet.source,
        port: entry.packet.port,
        reserved: 1'b0
    };

    skip = pending && advance && entry.bad;
    issue = pending && advance && !entry.bad;
    packet_done = skip || (issue && final_beat);
    if (entry.early) release_rows = '0;
    else if (skip) release_rows = entry.rows;
    else if (issue && (!packed_cell || final_beat)) release_rows = CELLS_W'(1);
    else release_rows = '0;
  end

  // Early packets sit in their own rows past the ring, one row a beat
  assign read_address = entry.early ?
      STAGE_ADDR_W'(STAGE_ROWS + 32'(entry.slot) * EARLY_ROWS + 32'(beat_index)) :
      STAGE_ADDR_W'(read_row);
  assign early_done = packet_done && entry.early;
  assign done_slot = entry.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_row   <= '0;
      beat_index <= '0;
    end else begin
      read_row <= read_row + STAGE_W'(release_rows);
      if (packet_done) beat_index <= '0;
      else if (issue) beat_index <= beat_index + 1'b1;
    end
  end

  // Correct the staged words
  for (genvar w = 0; w < ECC_WORDS; w++) begin : g_correct
    afa_secded_dec u_correct (
        .code         (read_code[72*w+:72]),
        .data         (corrected_data[64*w+:64]),
        .corrected    (word_corrected[w]),
        .uncorrectable(word_uncorrectable[w])
    );
  end

  // Rotate the packet to byte 0 in two steps
  always_comb begin
    fine_data = shift_data >> (8 * shift_beat.rotate[3:0]);
    for (int b = 0; b < CELL_BYTES; b++) begin
      keep[b] = LEN_W'(b) < shift_beat.length;
      if (!keep[b]) fine_data[8*b+:8] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      shift_valid  <= 1'b0;
      out_valid    <= 1'b0;
      packet_error <= 1'b0;
    end else if (advance) begin
      read_valid  <= issue;
      shift_valid <= read_valid;
      out_valid   <= shift_valid;
      if (shift_valid) packet_error <= !shift_beat.last && (packet_error || shift_error);
    end
  end

  // Correct and make the coarse shift in one stage, the fine shift and mask in the next
  always_ff @(posedge clk) begin
    if (advance) begin
      read_beat    <= beat;
      shift_beat   <= read_beat;
      shift_error  <= |word_uncorrectable;
      shift_data   <= corrected_data >> (128 * read_beat.rotate[7:4]);
      m_axis_tdata <= fine_data;
      m_axis_tkeep <= keep;
      m_axis_tlast <= shift_beat.last;
      m_axis_tuser <= {shift_beat.last && (packet_error || shift_error), shift_beat.tuser[30:0]};
    end
  end

  // Hold tvalid low from the moment rst_n falls. The synchronous reset clears out_valid only at
  // the next edge, and before the first edge after power-up out_valid holds any value.
  assign m_axis_tvalid = out_valid && rst_n;

  assign tx_packet = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  // A packet marked in error is discarded by the receiver, so it counts as a drop
  assign ecc_drop = skip || (tx_packet && m_axis_tuser[31]);

endmodule
