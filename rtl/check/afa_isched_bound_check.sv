// Ingress credit bound checker

module afa_isched_bound_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    parameter int unsigned PACKET_UNITS = MAX_PKT_UNITS,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [     SESSION_W-1:0] session,
    input logic                      cell_valid,
    input logic                      cell_ready,
    input logic [CTRL_PAYLOAD_W-1:0] cell_payload,
    input logic                      enqueue_valid,
    input logic [         VOQ_W-1:0] enqueue_voq,
    input logic [       COUNT_W-1:0] enqueue_count,
    input logic                      forfeit_valid,
    input logic [         VOQ_W-1:0] forfeit_voq,
    input logic [       COUNT_W-1:0] forfeit_enqueued,
    input logic                      flush_valid,
    input logic [        VOQ_IW-1:0] flush_voq,
    input logic [       COUNT_W-1:0] flush_enqueued,
    input logic                      event_valid,
    input logic [         VOQ_W-1:0] event_voq,
    input logic [       COUNT_W-1:0] event_credit,
    input logic [       COUNT_W-1:0] event_forfeited,
    input logic                      event_flushed,
    input logic                      dequeue_valid,
    input logic [        VOQ_IW-1:0] dequeue_voq,
    input logic [       COUNT_W-1:0] dequeue_count
);

  // A grant stays within 31 units of R, and R never passes the E + F of a status
  localparam logic [COUNT_W-1:0] GRANT_AHEAD = COUNT_W'(31);
  localparam logic [COUNT_W-1:0] CREDIT_AHEAD = COUNT_W'(32);
  localparam logic [COUNT_W-1:0] CELL_UNITS_MAX = COUNT_W'(7);
  localparam logic [COUNT_W-1:0] OVERDRAFT_MAX = COUNT_W'(PACKET_UNITS - 1);
  localparam int unsigned ENTRIES = 8;

  // At or below a limit by less than a quarter of the count space. Serial order only holds over
  // half of it, so a count far below would look newer than the limit.
  function automatic logic at_or_below(input logic [COUNT_W-1:0] count,
                                       input logic [COUNT_W-1:0] limit);
    return COUNT_W'(limit - count) < COUNT_W'(1 << (COUNT_W - 2));
  endfunction

  function automatic logic near(input logic [COUNT_W-1:0] count, input logic [COUNT_W-1:0] other);
    return at_or_below(count, other) || at_or_below(other, count);
  endfunction

  // Follow one VOQ in a proof, any of them, and every VOQ in simulation
`ifdef FORMAL
  localparam int unsigned TRACKED = 1;
`else
  localparam int unsigned TRACKED = SZ.voqs;
`endif
  localparam int unsigned TRACK_W = (TRACKED > 1) ? $clog2(TRACKED) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved payload bits are ignored
  afa_credit_payload_t payload;
  /* verilator lint_on UNUSEDSIGNAL */

  // E, F and the E of the last flush or forfeit, zero until the VOQ is first seen after reset
  logic [COUNT_W-1:0] enqueued_seen[TRACKED];
  logic [COUNT_W-1:0] forfeited_seen[TRACKED];
  logic [COUNT_W-1:0] given_seen[TRACKED];
  logic [TRACKED-1:0] enqueued_known;
  logic [TRACKED-1:0] forfeited_known;
  logic [TRACKED-1:0] given_known;
  logic [COUNT_W-1:0] enqueued[TRACKED];
  logic [COUNT_W-1:0] forfeited[TRACKED];
  logic [COUNT_W-1:0] given[TRACKED];
  logic [TRACKED-1:0] rules_kept;
  logic [TRACKED-1:0] rule_broken;
  logic [TRACKED-1:0] serial_kept;
  logic [TRACKED-1:0] serial_broken;
  logic [ENTRIES-1:0] entry_ours;
  logic [ENTRIES-1:0][TRACK_W-1:0] entry_index;
  logic [ENTRIES-1:0] entry_within;
  logic [ENTRIES-1:0] entry_near;
  logic enqueue_ours;
  logic [TRACK_W-1:0] enqueue_index;
  logic enqueue_within;
  logic forfeit_ours;
  logic [TRACK_W-1:0] forfeit_index;
  logic forfeit_within;
  logic flush_ours;
  logic [TRACK_W-1:0] flush_index;
  logic flush_within;
  logic event_ours;
  logic [TRACK_W-1:0] event_index;
  logic [COUNT_W-1:0] event_usable;
  logic event_within;

  // Q and C - F of every followed VOQ, zero until first seen, and the flushes not yet applied
  logic [COUNT_W-1:0] dequeued_seen[TRACKED];
  logic [COUNT_W-1:0] usable_seen[TRACKED];
  logic [TRACKED-1:0] dequeued_known;
  logic [TRACKED-1:0] usable_known;
  logic [TRACKED-1:0] flush_pending;
  logic [COUNT_W-1:0] dequeued[TRACKED];
  logic [COUNT_W-1:0] usable[TRACKED];
  logic dequeue_ours;
  logic [TRACK_W-1:0] dequeue_index;
  logic [COUNT_W-1:0] dequeue_usable;
  logic [COUNT_W-1:0] event_dequeued;
  logic dequeue_above;
  logic event_above;
  logic overdraft_within;

  assign payload = afa_credit_payload_t'(cell_payload);

`ifdef FORMAL
  logic [VOQ_W-1:0] watched;

  always_ff @(posedge clk) watched <= watched;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_ours[i]  = payload.entry[i].voq == watched;
      entry_index[i] = '0;
    end
  end

  assign enqueue_ours = enqueue_voq == watched;
  assign enqueue_index = '0;
  assign forfeit_ours = forfeit_voq == watched;
  assign forfeit_index = '0;
  assign flush_ours = VOQ_W'(flush_voq) == watched;
  assign flush_index = '0;
  assign event_ours = event_voq == watched;
  assign event_index = '0;
  assign dequeue_ours = VOQ_W'(dequeue_voq) == watched;
  assign dequeue_index = '0;
