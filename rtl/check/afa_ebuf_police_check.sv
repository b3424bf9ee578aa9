// Egress admission checker

module afa_ebuf_police_check
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter int unsigned SOURCES   = 16,
    parameter int unsigned SOURCE_W  = 4,
    parameter int unsigned BALANCE_W = 18,
    parameter int unsigned UNITS_W   = 6,
    parameter int          CEILING   = 2048,
    parameter int          FLOOR     = -131072
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          accept,
    input logic                          refuse,
    input logic                          debit,
    input afa_rel_op_e                   upstream_op,
    input logic                          upstream_mcast,
    input logic                          upstream_sop,
    input logic                          upstream_has_buffer,
    input logic        [     EBUF_W-1:0] upstream_buffer,
    input afa_rel_op_e                   downstream_op,
    input logic                          downstream_has_buffer,
    input logic        [     EBUF_W-1:0] downstream_buffer,
    input logic                          grant_valid,
    input logic        [    UNITS_W-1:0] grant_units,
    input logic                          police_drop,
    input logic        [   SOURCE_W-1:0] source,
    input logic        [ALLOWANCE_W-1:0] allowance,
    input logic signed [  BALANCE_W-1:0] balance              [SOURCES]
);


  // Only a unicast start is refused, and it leaves as an abort that frees its own cell
  a_refuse_unicast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> upstream_op == REL_DELIVER && upstream_sop && !upstream_mcast);

  a_refuse_as_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> downstream_op == REL_ABORT && downstream_has_buffer &&
        downstream_buffer == upstream_buffer);

  a_pass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !refuse |-> downstream_op == upstream_op && downstream_has_buffer == upstream_has_buffer &&
        downstream_buffer == upstream_buffer);

  // A refused cell is never charged to its source
  a_refuse_not_debited :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |-> !debit);

  // Count every refusal exactly once
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) accept && refuse |=> police_drop);

  a_drop_has_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) police_drop |-> $past(accept && refuse));

  // A grant adds a whole credit or the cut part of one
  a_grant_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> grant_units != '0 && 32'(grant_units) <= CREDIT_UNITS);

  // A source is refused only on a balance beyond its allowance in the cycle before
  logic signed [BALANCE_W-1:0] balance_last[SOURCES];
  int allowance_last;
  int seen_balance;

  always_ff @(posedge clk) begin
    balance_last   <= balance;
    allowance_last <= int'(allowance);
  end

  assign seen_balance = int'(balance_last[source]);

  a_refuse_over_allowance :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |-> seen_balance < -allowance_last);

  // Every balance stays inside the clamped range
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    a_balance_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(balance[s]) <= CEILING && int'(balance[s]) >= FLOOR);
  end

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) accept && refuse);

  c_refused_context_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && !upstream_sop && upstream_op == REL_DELIVER && !upstream_mcast && !debit);

endmodule

bind afa_ebuf_police afa_ebuf_police_check #(
    .SOURCES  (SOURCES),
    .SOURCE_W (SOURCE_W),
    .BALANCE_W(BALANCE_W),
    .UNITS_W  (UNITS_W),
    .CEILING  (int'(CEILING)),
    .FLOOR    (int'(FLOOR))
) u_police_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .accept               (accept),
    .refuse               (refuse),
    .debit                (debit),
    .upstream_op          (upstream.op),
    .upstream_mcast       (upstream.meta.mcast),
    .upstream_sop         (upstream.meta.sop),
    .upstream_has_buffer  (upstream.has_buffer),
    .upstream_buffer      (upstream.buffer),
    .downstream_op        (downstream.op),
    .downstream_has_buffer(downstream.has_buffer),
    .downstream_buffer    (downstream.buffer),
    .grant_valid          (grant.valid),
    .grant_units          (grant.amount),
    .police_drop          (police_drop),
    .source               (source),
    .allowance            (allowance),
    .balance              (balance)
);
