// Ingress credit intake

module afa_isched_credit
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ     = SIZE_FULL,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic clk,
    input logic rst_n,
    input logic [SESSION_W-1:0] session,

    afa_ctl_if.sink credit_rx,
    afa_cevt_if.source cevt,

    // Flush of one VOQ, C is raised to E when behind it
    input logic               flush_valid,
    input logic [ VOQ_IW-1:0] flush_voq,
    input logic [COUNT_W-1:0] flush_enqueued,

    // Second read port for the start pipeline
    input  logic               lookup_read,
    input  logic [ VOQ_IW-1:0] lookup_voq,
    output logic [COUNT_W-1:0] lookup_credit,

    // Write of the previous cycle, for readers that bypass the RAM
    output logic               last_write_valid,
    output logic [ VOQ_IW-1:0] last_write_voq,
    output logic [COUNT_W-1:0] last_write_credit,

    output logic              wake_valid,
    output logic [VOQ_IW-1:0] wake_voq,
    output logic              accepted,
    output logic              ignored,
    output logic              session_mismatch
);

  localparam int unsigned ENTRIES = 8;

  // Held credit cell
  logic held;
  afa_credit_entry_t [ENTRIES-1:0] held_entry;
  logic [ENTRIES-1:0] held_pending;
  logic held_session_ok;
  logic held_last;

  // Flush waiting for the lane
  logic flush_held;
  logic [VOQ_IW-1:0] flush_held_voq;
  logic [COUNT_W-1:0] flush_held_enqueued;

  // Lane stage 0
  logic entry_found;
  logic [$clog2(ENTRIES)-1:0] entry_index;
  logic stage0_valid;
  logic stage0_flush;
  logic stage0_take;
  logic [VOQ_IW-1:0] stage0_voq;
  logic [COUNT_W-1:0] stage0_value;

  // Lane stage 1
  logic stage1_valid;
  logic stage1_flush;
  logic stage1_take;
  logic [VOQ_IW-1:0] stage1_voq;
  logic [COUNT_W-1:0] stage1_value;
  logic [COUNT_W-1:0] stage1_ram_credit;
  logic [COUNT_W-1:0] stage1_old_credit;
  logic stage1_write;
  logic [COUNT_W-1:0] stage1_new_credit;
  logic stage1_accept;

  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved payload bits are ignored
  afa_credit_payload_t rx_payload;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM contents are unknown after reset, so entries never written read as zero
  logic [SZ.voqs-1:0] written;
  logic lane_written;
  logic lookup_written;
  logic [COUNT_W-1:0] lookup_rdata;

  assign rx_payload = afa_credit_payload_t'(credit_rx.payload[CTRL_PAYLOAD_W-1:0]);
  assign credit_rx.ready = rst_n && (!held || held_last);

  // Accept the next cell in the cycle the last entry of the held one enters the lane, so a cell
  // of one entry costs one cycle and credit cells never wait behind a bubble at the link head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_pending <= '0;
      held_session_ok <= 1'b0;
    end else if (credit_rx.valid && credit_rx.ready) begin
      held <= |rx_payload.valid;
      held_pending <= rx_payload.valid;
      held_session_ok <= (rx_payload.session == session);
    end else if (stage0_valid && !stage0_flush) begin
      held_pending[entry_index] <= 1'b0;
      if ((held_pending & ~(ENTRIES'(1) << entry_index)) == '0) held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (credit_rx.valid && credit_rx.ready) held_entry <= rx_payload.entry;
  end

  // Hold a flush until the lane takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_held <= 1'b0;
    end else if (flush_valid) begin
      flush_held <= 1'b1;
    end else if (stage0_flush) begin
      flush_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_valid) begin
      flush_held_voq <= flush_voq;
      flush_held_enqueued <= flush_enqueued;
    end
  end

  // Pick the lowest pending entry
  always_comb begin
    entry_found = 1'b0;
    entry_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (held_pending[i]) begin
        entry_found = 1'b1;
        entry_index = $clog2(ENTRIES)'(i);
      end
    end
  end

  assign held_last = held && !flush_held && entry_found
      && ((held_pending & ~(ENTRIES'(1) << entry_index)) == '0);

  // Flushes go first, they are rare
  always_comb begin
    stage0_flush = flush_held;
    stage0_valid = flush_held || (held && entry_found);
    if (flush_held) begin
      stage0_voq   = flush_held_voq;
      stage0_value = flush_held_enqueued;
      stage0_take  = 1'b1;
    end else begin
      stage0_voq   = VOQ_IW'(held_entry[entry_index].voq);
      stage0_value = held_entry[entry_index].granted;
      stage0_take  = held_session_ok && (32'(held_entry[entry_index].voq) < SZ.voqs);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_flush <= 1'b0;
      stage1_take  <= 1'b0;
    end else begin
      stage1_valid <= stage0_valid;
      stage1_flush <= stage0_flush;
      stage1_take  <= stage0_take;
    end
  end

  always_ff @(posedge clk) begin
    stage1_voq   <= stage0_voq;
    stage1_value <= stage0_value;
  end

  // Keep C, one copy per reader
  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(COUNT_W)
  ) u_credit_lane (
      .clk  (clk),
      .read (stage0_valid),
      .raddr(stage0_voq),
      .rdata(stage1_ram_credit),
      .write(stage1_write),
      .waddr(stage1_voq),
      .wdata(stage1_new_credit)
  );

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(COUNT_W)
  ) u_credit_lookup (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(stage1_write),
      .waddr(stage1_voq),
      .wdata(stage1_new_credit)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (stage1_write) written[stage1_voq] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    lane_written   <= written[stage0_voq];
    lookup_written <= written[lookup_voq];
  end

  assign lookup_credit = lookup_written ? lookup_rdata : '0;

  // Bypass the write of the previous cycle
  always_comb begin
    if (last_write_valid && last_write_voq == stage1_voq) stage1_old_credit = last_write_credit;
    else if (lane_written) stage1_old_credit = stage1_ram_credit;
    else stage1_old_credit = '0;
  end

  // Apply a newer G, or raise C to E on a flush
  always_comb begin
    stage1_accept = stage1_valid && !stage1_flush && stage1_take &&
        count_newer(stage1_value, stage1_old_credit);
    stage1_write = stage1_accept || (stage1_valid && stage1_flush);
    if (stage1_flush && !count_newer(stage1_value, stage1_old_credit))
      stage1_new_credit = stage1_old_credit;
    else stage1_new_credit = stage1_value;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write_valid <= 1'b0;
      cevt.valid <= 1'b0;
      cevt.flushed <= 1'b0;
      wake_valid <= 1'b0;
      accepted <= 1'b0;
      ignored <= 1'b0;
      session_mismatch <= 1'b0;
    end else begin
      last_write_valid <= stage1_write;
      cevt.valid <= stage1_write;
      cevt.flushed <= stage1_flush;
      wake_valid <= stage1_accept;
      accepted <= stage1_accept;
      ignored <= stage1_valid && !stage1_flush && !stage1_accept;
      session_mismatch <= stage0_valid && !stage0_flush && !held_session_ok;
    end
  end

  always_ff @(posedge clk) begin
    last_write_voq <= stage1_voq;
    last_write_credit <= stage1_new_credit;
    cevt.voq <= VOQ_W'(stage1_voq);
    cevt.credit <= stage1_new_credit;
    wake_voq <= stage1_voq;
  end

endmodule
