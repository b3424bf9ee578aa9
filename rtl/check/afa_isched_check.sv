// Ingress scheduler checker

module afa_isched_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    parameter int unsigned SLOTS = afa_isched_pkg::SLOTS,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic clk,
    input logic rst_n,

    input logic                     deq_valid,
    input logic                     deq_ready,
    input afa_deq_op_e              deq_op,
    input logic                     deq_mcast,
    input logic        [ VOQ_W-1:0] deq_voq,
    input logic        [LINK_W-1:0] deq_link,
    input logic                     deq_walk,
    input logic                     deq_by_buffer,
    input logic        [IBUF_W-1:0] deq_buffer,

    input logic                 pick_valid,
    input logic                 pick_mcast,
    input logic [ADAPTER_W-1:0] pick_dest,
    input logic [   LINK_W-1:0] pick_mc_link,
    input logic [        255:0] dest_ok,
    input logic [MAX_LINKS-1:0] link_ok,

    input logic credit_valid,
    input logic credit_ready,
    input logic [CTRL_PAYLOAD_W-1:0] credit_payload,

    input logic forfeit_valid,
    input logic forfeit_in_lane,
    input logic forfeit_written,
    input logic [COUNT_W-1:0] usable_before,
    input logic [COUNT_W-1:0] usable_after,

    input logic flush_to_credit,
    input logic credit_flush_held,
    input logic flush_op_valid,
    input logic slots_flush_held,
    input logic deq_flushed,
    input logic flush_waiting,
    input logic [2:0] fifo_count,

    input logic [SZ.voqs-1:0] active,
    input logic [SLOTS-1:0] slot_valid,
    input logic [SLOTS-1:0][VOQ_IW-1:0] slot_voq,
    input logic [SLOTS-1:0][ADAPTER_W-1:0] slot_dest,
    input logic [SLOTS-1:0] slot_known_twice,
    input logic [SLOTS-1:0] slot_held,
    input logic [SLOTS-1:0][afa_isched_pkg::SLOT_IW-1:0] slot_owner,
    input logic [SLOTS-1:0] slot_step,
    input logic slot_free_unsent,
    input logic slot_withdrawn,
    input logic standby_start,
    input logic stream_handover,

    input logic start_now,
    input logic start_retry,
    input logic rule_complete,
    input logic rule_arriving,
    input logic rule_idle,
    input logic forfeit_applied,
    input logic forfeit_cancelled,
    input logic session_mismatch,

    input logic voq_fills,
    input logic start_tried,
    input logic start_present,
    input logic rule_met,
    input logic credit_wake,
    input logic retire_valid,
    input logic retire_more,
    input logic retire_empty,
    input logic flush_done_valid,
    input logic flush_done_more
);

  logic [255:0] dest_ok_before;
  logic [ 31:0] link_ok_before;

  always_ff @(posedge clk) begin
    dest_ok_before <= dest_ok;
    link_ok_before <= 32'(link_ok);
  end

  // Hold a dequeue command until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_valid && !deq_ready |=> deq_valid && $stable(
      {deq_op, deq_mcast, deq_voq, deq_link, deq_walk, deq_by_buffer, deq_buffer}
  ))
  else $error("dequeue command changed before it was taken");

  // Pick only what was eligible one cycle before
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_mcast |-> dest_ok_before[pick_dest])
  else $error("pick for destination %0d without dest_ok", pick_dest);

  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick_mcast |-> link_ok_before[pick_mc_link])
  else $error("multicast pick on link %0d without link_ok", pick_mc_link);

  // Hold a credit cell until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid && !credit_ready |=> credit_valid && $stable(
      credit_payload
  ))
  else $error("credit cell changed before it was taken");

  // Write a forfeit in the cycle after its request, and never raise the usable credit with it
  assert property (@(posedge clk) disable iff (!rst_n) forfeit_valid |=> forfeit_in_lane)
  else $error("forfeit request not in the credit lane one cycle later");

  assert property (@(posedge clk) disable iff (!rst_n) forfeit_written |-> !count_newer(
      usable_after, usable_before
  ))
  else $error("forfeit raised C - F");

  // Never overfill the holding registers
  assert property (@(posedge clk) disable iff (!rst_n) flush_to_credit |-> !credit_flush_held)
  else $error("flush reached the credit lane while one was waiting");

  assert property (@(posedge clk) disable iff (!rst_n) flush_op_valid |-> !slots_flush_held)
  else $error("flush operation while one was waiting");

  // Expect a flush report only for the flush on its way
  assert property (@(posedge clk) disable iff (!rst_n) deq_flushed |-> flush_waiting)
  else $error("flush reported with no flush waiting for it");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd4)
  else $error("dequeue FIFO overflow");

  // Announce the same length that arrived with the end of packet
  assert property (@(posedge clk) disable iff (!rst_n) slot_known_twice == '0)
  else
    $error(
        "packet announced although its length arrived within the lookahead, slots %b",
        slot_known_twice
    );

  // Allow one slot per VOQ, each marked active, and one owner and one standby slot per stream
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < SLOTS; a++) begin
        if (slot_valid[a]) begin
          assert (active[slot_voq[a]])
          else $error("slot %0d holds VOQ %0d, which is not marked active", a, slot_voq[a]);
          for (int b = a + 1; b < SLOTS; b++) begin
            if (slot_valid[b]) begin
              assert (slot_voq[a] != slot_voq[b])
              else $error("VOQ %0d holds two slots", slot_voq[a]);
              assert (!(slot_dest[a] == slot_dest[b] && slot_voq[a][2:0] == slot_voq[b][2:0]
                        && slot_held[a] == slot_held[b]))
              else $error("stream (%0d, %0d) holds two slots", slot_dest[a], slot_voq[a][2:0]);
            end
          end
        end
      end
    end
  end

  // Send nothing from a standby slot, and keep its owner a sending slot of the same stream
  assert property (@(posedge clk) disable iff (!rst_n) (slot_step & slot_held) == '0)
  else $error("standby slots %b issued a cell", slot_step & slot_held);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_held[s]) begin
          assert (!slot_held[slot_owner[s]] && slot_dest[slot_owner[s]] == slot_dest[s]
                  && slot_voq[slot_owner[s]][2:0] == slot_voq[s][2:0])
          else $error("standby slot %0d waits on slot %0d of another stream", s, slot_owner[s]);
        end
      end
    end
  end

  // Free cells only of a packet that has started
  assert property (@(posedge clk) disable iff (!rst_n) !slot_free_unsent)
  else $error("cell freed from a packet that had sent nothing");

  // VOQ state transitions
  logic [SZ.voqs-1:0] active_before;

  always_ff @(posedge clk) active_before <= active;

  c_voq_fills :
  cover property (@(posedge clk) disable iff (!rst_n) voq_fills);

  c_voq_short_of_credit :
  cover property (@(posedge clk) disable iff (!rst_n) start_tried && start_present && !rule_met);

  c_voq_credit_wake :
  cover property (@(posedge clk) disable iff (!rst_n) credit_wake);

  c_voq_waits :
  cover property (@(posedge clk) disable iff (!rst_n) start_retry);

  c_voq_starts :
  cover property (@(posedge clk) disable iff (!rst_n) start_now);

  c_voq_finishes :
  cover property (@(posedge clk) disable iff (!rst_n) |(active_before & ~active));

  c_voq_drains :
  cover property (@(posedge clk) disable iff (!rst_n) retire_valid && retire_empty);

  c_voq_continues :
  cover property (@(posedge clk) disable iff (!rst_n) retire_valid && retire_more);

  c_voq_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) deq_flushed);

  c_voq_flushed_empty :
  cover property (@(posedge clk) disable iff (!rst_n) flush_done_valid && !flush_done_more);

  c_voq_flushed_refilled :
  cover property (@(posedge clk) disable iff (!rst_n) flush_done_valid && flush_done_more);

  // Standby slots
  c_standby_start :
  cover property (@(posedge clk) disable iff (!rst_n) standby_start);

  c_stream_handover :
  cover property (@(posedge clk) disable iff (!rst_n) stream_handover);

  c_slot_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) slot_withdrawn);

  // Start rules
  c_start_complete :
  cover property (@(posedge clk) disable iff (!rst_n) start_now && rule_complete);

  c_start_arriving :
  cover property (@(posedge clk) disable iff (!rst_n) start_now && !rule_complete && rule_arriving);

  c_idle_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_now && rule_idle && rule_complete && !rule_arriving);

  c_idle_start_overdraft :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_now && rule_idle && !rule_complete && !rule_arriving);

  // Credit intake
  c_forfeit :
  cover property (@(posedge clk) disable iff (!rst_n) forfeit_applied);

  c_forfeit_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) forfeit_cancelled);

  c_session_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) session_mismatch);

  // Picks
  c_pick_unicast :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && !pick_mcast);

  c_pick_multicast :
  cover property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_mcast);

