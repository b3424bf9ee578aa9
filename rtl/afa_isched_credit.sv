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

    // Forfeit of the credit beyond E, cancelled by an enqueue of the VOQ
    input logic               forfeit_valid,
    input logic [ VOQ_IW-1:0] forfeit_voq,
    input logic [COUNT_W-1:0] forfeit_enqueued,
    input logic               enqueue_valid,
    input logic [ VOQ_IW-1:0] enqueue_voq,

    // Second read port for the start pipeline
    input  logic               lookup_read,
    input  logic [ VOQ_IW-1:0] lookup_voq,
    output logic [COUNT_W-1:0] lookup_credit,

    // Write of the previous cycle, C less the forfeited units, for readers that bypass the RAM
    output logic               last_write_valid,
    output logic [ VOQ_IW-1:0] last_write_voq,
    output logic [COUNT_W-1:0] last_write_credit,

    output logic               wake_valid,
    output logic [ VOQ_IW-1:0] wake_voq,
    output logic               accepted,
    output logic               ignored,
    output logic               session_mismatch,
    output logic               forfeit_applied,
    output logic               forfeit_cancelled,
    output logic [COUNT_W-1:0] forfeit_units
);

  localparam int unsigned ENTRIES = 8;

  // C and the forfeited total F, as kept by the lane
  typedef struct packed {
    logic [COUNT_W-1:0] credit;
    logic [COUNT_W-1:0] forfeited;
  } lane_entry_t;

  // Held credit cell
  logic held;
  afa_credit_entry_t [ENTRIES-1:0] held_entry;
  logic [ENTRIES-1:0] held_pending;
  logic held_last;
  logic held_session_ok;

  // Flush waiting for the lane
  logic flush_held;
  logic [VOQ_IW-1:0] flush_held_voq;
  logic [COUNT_W-1:0] flush_held_enqueued;

  // Enqueue of the previous cycle
  logic enqueue_last_valid;
  logic [VOQ_IW-1:0] enqueue_last_voq;

  // Lane stage 0
  logic entry_found;
  logic [$clog2(ENTRIES)-1:0] entry_index;
  logic stage0_valid;
  logic stage0_entry;
  logic stage0_flush;
  logic stage0_forfeit;
  logic stage0_cancel;
  logic stage0_take;
  logic [VOQ_IW-1:0] stage0_voq;
  logic [COUNT_W-1:0] stage0_value;

  // Lane stage 1
  logic stage1_valid;
  logic stage1_flush;
  logic stage1_forfeit;
  logic stage1_cancel;
  logic stage1_take;
  logic [VOQ_IW-1:0] stage1_voq;
  logic [COUNT_W-1:0] stage1_value;
  lane_entry_t stage1_ram;
  lane_entry_t stage1_old;
  logic [COUNT_W-1:0] stage1_usable;
  logic [COUNT_W-1:0] stage1_flush_target;
  logic [COUNT_W-1:0] stage1_accept_usable;
  logic [COUNT_W-1:0] stage1_surplus;
  logic [COUNT_W-1:0] stage1_behind;
  logic stage1_has_surplus;
  logic stage1_raise;
  logic stage1_write;
  lane_entry_t stage1_new;
  logic [COUNT_W-1:0] stage1_new_usable;
  logic stage1_accept;
  logic stage1_forfeit_apply;
  lane_entry_t last_write_entry;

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
    end else if (stage0_entry) begin
      held_pending[entry_index] <= 1'b0;
      if ((held_pending & ~(ENTRIES'(1) << entry_index)) == '0) held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (credit_rx.valid && credit_rx.ready) held_entry <= rx_payload.entry;
  end

  assign held_last = stage0_entry && ((held_pending & ~(ENTRIES'(1) << entry_index)) == '0);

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

  // Remember the last enqueue, it may fall between the read of E and the forfeit
  always_ff @(posedge clk) begin
    if (!rst_n) enqueue_last_valid <= 1'b0;
    else enqueue_last_valid <= enqueue_valid;
  end

  always_ff @(posedge clk) enqueue_last_voq <= enqueue_voq;

  // Forfeits go first so they are written two cycles after the decision, then the rare flushes
  always_comb begin
    stage0_forfeit = forfeit_valid;
    stage0_flush = !forfeit_valid && flush_held;
    stage0_entry = !forfeit_valid && !flush_held && held && entry_found;
    stage0_valid = forfeit_valid || flush_held || (held && entry_found);
    stage0_cancel = (enqueue_valid && enqueue_voq == forfeit_voq)
        || (enqueue_last_valid && enqueue_last_voq == forfeit_voq);
    if (forfeit_valid) begin
      stage0_voq   = forfeit_voq;
      stage0_value = forfeit_enqueued;
      stage0_take  = 1'b1;
    end else if (flush_held) begin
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
      stage1_valid   <= 1'b0;
      stage1_flush   <= 1'b0;
      stage1_forfeit <= 1'b0;
      stage1_take    <= 1'b0;
    end else begin
      stage1_valid   <= stage0_valid;
      stage1_flush   <= stage0_flush;
      stage1_forfeit <= stage0_forfeit;
      stage1_take    <= stage0_take;
    end
  end

  always_ff @(posedge clk) begin
    stage1_voq <= stage0_voq;
    stage1_value <= stage0_value;
    stage1_cancel <= stage0_cancel;
  end

  // Keep C with F for the lane, and C - F for the start pipeline
  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH($bits(lane_entry_t)),
      .COLLISION("DISCARD")
  ) u_credit_lane (
      .clk  (clk),
      .read (stage0_valid),
      .raddr(stage0_voq),
      .rdata(stage1_ram),
      .write(stage1_write),
      .waddr(stage1_voq),
      .wdata(stage1_new)
  );

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(COUNT_W),
      .COLLISION("DISCARD")
  ) u_credit_lookup (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(stage1_write),
      .waddr(stage1_voq),
      .wdata(stage1_new_usable)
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
    if (last_write_valid && last_write_voq == stage1_voq) stage1_old = last_write_entry;
    else if (lane_written) stage1_old = stage1_ram;
    else stage1_old = '0;
  end

  // Work out every candidate value side by side, each within one adder of the bypass
  assign stage1_usable = stage1_old.credit - stage1_old.forfeited;
  assign stage1_flush_target = stage1_value + stage1_old.forfeited;
  assign stage1_accept_usable = stage1_value - stage1_old.forfeited;
  assign stage1_surplus = stage1_old.credit - stage1_old.forfeited - stage1_value;
  assign stage1_behind = stage1_value + stage1_old.forfeited - stage1_old.credit;
  assign stage1_has_surplus = stage1_surplus != '0 && !stage1_surplus[COUNT_W-1];
  assign stage1_raise = stage1_behind != '0 && !stage1_behind[COUNT_W-1];

  // Apply a newer G, raise C to E + F on a flush, or forfeit the credit beyond E
  always_comb begin
    stage1_accept = stage1_valid && !stage1_flush && !stage1_forfeit && stage1_take &&
        count_newer(stage1_value, stage1_old.credit);
    stage1_forfeit_apply = stage1_valid && stage1_forfeit && !stage1_cancel
        && !(enqueue_valid && enqueue_voq == stage1_voq) && stage1_has_surplus;
    stage1_write = stage1_accept || stage1_forfeit_apply || (stage1_valid && stage1_flush);
    stage1_new = stage1_old;
    stage1_new_usable = stage1_usable;
    if (stage1_accept) begin
      stage1_new.credit = stage1_value;
      stage1_new_usable = stage1_accept_usable;
    end
    if (stage1_flush && stage1_raise) begin
      stage1_new.credit = stage1_flush_target;
      stage1_new_usable = stage1_value;
    end
    if (stage1_forfeit_apply) begin
      stage1_new.forfeited = stage1_old.credit - stage1_value;
      stage1_new_usable = stage1_value;
    end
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
      forfeit_applied <= 1'b0;
      forfeit_cancelled <= 1'b0;
    end else begin
      last_write_valid <= stage1_write;
      cevt.valid <= stage1_write;
      cevt.flushed <= stage1_flush;
      wake_valid <= stage1_accept;
      accepted <= stage1_accept;
      ignored <= stage1_valid && !stage1_flush && !stage1_forfeit && !stage1_accept;
      session_mismatch <= stage0_entry && !held_session_ok;
      forfeit_applied <= stage1_forfeit_apply;
      forfeit_cancelled <= stage1_valid && stage1_forfeit && !stage1_forfeit_apply
          && stage1_has_surplus;
    end
  end

  always_ff @(posedge clk) begin
    last_write_voq <= stage1_voq;
    last_write_entry <= stage1_new;
    last_write_credit <= stage1_new_usable;
    cevt.voq <= VOQ_W'(stage1_voq);
    cevt.credit <= stage1_new.credit;
    cevt.forfeited <= stage1_new.forfeited;
    forfeit_units <= stage1_surplus;
    wake_voq <= stage1_voq;
  end

endmodule
