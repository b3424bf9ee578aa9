// Multicast lane checker

module afa_isched_mcast_check
  import afa_pkg::*;
#(
    parameter  int unsigned LINKS   = 24,
    parameter  int unsigned DEPTH   = 8,
    parameter  int unsigned PENDING = 8,
    localparam int unsigned DEPTH_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] known,
    input logic walk,
    input logic [CLASS_W-1:0] walk_class,
    input logic send,
    input logic send_free,
    input logic [LINK_W-1:0] send_link,
    input logic granted,
    input logic walked,
    input logic [$clog2(PENDING):0] pending_count,
    input logic [MAX_LINKS-1:0] link_ok,
    input logic [LINKS-1:0][DEPTH_W:0] filled,
    input logic [LINKS-1:0][DEPTH_W:0] claimed
);

  // Keep every FIFO within its claims and its depth
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LINKS; l++) begin
        assert (32'(claimed[l]) <= DEPTH)
        else $error("link %0d descriptor FIFO claimed past its depth", l);
        assert (filled[l] <= claimed[l])
        else $error("link %0d holds %0d descriptors, %0d claimed", l, filled[l], claimed[l]);
      end
    end
  end

  // Report only walks that were issued
  assert property (@(posedge clk) disable iff (!rst_n) walked |-> pending_count != '0)
  else $error("walked buffer reported with no walk outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count) <= PENDING)
  else $error("more walks outstanding than the pending queue holds");

  // Walk only a class whose packet was announced
  assert property (@(posedge clk) disable iff (!rst_n) granted && walk |-> known[walk_class])
  else $error("walk of class %0d without an announced packet", walk_class);

  // Send only on a link with a free slot
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && send && !send_free |-> link_ok[send_link])
  else $error("multicast send on link %0d without link_ok", send_link);

endmodule

bind afa_isched_mcast afa_isched_mcast_check #(
    .LINKS  (LINKS),
    .DEPTH  (DEPTH),
    .PENDING(PENDING)
) u_isched_mcast_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .known        (known),
    .walk         (walk),
    .walk_class   (walk_class),
    .send         (send),
    .send_free    (send_free),
    .send_link    (send_link),
    .granted      (granted),
    .walked       (walked),
    .pending_count(pending_count),
    .link_ok      (link_ok),
    .filled       (filled),
    .claimed      (claimed)
);
