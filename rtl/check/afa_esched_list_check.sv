// Backlogged flow list checker

module afa_esched_list_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned LISTS = SZ.ports * SZ.classes,
    localparam int unsigned LIST_W = $clog2(LISTS),
    localparam int unsigned ADDR_W = $clog2(SZ.flows)
) (
    input logic clk,
    input logic rst_n,

    input logic [ LISTS-1:0] nonempty,
    input logic              fire,
    input logic [LIST_W-1:0] fire_list,
    input logic              append,
    input logic [LIST_W-1:0] append_list,
    input logic [FLOW_W-1:0] append_flow,
    input logic              append_link,
    input logic              head_append_write,
    input logic              head_update_write,
    input logic              pick_valid,
    input logic [LIST_W-1:0] pick_list,
    input logic [FLOW_W-1:0] pick_flow,
    input logic [FLOW_W-1:0] pick_tail,
    input logic              update_valid,
    input logic              update_last,
    input logic [LIST_W-1:0] update_list,
    input logic [FLOW_W-1:0] following,
    input logic              link_valid,
    input logic [FLOW_W-1:0] link_address
);

  // Tables as the lists define them, written at the append and the update
  logic [LISTS-1:0][FLOW_W-1:0] shadow_head;
  logic [LISTS-1:0][FLOW_W-1:0] shadow_tail;
  logic [FLOW_W-1:0] shadow_link[SZ.flows];
  logic [FLOW_W-1:0] expected_link_address;
  logic [FLOW_W-1:0] expected_following;

  always_ff @(posedge clk) begin
    if (head_update_write) shadow_head[update_list] <= following;
    if (head_append_write) shadow_head[append_list] <= append_flow;
    if (append) shadow_tail[append_list] <= append_flow;
    if (append && append_link) shadow_link[shadow_tail[append_list][ADDR_W-1:0]] <= append_flow;
  end

  // Remember the old tail of each append and the link of each pick
  always_ff @(posedge clk) begin
    if (append) expected_link_address <= shadow_tail[append_list];
    if (pick_valid) expected_following <= shadow_link[pick_flow[ADDR_W-1:0]];
  end

  // The head read for a pick never meets a head write to its own list
  a_head_read_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> !(head_append_write && append_list == fire_list) &&
      !(head_update_write && update_list == fire_list))
  else $error("head of list %0d written in the cycle it is read for a pick", fire_list);

  a_head_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_append_write && head_update_write |-> append_list != update_list)
  else $error("head of list %0d written by the append and the update at once", update_list);

  // A pick takes a flow from a list that holds one
  a_pick_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> nonempty[pick_list])
  else $error("pick from empty list %0d", pick_list);

  // A picked head is the last head written for its list, one update or append before
  a_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> pick_flow == shadow_head[pick_list])
  else
    $error(
        "list %0d picked flow %0d, last head written %0d",
        pick_list,
        pick_flow,
        shadow_head[pick_list]
    );

  // The tail seen by a pick includes an append in the cycle of its read
  a_pick_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid |-> pick_tail == shadow_tail[pick_list])
  else
    $error(
        "list %0d pick saw tail %0d, last tail written %0d",
        pick_list,
        pick_tail,
        shadow_tail[pick_list]
    );

  // The late link goes behind the tail the append replaced
  a_link_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> link_address == expected_link_address)
  else $error("link written behind flow %0d, old tail %0d", link_address, expected_link_address);

  // The new head includes a link written in the cycle of its read
  a_following :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && !update_last |-> following == expected_following)
  else $error("list %0d next head %0d, linked %0d", update_list, following, expected_following);

endmodule

bind afa_esched_list afa_esched_list_check #(
    .SZ(SZ)
) u_list_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .nonempty         (nonempty),
    .fire             (fire),
    .fire_list        (fire_list),
    .append           (append),
    .append_list      (append_list),
    .append_flow      (append_flow),
    .append_link      (append_link),
    .head_append_write(head_append_write),
    .head_update_write(head_update_write),
    .pick_valid       (pick_valid),
    .pick_list        (pick_list),
    .pick_flow        (pick_flow),
    .pick_tail        (pick_tail),
    .update_valid     (update_valid),
    .update_last      (update_last),
    .update_list      (update_list),
    .following        (following),
    .link_valid       (link_valid),
    .link_address     (old_tail)
);
