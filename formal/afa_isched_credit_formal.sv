// Credit intake proof harness

module afa_isched_credit_formal
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_SMALL,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [     SESSION_W-1:0] session,
    input logic                      cell_valid,
    input logic [CTRL_PAYLOAD_W-1:0] cell_payload,
    input logic                      flush_valid,
    input logic [        VOQ_IW-1:0] flush_voq,
    input logic [       COUNT_W-1:0] flush_enqueued,
    input logic                      forfeit_valid,
    input logic [        VOQ_IW-1:0] forfeit_voq,
    input logic [       COUNT_W-1:0] forfeit_enqueued,
    input logic                      enqueue_valid,
    input logic [        VOQ_IW-1:0] enqueue_voq,
    input logic [       COUNT_W-1:0] enqueue_count,
    input logic                      lookup_read,
    input logic [        VOQ_IW-1:0] lookup_voq,
    input logic                      dequeue_valid,
    input logic [       COUNT_W-1:0] dequeue_count,
    input logic [               7:0] start_units
);

  afa_ctl_if credit_rx ();
  afa_cevt_if cevt ();

  assign credit_rx.valid   = cell_valid;
  assign credit_rx.payload = cell_payload;
  assign credit_rx.header  = '0;
  assign credit_rx.link    = '0;

  afa_isched_credit #(
      .SZ(SZ)
  ) u_credit (
      .clk              (clk),
      .rst_n            (rst_n),
      .session          (session),
      .credit_rx        (credit_rx),
      .cevt             (cevt),
      .flush_valid      (flush_valid),
      .flush_voq        (flush_voq),
      .flush_enqueued   (flush_enqueued),
      .forfeit_valid    (forfeit_valid),
      .forfeit_voq      (forfeit_voq),
      .forfeit_enqueued (forfeit_enqueued),
      .enqueue_valid    (enqueue_valid),
      .enqueue_voq      (enqueue_voq),
      .lookup_read      (lookup_read),
      .lookup_voq       (lookup_voq),
      .lookup_credit    (),
      .last_write_valid (),
      .last_write_voq   (),
      .last_write_credit(),
      .wake_valid       (),
      .wake_voq         (),
      .accepted         (),
      .ignored          (),
      .session_mismatch (),
      .forfeit_applied  (),
      .forfeit_cancelled(),
      .forfeit_units    ()
  );

`ifdef BOUND
  // Packets of at most 4 units, so that the overdraft bound can be reached within the depth
  localparam int unsigned PACKET_UNITS = 4;
  localparam logic [COUNT_W-1:0] CELL_UNITS_MAX = COUNT_W'(7);

  logic [COUNT_W-1:0] watched_usable;
  logic watched_event;
  logic [COUNT_W-1:0] watched_enqueued;
  logic [COUNT_W-1:0] watched_dequeued;
  logic [COUNT_W-1:0] usable_now;
  logic [COUNT_W-1:0] enqueued_last;
  logic [COUNT_W-1:0] packet_end;
  logic packet_open;
  logic start;
  logic forfeit_watched;

  function automatic logic at_or_below(input logic [COUNT_W-1:0] count,
                                       input logic [COUNT_W-1:0] limit);
    return COUNT_W'(limit - count) < COUNT_W'(1 << (COUNT_W - 2));
  endfunction

  assign watched_usable = cevt.credit - cevt.forfeited;
  assign watched_event = cevt.valid && (cevt.voq == u_bound_check.watched);
  assign watched_enqueued = u_bound_check.enqueued[0];
  assign watched_dequeued = u_bound_check.dequeued[0];
  assign forfeit_watched = forfeit_valid && (VOQ_W'(forfeit_voq) == u_bound_check.watched);

  // Read C - F as the start pipeline does, with the credit lane's write of the previous cycle
  assign usable_now = watched_event ? watched_usable : u_bound_check.usable[0];

  // Dequeue the followed VOQ as the start rule allows. A packet starts only while C - F is above
  // Q, and its cells, of 1 to 7 units each, run to its end whatever the credit.
  assign packet_open = watched_dequeued != packet_end;
  assign start = dequeue_valid && !packet_open;

  always_ff @(posedge clk) begin
    if (!rst_n) packet_end <= '0;
    else if (start) packet_end <= watched_dequeued + COUNT_W'(start_units);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) enqueued_last <= '0;
    else enqueued_last <= watched_enqueued;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dequeue_valid) begin
        assume (count_newer(dequeue_count, watched_dequeued));
        assume (at_or_below(dequeue_count, watched_dequeued + CELL_UNITS_MAX));
        assume (at_or_below(dequeue_count, watched_enqueued));
      end
      if (start) begin
        assume (count_newer(usable_now, watched_dequeued));
        assume (start_units != '0 && 32'(start_units) <= PACKET_UNITS);
        assume (at_or_below(dequeue_count, watched_dequeued + COUNT_W'(start_units)));
      end
      if (dequeue_valid && packet_open) assume (at_or_below(dequeue_count, packet_end));

      // Forfeit with the E read in the cycle before the request, when no packet is open there
      if (forfeit_watched) begin
        assume (forfeit_enqueued == enqueued_last);
        assume (at_or_below(packet_end, forfeit_enqueued));
      end
    end
  end

  // Show a credit taken up to the bound, a forfeit and a cell of another session ignored, an
  // overdraft up to its bound and a forfeit applied while a packet is open
  c_credit_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      watched_event && (watched_usable == u_bound_check.enqueued[0] + COUNT_W'(31)));

  c_forfeit_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_credit.stage1_forfeit_apply && (VOQ_W'(u_credit.stage1_voq) == u_bound_check.watched));

  c_session_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) u_credit.session_mismatch);

  c_overdraft_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      dequeue_valid && u_bound_check.dequeue_ours
      && (dequeue_count == usable_now + COUNT_W'(PACKET_UNITS - 1)));

  c_forfeit_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_credit.stage1_forfeit_apply && (VOQ_W'(u_credit.stage1_voq) == u_bound_check.watched)
      && packet_open);

  // E and the grants of the destination follow the rules of the bound checker of afa_isched
  afa_isched_bound_check #(
      .SZ          (SZ),
      .PACKET_UNITS(PACKET_UNITS)
  ) u_bound_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .session         (session),
      .cell_valid      (credit_rx.valid),
      .cell_ready      (credit_rx.ready),
      .cell_payload    (cell_payload),
      .enqueue_valid   (enqueue_valid),
      .enqueue_voq     (VOQ_W'(enqueue_voq)),
      .enqueue_count   (enqueue_count),
      .forfeit_valid   (forfeit_valid),
      .forfeit_voq     (VOQ_W'(forfeit_voq)),
      .forfeit_enqueued(forfeit_enqueued),
      .flush_valid     (flush_valid),
      .flush_voq       (flush_voq),
      .flush_enqueued  (flush_enqueued),
      .event_valid     (cevt.valid),
      .event_voq       (cevt.voq),
      .event_credit    (cevt.credit),
      .event_forfeited (cevt.forfeited),
      .event_flushed   (cevt.flushed),
      .dequeue_valid   (dequeue_valid),
      .dequeue_voq     (VOQ_IW'(u_bound_check.watched)),
      .dequeue_count   (dequeue_count)
  );
`endif

endmodule