`else
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_ours[i]  = 32'(payload.entry[i].voq) < SZ.voqs;
      entry_index[i] = TRACK_W'(payload.entry[i].voq);
    end
  end

  assign enqueue_ours = 32'(enqueue_voq) < SZ.voqs;
  assign enqueue_index = TRACK_W'(enqueue_voq);
  assign forfeit_ours = 32'(forfeit_voq) < SZ.voqs;
  assign forfeit_index = TRACK_W'(forfeit_voq);
  assign flush_ours = 1'b1;
  assign flush_index = TRACK_W'(flush_voq);
  assign event_ours = 32'(event_voq) < SZ.voqs;
  assign event_index = TRACK_W'(event_voq);
  assign dequeue_ours = 1'b1;
  assign dequeue_index = TRACK_W'(dequeue_voq);
`endif

  // Check the rules of the callers: E moves forward by a cell at most, a flush or forfeit gives an
  // E between the last one given and the E of now, and a grant of this session is within 31 units
  // of E + F
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_within[i] = at_or_below(payload.entry[i].granted, enqueued[entry_index[i]] +
                                    forfeited[entry_index[i]] + GRANT_AHEAD);
      entry_near[i] =
          near(payload.entry[i].granted, enqueued[entry_index[i]] + forfeited[entry_index[i]]);
    end
  end

  assign enqueue_within = at_or_below(
      enqueued[enqueue_index], enqueue_count
  ) && at_or_below(
      enqueue_count, enqueued[enqueue_index] + CELL_UNITS_MAX
  );
  assign forfeit_within = at_or_below(
      given[forfeit_index], forfeit_enqueued
  ) && at_or_below(
      forfeit_enqueued, enqueued[forfeit_index]
  );
  assign flush_within = at_or_below(
      given[flush_index], flush_enqueued
  ) && at_or_below(
      flush_enqueued, enqueued[flush_index]
  );

  always_comb begin
    rule_broken   = '0;
    serial_broken = '0;
    if (cell_valid && cell_ready && (payload.session == session)) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (payload.valid[i] && entry_ours[i] && !entry_within[i]) begin
          rule_broken[entry_index[i]] = 1'b1;
        end
        if (payload.valid[i] && entry_ours[i] && !entry_near[i]) begin
          serial_broken[entry_index[i]] = 1'b1;
        end
      end
    end
    if (enqueue_valid && enqueue_ours && !enqueue_within) rule_broken[enqueue_index] = 1'b1;
    if (forfeit_valid && forfeit_ours && !forfeit_within) rule_broken[forfeit_index] = 1'b1;
    if (flush_valid && flush_ours && !flush_within) rule_broken[flush_index] = 1'b1;
  end

  // Keep E and F of every followed VOQ as the request path sees them
  always_comb begin
    for (int v = 0; v < TRACKED; v++) begin
      enqueued[v]  = enqueued_known[v] ? enqueued_seen[v] : '0;
      forfeited[v] = forfeited_known[v] ? forfeited_seen[v] : '0;
      given[v]     = given_known[v] ? given_seen[v] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueued_known <= '0;
      forfeited_known <= '0;
      given_known <= '0;
      rules_kept <= '1;
      serial_kept <= '1;
    end else begin
      if (enqueue_valid && enqueue_ours) enqueued_known[enqueue_index] <= 1'b1;
      if (event_valid && event_ours) forfeited_known[event_index] <= 1'b1;
      if (forfeit_valid && forfeit_ours) given_known[forfeit_index] <= 1'b1;
      if (flush_valid && flush_ours) given_known[flush_index] <= 1'b1;
      rules_kept  <= rules_kept & ~rule_broken;
      serial_kept <= serial_kept & ~serial_broken;
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_valid && enqueue_ours) enqueued_seen[enqueue_index] <= enqueue_count;
    if (event_valid && event_ours) forfeited_seen[event_index] <= event_forfeited;
    if (forfeit_valid && forfeit_ours) given_seen[forfeit_index] <= forfeit_enqueued;
    if (flush_valid && flush_ours) given_seen[flush_index] <= flush_enqueued;
  end

  // C - Q stays at most (E - Q) + 32, with C and Q both taken less F
  assign event_usable = event_credit - event_forfeited;
  assign event_within = !count_newer(event_usable, enqueued[event_index] + CREDIT_AHEAD);

  // Keep Q and C - F of every followed VOQ as the start rule sees them
  always_comb begin
    for (int v = 0; v < TRACKED; v++) begin
      dequeued[v] = dequeued_known[v] ? dequeued_seen[v] : '0;
      usable[v]   = usable_known[v] ? usable_seen[v] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dequeued_known <= '0;
      usable_known   <= '0;
      flush_pending  <= '0;
    end else begin
      if (dequeue_valid && dequeue_ours) dequeued_known[dequeue_index] <= 1'b1;
      if (event_valid && event_ours) usable_known[event_index] <= 1'b1;
      if (event_valid && event_ours && event_flushed) flush_pending[event_index] <= 1'b0;
      if (flush_valid && flush_ours) flush_pending[flush_index] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dequeue_valid && dequeue_ours) dequeued_seen[dequeue_index] <= dequeue_count;
    if (event_valid && event_ours) usable_seen[event_index] <= event_usable;
  end

  // Q - (C - F) stays below a maximum packet, checked on every new Q and every new C - F. A flush
  // sets Q to E at once and C - F a few cycles later, so a VOQ is not checked in between. A VOQ
  // that was granted a quarter of the count space away from its E + F is not checked either,
  // because Q and C - F are then too far apart for serial order.
  always_comb begin
    dequeue_usable = usable[dequeue_index];
    if (event_valid && event_ours && event_index == dequeue_index) dequeue_usable = event_usable;
    event_dequeued = dequeued[event_index];
    if (dequeue_valid && dequeue_ours && dequeue_index == event_index) begin
      event_dequeued = dequeue_count;
    end
    dequeue_above = count_newer(dequeue_count, dequeue_usable + OVERDRAFT_MAX);
    event_above = count_newer(event_dequeued, event_usable + OVERDRAFT_MAX);
    overdraft_within = 1'b1;
    if (dequeue_valid && dequeue_ours && serial_kept[dequeue_index] && !flush_pending[dequeue_index]
        && dequeue_above) begin
      overdraft_within = 1'b0;
    end
    if (event_valid && event_ours && serial_kept[event_index] && !flush_pending[event_index]
        && event_above) begin
      overdraft_within = 1'b0;
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assume (rule_broken == '0);
      if (event_valid && event_ours) assert (event_within);
      assert (overdraft_within);
    end
  end
`else
  // A testbench may grant beyond the request, so the bound is checked only on the VOQs whose
  // callers kept their rules since reset
  a_credit_within_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && event_ours && rules_kept[event_index] |-> event_within)
  else
    $error(
        "C - F of VOQ %0d is %0h, more than 32 units beyond E %0h",
        event_voq,
        event_usable,
        enqueued[event_index]
    );

  a_overdraft_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n) overdraft_within)
  else
    $error(
        "Q - (C - F) of VOQ %0d is %0d units or more",
        dequeue_valid ? VOQ_W'(dequeue_voq) : event_voq,
        PACKET_UNITS
    );
`endif

endmodule

// The credit intake proof holds the checker in its harness, without afa_isched
`ifndef FORMAL
bind afa_isched afa_isched_bound_check #(
    .SZ(SZ)
) u_bound_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .session         (cfg.session),
    .cell_valid      (credit_rx.valid),
    .cell_ready      (credit_rx.ready),
    .cell_payload    (credit_rx.payload),
    .enqueue_valid   (qevt.valid && !qevt.mcast),
    .enqueue_voq     (qevt.voq),
    .enqueue_count   (qevt.enqueued),
    .forfeit_valid   (group.forfeit_valid),
    .forfeit_voq     (group.forfeit_voq),
    .forfeit_enqueued(group.forfeit_enqueued),
    .flush_valid     (flush_done_valid),
    .flush_voq       (flush_done_voq),
    .flush_enqueued  (flush_done_enqueued),
    .event_valid     (cevt.valid),
    .event_voq       (cevt.voq),
    .event_credit    (cevt.credit),
    .event_forfeited (cevt.forfeited),
    .event_flushed   (cevt.flushed),
    .dequeue_valid   (sched_write_valid),
    .dequeue_voq     (sched_write_voq),
    .dequeue_count   (sched_write_dequeued)
);
`endif
