// Reachability checker

module afa_reach_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,

    input logic                                rx_take,
    input logic [   LINK_W-1:0]                rx_link,
    input logic [        255:0]                rx_row,
    input logic [MAX_LINKS-1:0][        255:0] row,
    input logic [        255:0][MAX_LINKS-1:0] link_mask,
    input logic [        255:0]                reachable,
    input logic [MAX_LINKS-1:0]                usable_links,

    input logic                                   seen_valid,
    input logic [ADAPTER_W-1:0]                   seen_source,
    input logic                                   seen_epoch,
    input logic [        255:0][GENERATION_W-1:0] generation,
    input logic [        255:0]                   epoch,

    input logic                      tx_valid,
    input logic                      tx_ready,
    input logic [        LINK_W-1:0] tx_link,
    input logic [CTRL_PAYLOAD_W-1:0] tx_payload
);

  // Rows learned only for present links
  assert property (@(posedge clk) disable iff (!rst_n) rx_take |-> 32'(rx_link) < SZ.links)
  else $error("row learned for absent link %0d", rx_link);

  // Rows replaced whole in one cycle
  for (genvar l = 0; l < MAX_LINKS; l++) begin : g_link
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_take && (rx_link == LINK_W'(l)) |=> row[l] == $past(
        rx_row
    ))
    else $error("link %0d row not replaced whole", l);
  end

  // Reachable follows the masks and the usable links of the cycle before
  logic [255:0] reachable_expected;

  always_comb begin
    for (int d = 0; d < 256; d++) reachable_expected[d] = |(link_mask[d] & usable_links);
  end

  assert property (@(posedge clk) disable iff (!rst_n) ##1 reachable == $past(reachable_expected))
  else $error("reachable bits disagree with the link masks");

  // Generation moves by one, and only on a changed epoch
  for (genvar p = 0; p < 256; p++) begin : g_peer
    assert property (@(posedge clk) disable iff (!rst_n) generation[p] != $past(
        generation[p]
    ) |-> (generation[p] == $past(
        generation[p]
    ) + 1'b1) && (epoch[p] != $past(
        epoch[p]
    )) && $past(
        seen_valid
    ) && ($past(
        seen_source
    ) == ADAPTER_W'(p)) && (epoch[p] == $past(
        seen_epoch
    )))
    else $error("peer %0d generation moved without an epoch change", p);
  end

  // Beacon held until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_link
  ) && $stable(
      tx_payload
  ))
  else $error("beacon changed while not taken");

  // Reachability rows and peer epochs
  c_row_taken :
  cover property (@(posedge clk) disable iff (!rst_n) rx_take);

  c_peer_seen :
  cover property (@(posedge clk) disable iff (!rst_n) seen_valid);

endmodule

bind afa_reach afa_reach_check #(
    .SZ(SZ)
) u_reach_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_take     (rx_take),
    .rx_link     (reach_rx.link),
    .rx_row      (rx_row),
    .row         (row),
    .link_mask   (link_mask),
    .reachable   (reach.reachable),
    .usable_links(usable_links),
    .seen_valid  (seen_valid),
    .seen_source (seen_source),
    .seen_epoch  (seen_epoch),
    .generation  (peer.generation),
    .epoch       (peer.epoch),
    .tx_valid    (reach_tx.valid),
    .tx_ready    (reach_tx.ready),
    .tx_link     (reach_tx.link),
    .tx_payload  (reach_tx.payload)
);
