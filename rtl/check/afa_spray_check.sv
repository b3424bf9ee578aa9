// Spray checker

module afa_spray_check
  import afa_pkg::*;
#(
    localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      pick_valid,
    input logic        [   LINK_W-1:0]               pick_link,
    input logic        [MAX_LINKS-1:0][QUEUED_W-1:0] slot_count,
    input logic        [MAX_LINKS-1:0]               slot_release,
    input logic        [MAX_LINKS-1:0]               data_valid,
    input logic        [MAX_LINKS-1:0]               ctrl_valid,
    input logic        [MAX_LINKS-1:0]               ctrl_ready,
    input logic                                      loop_valid,
    input logic                                      loop_ready,
    input afa_header_t                               loop_header
);

  logic pick_has_slot;
  logic counts_bounded;
  logic release_owned;

  always_comb begin
    pick_has_slot  = (pick_link == LOOPBACK_LINK) || ((pick_link < LINK_W'(MAX_LINKS))
        && (slot_count[pick_link] < QUEUED_W'(TX_SLOTS)));
    counts_bounded = 1'b1;
    release_owned = 1'b1;
    for (int l = 0; l < MAX_LINKS; l++) begin
      if (slot_count[l] > QUEUED_W'(TX_SLOTS)) counts_bounded = 1'b0;
      if (slot_release[l] && (slot_count[l] == '0)) release_owned = 1'b0;
    end
  end

  // A pick always reserves a free slot
  a_pick_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_has_slot);

  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n) counts_bounded);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) release_owned);

  // One cell per lane a cycle, never both lanes on one link
  a_data_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_valid));

  a_ctrl_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctrl_valid));

  a_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (data_valid & ctrl_valid) == '0);

  a_ctrl_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ctrl_valid & ~ctrl_ready) == '0);

  // The loopback lane holds a cell until taken
  afa_header_t last_loop_header;

  always_ff @(posedge clk) last_loop_header <= loop_header;

  a_loop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_valid && !loop_ready |=> loop_valid && (loop_header == last_loop_header));

  // Mesh loopback lane
  c_loopback :
  cover property (@(posedge clk) disable iff (!rst_n) loop_valid && loop_ready);

endmodule

bind afa_spray afa_spray_check u_spray_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .pick_valid  (pick.valid),
    .pick_link   (pick.link),
    .slot_count  (slot_count),
    .slot_release(link_slot_release),
    .data_valid  (link_data_valid),
    .ctrl_valid  (link_ctrl_valid),
    .ctrl_ready  (link_ctrl_ready),
    .loop_valid  (loopback.valid),
    .loop_ready  (loopback.ready),
    .loop_header (loopback.header)
);
