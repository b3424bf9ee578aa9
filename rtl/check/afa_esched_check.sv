// Egress credit scheduler checker

module afa_esched_check
  import afa_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      running,
    input logic                      credit_valid,
    input logic                      credit_ready,
    input logic [        WORD_W-1:0] credit_header,
    input logic [CTRL_PAYLOAD_W-1:0] credit_payload,
    input logic                      apply_valid,
    input logic                      grant_valid,
    input logic                      pick_valid,
    input logic                      status_accept
);

  // Credit cells hold still under backpressure
  a_credit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid && !credit_ready |=> credit_valid && $stable(
      credit_header
  ) && $stable(
      credit_payload
  ));

  // No credit cell starts while the adapter is not running
  a_credit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !running && !credit_valid |=> !credit_valid);

  // A status update and a grant update never share the flow banks
  a_bank_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(apply_valid && grant_valid));

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && status_accept));

endmodule

bind afa_esched afa_esched_check u_esched_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (cfg.running),
    .credit_valid  (credit_tx.valid),
    .credit_ready  (credit_tx.ready),
    .credit_header (credit_tx.header),
    .credit_payload(credit_tx.payload),
    .apply_valid   (u_flow.apply_valid),
    .grant_valid   (u_flow.grant_valid),
    .pick_valid    (pick_valid),
    .status_accept (status_valid && status_ready)
);
