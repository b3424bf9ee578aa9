// Egress admission checker

module afa_ebuf_police_check
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter int unsigned BALANCE_W = 26
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        leave,
    input logic                        checked,
    input logic                        refuse,
    input logic                        counted,
    input logic                        armed_flow,
    input afa_rel_op_e                 s2_op,
    input logic                        s2_mcast,
    input logic                        s2_sop,
    input logic                        s2_has_buffer,
    input logic        [   EBUF_W-1:0] s2_buffer,
    input afa_rel_op_e                 downstream_op,
    input logic                        downstream_has_buffer,
    input logic        [   EBUF_W-1:0] downstream_buffer,
    input logic                        grant_event,
    input logic        [          5:0] grant_units,
    input logic                        police_drop,
    input logic signed [BALANCE_W-1:0] balance,
    input logic        [  COUNT_W-1:0] total,
    input logic        [  COUNT_W-1:0] taken_after,
    input logic        [ POLICE_W-1:0] start,
    input logic        [ POLICE_W-1:0] ceiling
);

  logic signed [BALANCE_W-1:0] balance_after;

  // Only a unicast start of an armed flow is refused, and it leaves as an abort of its own cell
  a_refuse_unicast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> checked && armed_flow && s2_op == REL_DELIVER && s2_sop && !s2_mcast);

  a_refuse_as_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> downstream_op == REL_ABORT && downstream_has_buffer &&
        downstream_buffer == s2_buffer);

  a_pass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    !refuse |-> downstream_op == s2_op && downstream_has_buffer == s2_has_buffer &&
        downstream_buffer == s2_buffer);

  // Refuse only with no credit left, and never charge a refused cell
  a_refuse_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |-> balance <= 0);

  a_refuse_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) refuse |-> !counted);

  a_balance_below_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) checked |-> balance <= $signed(
      {2'b00, COUNT_W'(ceiling)}
  ));

  // A flow never holds a maximum packet beyond its grants and the start
  assign balance_after = BALANCE_W'($signed(total - taken_after)) + BALANCE_W'(start);

  a_overdraft_below_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    leave && checked |-> balance_after > -$signed(
      BALANCE_W'(MAX_PKT_UNITS)
  ));

  // Count every refusal exactly once
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) leave && refuse |=> police_drop);

  a_drop_has_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) police_drop |-> $past(leave && refuse));

  // A grant adds a whole credit or the cut part of one
  a_grant_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_event |-> grant_units != '0 && 32'(grant_units) <= CREDIT_UNITS);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) leave && refuse);

  c_refused_packet_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
    leave && checked && !s2_sop && s2_op == REL_DELIVER && !counted);

  c_at_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n) leave && checked && balance == $signed(
      {2'b00, COUNT_W'(ceiling)}
  ));

endmodule

bind afa_ebuf_police afa_ebuf_police_check #(
    .BALANCE_W(BALANCE_W)
) u_police_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .leave                (leave),
    .checked              (checked),
    .refuse               (refuse),
    .counted              (counted),
    .armed_flow           (armed[s2_flow]),
    .s2_op                (s2_op),
    .s2_mcast             (s2_meta.mcast),
    .s2_sop               (s2_meta.sop),
    .s2_has_buffer        (s2_has_buffer),
    .s2_buffer            (s2_buffer),
    .downstream_op        (downstream.op),
    .downstream_has_buffer(downstream.has_buffer),
    .downstream_buffer    (downstream.buffer),
    .grant_event          (police.grant),
    .grant_units          (police.grant_units),
    .police_drop          (police_drop),
    .balance              (balance),
    .total                (total),
    .taken_after          (taken_next.taken),
    .start                (start),
    .ceiling              (ceiling)
);
