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

endmodule
