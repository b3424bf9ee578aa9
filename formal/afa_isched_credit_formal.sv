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
    input logic [        VOQ_IW-1:0] lookup_voq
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
  // Show a credit taken up to the bound, a forfeit and a cell of another session ignored
  logic [COUNT_W-1:0] watched_usable;
  logic watched_event;

  assign watched_usable = cevt.credit - cevt.forfeited;
  assign watched_event  = cevt.valid && (cevt.voq == u_bound_check.watched);

  c_credit_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      watched_event && (watched_usable == u_bound_check.enqueued[0] + COUNT_W'(31)));

  c_forfeit_applied :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_credit.stage1_forfeit_apply && (VOQ_W'(u_credit.stage1_voq) == u_bound_check.watched));

  c_session_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) u_credit.session_mismatch);

  // E and the grants of the destination follow the rules of the bound checker of afa_isched
  afa_isched_bound_check #(
      .SZ(SZ)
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
      .event_forfeited (cevt.forfeited)
  );
`endif

endmodule