endmodule

// Name the start operation as the first item of op_e, because Verilator fails on a hierarchical
// reference to the enum item itself
bind afa_isched afa_isched_check #(
    .SZ(SZ)
) u_isched_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .deq_valid        (deq.valid),
    .deq_ready        (deq.ready),
    .deq_op           (deq.op),
    .deq_mcast        (deq.mcast),
    .deq_voq          (deq.voq),
    .deq_link         (deq.link),
    .deq_walk         (deq.walk),
    .deq_by_buffer    (deq.by_buffer),
    .deq_buffer       (deq.buffer),
    .pick_valid       (pick.valid),
    .pick_mcast       (pick.mcast),
    .pick_dest        (pick.dest),
    .pick_mc_link     (pick.mc_link),
    .dest_ok          (pick.dest_ok),
    .link_ok          (pick.link_ok),
    .credit_valid     (credit_rx.valid),
    .credit_ready     (credit_rx.ready),
    .credit_payload   (credit_rx.payload),
    .forfeit_valid    (group.forfeit_valid && 32'(group.forfeit_voq) < SZ.voqs),
    .forfeit_in_lane  (u_credit.stage1_valid && u_credit.stage1_forfeit),
    .forfeit_written  (u_credit.stage1_forfeit_apply),
    .usable_before    (u_credit.stage1_usable),
    .usable_after     (u_credit.stage1_new_usable),
    .flush_to_credit  (flush_done_valid),
    .credit_flush_held(u_credit.flush_held),
    .flush_op_valid   (flush_op_valid),
    .slots_flush_held (flush_slot_busy),
    .deq_flushed      (deq.flushed),
    .flush_waiting    (u_issue.flush_waiting),
    .fifo_count       (u_issue.fifo_count),
    .active           (u_start.active),
    .slot_valid       (u_slots.check_valid),
    .slot_voq         (u_slots.check_voq),
    .slot_dest        (u_slots.check_dest),
    .slot_known_twice (u_slots.check_known_twice),
    .slot_held        (u_slots.check_held),
    .slot_owner       (u_slots.check_owner),
    .slot_step        (u_slots.check_step),
    .slot_free_unsent (u_slots.check_free_unsent),
    .slot_withdrawn   (u_slots.check_withdrawn),
    .standby_start    (u_start.start_now && alloc_standby),
    .stream_handover  (retire_valid && retire_handover),
    .start_now        (u_start.start_now),
    .start_retry      (u_start.start_retry),
    .rule_complete    (u_start.rule_complete),
    .rule_arriving    (u_start.rule_arriving),
    .rule_idle        (u_start.rule_idle),
    .forfeit_applied  (forfeit_applied),
    .forfeit_cancelled(forfeit_cancelled),
    .session_mismatch (credit_session_mismatch),
    .voq_fills        (u_start.arrive_valid && u_start.empty_arrive),
    .start_tried      (u_start.stage4_valid && (u_start.stage4_op == u_start.stage4_op.first())),
    .start_present    (u_start.present),
    .rule_met         (u_start.rule_met),
    .credit_wake      (credit_wake_valid),
    .retire_valid     (retire_valid),
    .retire_more      (retire_more),
    .retire_empty     (retire_empty),
    .flush_done_valid (flush_done_valid),
    .flush_done_more  (flush_done_more)
);
