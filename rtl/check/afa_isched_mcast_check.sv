// Multicast lane checker

module afa_isched_mcast_check
  import afa_pkg::*;
#(
    parameter  int unsigned LINKS        = 24,
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned STAGE        = 16,
    parameter  int unsigned PENDING      = 8,
    parameter  int unsigned CELL_COUNT_W = IBUF_W + 1,
    localparam int unsigned DEPTH_W      = $clog2(DEPTH),
    localparam int unsigned LINK_IW      = $clog2(LINKS),
    localparam int unsigned STAGE_W      = $clog2(STAGE)
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0][CELL_COUNT_W-1:0] complete_cells,
    input logic [7:0][CELL_COUNT_W-1:0] walked_cells,
    input logic walk,
    input logic [CLASS_W-1:0] walk_class,
    input logic send,
    input logic send_free,
    input logic [LINK_W-1:0] send_link,
    input logic granted,
    input logic walked,
    input logic move,
    input logic [CLASS_W-1:0] move_class,
    input logic [$clog2(PENDING):0] pending_count,
    input logic [MAX_LINKS-1:0] link_ok,
    input logic [7:0][STAGE_W:0] stage_filled,
    input logic [7:0][STAGE_W:0] stage_claimed,
    input logic [7:0][STAGE_W:0] announce_count,
    input logic [LINKS-1:0][DEPTH_W:0] filled,
    input logic [LINKS-1:0][DEPTH_W:0] claimed,
    input logic [LINKS-1:0] relink_due,
    input logic drain_active,
    input logic drain_fetch,
    input logic hold_write,
    input logic moving,
    input logic [7:0] lock_valid,
    input logic [7:0][LINK_W-1:0] lock_link,
    input logic [7:0] lock_busy,
    input logic [7:0] lock_here,
    input logic [CLASS_W-1:0] hold_class,
    input logic [LINK_W-1:0] hold_link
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
      for (int c = 0; c < 8; c++) begin
        assert (32'(stage_claimed[c]) < STAGE)
        else $error("class %0d staging claimed past its depth", c);
        assert (stage_filled[c] <= stage_claimed[c])
        else
          $error("class %0d stages %0d cells, %0d claimed", c, stage_filled[c], stage_claimed[c]);
        assert (32'(announce_count[c]) <= STAGE)
        else $error("class %0d has more announced packets waiting than its queue holds", c);
      end
    end
  end

  // Report only walks that were issued
  assert property (@(posedge clk) disable iff (!rst_n) walked |-> pending_count != '0)
  else $error("walked buffer reported with no walk outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_count) <= PENDING)
  else $error("more walks outstanding than the pending queue holds");

  // Walk only cells of complete packets, and move only staged cells of announced packets
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && walk |-> complete_cells[walk_class] != walked_cells[walk_class])
  else $error("walk of class %0d past its last complete packet", walk_class);

  assert property (@(posedge clk) disable iff (!rst_n)
      move |-> stage_filled[move_class] != '0 && announce_count[move_class] != '0)
  else $error("move of class %0d without a staged cell of an announced packet", move_class);

  // Send only on a link with a free slot
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && send && !send_free |-> link_ok[send_link])
  else $error("multicast send on link %0d without link_ok", send_link);

  // Keep a relink apart from moves and sends, which share its FIFOs and RAM ports. Only a packet
  // locked to a link that stays may move while a relink waits.
  assert property (@(posedge clk) disable iff (!rst_n)
      move |-> !drain_active && (relink_due == '0 || lock_busy[move_class]))
  else $error("move of class %0d while a relink is due", move_class);

  // Never relink a packet behind the unfinished packet of its class on the new link
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_write |-> !(lock_valid[hold_class] && !lock_here[hold_class]
      && lock_link[hold_class] == hold_link))
  else
    $error(
        "relinked cell of class %0d lands inside a locked packet on link %0d", hold_class, hold_link
    );

  // Send nothing from a link that waits for its relink
  assert property (@(posedge clk) disable iff (!rst_n)
      granted && send |-> !relink_due[LINK_IW'(send_link)])
  else $error("multicast send on link %0d while it waits for its relink", send_link);

  assert property (@(posedge clk) disable iff (!rst_n) drain_fetch |-> !(granted && send))
  else $error("relink read beside a multicast send");

  assert property (@(posedge clk) disable iff (!rst_n) hold_write |-> !moving)
  else $error("relink write beside a moved cell");

endmodule

bind afa_isched_mcast afa_isched_mcast_check #(
    .LINKS  (LINKS),
    .DEPTH  (DEPTH),
    .STAGE  (STAGE),
    .PENDING(PENDING)
) u_isched_mcast_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .complete_cells(complete_cells),
    .walked_cells  (walked_cells),
    .walk          (walk),
    .walk_class    (walk_class),
    .send          (send),
    .send_free     (send_free),
    .send_link     (send_link),
    .granted       (granted),
    .walked        (walked),
    .move          (move),
    .move_class    (move_class),
    .pending_count (pending_count),
    .link_ok       (link_ok),
    .stage_filled  (stage_filled),
    .stage_claimed (stage_claimed),
    .announce_count(announce_count),
    .filled        (filled),
    .claimed       (claimed),
    .relink_due    (relink_due),
    .drain_active  (drain_active),
    .drain_fetch   (drain_fetch),
    .hold_write    (hold_write),
    .moving        (moving),
    .lock_valid    (lock_valid),
    .lock_link     (lock_link),
    .lock_busy     (lock_busy),
    .lock_here     (lock_here),
    .hold_class    (hold_entry.tclass),
    .hold_link     (LINK_W'(hold_link))
);
