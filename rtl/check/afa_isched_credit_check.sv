// Ingress credit intake checker

module afa_isched_credit_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [SESSION_W-1:0] session,
    input logic                 cell_valid,
    input logic                 cell_ready,
    input logic [SESSION_W-1:0] cell_session,
    input logic                 entry_taken,
    input logic                 event_valid,
    input logic [    VOQ_W-1:0] event_voq,
    input logic [  COUNT_W-1:0] event_credit,
    input logic                 accepted
);

  logic cell_foreign;
  logic [1:0] foreign_entry;
  logic [COUNT_W-1:0] credit_seen[SZ.voqs];
  logic [SZ.voqs-1:0] credit_known;
  logic event_in_range;
  logic credit_backward;

  // Mark the entries of a cell from another session on their way down the lane
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_foreign  <= 1'b0;
      foreign_entry <= '0;
    end else begin
      if (cell_valid && cell_ready) cell_foreign <= cell_session != session;
      foreign_entry <= {foreign_entry[0], entry_taken && cell_foreign};
    end
  end

  // Remember the last C of every VOQ
  assign event_in_range = 32'(event_voq) < SZ.voqs;
  assign credit_backward = event_valid && event_in_range && credit_known[VOQ_IW'(event_voq)]
      && count_newer(
      credit_seen[VOQ_IW'(event_voq)], event_credit
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_known <= '0;
    end else if (event_valid && event_in_range) begin
      credit_known[VOQ_IW'(event_voq)] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (event_valid && event_in_range) credit_seen[VOQ_IW'(event_voq)] <= event_credit;
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Start in reset, with a session that holds while the core runs
  always_ff @(posedge clk) begin
    if (!started) assume (!rst_n);
    if (started && rst_n) assume (session == $past(session));
  end

  // Grant nothing from another session, and never move C backwards
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (foreign_entry[1]) assert (!accepted && !event_valid);
      assert (!event_valid || event_in_range);
      assert (!credit_backward);
    end
  end
`else
  a_foreign_session_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      foreign_entry[1] |-> !accepted && !event_valid)
  else $error("credit of another session changed C of VOQ %0d", event_voq);

  a_event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> event_in_range)
  else $error("credit event for VOQ %0d beyond the table", event_voq);

  a_credit_forward :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_backward)
  else $error("C of VOQ %0d moved back to %0h", event_voq, event_credit);
`endif

endmodule

bind afa_isched_credit afa_isched_credit_check #(
    .SZ(SZ)
) u_credit_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .session     (session),
    .cell_valid  (credit_rx.valid),
    .cell_ready  (credit_rx.ready),
    .cell_session(rx_payload.session),
    .entry_taken (stage0_entry),
    .event_valid (cevt.valid),
    .event_voq   (cevt.voq),
    .event_credit(cevt.credit),
    .accepted    (accepted)
);
