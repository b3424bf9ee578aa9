// Egress early staging slots

module afa_ebuf_early
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         link_valid,
    input  afa_ebuf_link_t               link,
    output logic                         adopt,
    output logic            [SLOT_W-1:0] adopt_slot,
    output logic                         copy_valid,
    output logic            [EBUF_W-1:0] copy_buffer,
    output logic            [SLOT_W-1:0] copy_slot,
    output logic                         copy_queued,
    input  logic                         copy_take,
    output logic                         catchup_valid,
    output afa_ebuf_chain_t              catchup,
    output logic            [SLOT_W-1:0] catchup_slot,
    input  logic                         catchup_take,
    input  logic                         catchup_push,
    input  logic            [EBUF_W-1:0] catchup_buffer,
    input  logic            [SLOT_W-1:0] push_slot,
    input  logic                         catchup_busy,
    input  logic                         catchup_resume,
    input  afa_ebuf_chain_t              resume,
    input  logic            [SLOT_W-1:0] busy_slot,
    input  logic                         copy_checked,
    input  logic            [SLOT_W-1:0] checked_slot,
    input  logic            [EBUF_W-1:0] walk_head,
    output logic                         walk_early,
    output logic                         commit_ready,
    output logic                         copies_done,
    output logic            [SLOT_W-1:0] match_slot,
    input  logic                         marker_taken,
    input  logic                         early_done,
    input  logic            [SLOT_W-1:0] done_slot,
    output logic                         spent_valid,
    output logic            [EBUF_W-1:0] spent_buffer,
    input  logic                         spent_take
);

  localparam int unsigned LEADER_CYCLES = 32;
  localparam int unsigned LEADER_AGE_W = $clog2(LEADER_CYCLES + 1);
  localparam int unsigned DISPLACE_CELLS = 4;

  logic [EARLY_SLOTS-1:0] adopt_enable;
  logic [EARLY_SLOTS-1:0] give_up;
  logic [EARLY_SLOTS-1:0] claims;
  logic [EARLY_SLOTS-1:0] stale;
  logic [EARLY_SLOTS-1:0] follows;
  logic [EARLY_SLOTS-1:0] draining;
  logic [EARLY_SLOTS-1:0] vacant;
  logic [EARLY_SLOTS-1:0][CELLS_W-1:0] progress;
  logic [EARLY_SLOTS-1:0] behind;
  logic [EARLY_SLOTS-1:0] victim;
  logic contention;

  // Most advanced open packet that no slot follows
  logic eligible;
  logic leading;
  logic leader_valid;
  logic [OPEN_W-1:0] leader_open;
  logic [CELLS_W-1:0] leader_index;
  logic [LEADER_AGE_W-1:0] leader_age;
  logic leader_link;
  logic [EARLY_SLOTS-1:0] slot_catchup_valid;
  afa_ebuf_chain_t [EARLY_SLOTS-1:0] slot_catchup;
  logic [EARLY_SLOTS-1:0] slot_catchup_push;
  logic [EARLY_SLOTS-1:0] slot_adopt;
  logic [EARLY_SLOTS-1:0] slot_copy_valid;
  logic [EARLY_SLOTS-1:0][EBUF_W-1:0] slot_copy_buffer;
  logic [EARLY_SLOTS-1:0] slot_copy_take;
  logic [EARLY_SLOTS-1:0][2:0] copies_in_flight;
  logic [EARLY_SLOTS-1:0] slot_queued;
  logic [EARLY_SLOTS-1:0] slot_commit_ready;
  logic [EARLY_SLOTS-1:0][EBUF_W-1:0] slot_head;
  logic [EARLY_SLOTS-1:0] slot_match;
  logic [EARLY_SLOTS-1:0] slot_spent_valid;
  logic [EARLY_SLOTS-1:0][EBUF_W-1:0] slot_spent_buffer;
  logic [SLOT_W-1:0] spent_slot;

  for (genvar i = 0; i < EARLY_SLOTS; i++) begin : g_slot
    // The lowest free slot takes the leading packet. When none is free, the lowest stale slot
    // makes room, or else the lowest slot whose packet the leader has passed.
    if (i == 0) begin : g_first
      assign adopt_enable[i] = leading;
      assign victim[i] = stale[i] || (!(|stale) && behind[i]);
    end else begin : g_next
      assign adopt_enable[i] = leading && !(|slot_adopt[i-1:0]);
      assign victim[i] = (stale[i] && !(|stale[i-1:0])) ||
          (!(|stale) && behind[i] && !(|behind[i-1:0]));
    end
    assign give_up[i] = contention && victim[i];
    assign behind[i] = follows[i] && link.index >= progress[i] + CELLS_W'(DISPLACE_CELLS);

    assign slot_catchup_push[i] = catchup_push && push_slot == SLOT_W'(i);

    assign slot_copy_take[i] = copy_take && copy_slot == SLOT_W'(i);
    assign slot_match[i] = slot_queued[i] && slot_head[i] == walk_head;

    afa_ebuf_early_slot u_slot (
        .clk           (clk),
        .rst_n         (rst_n),
        .link_valid    (link_valid),
        .link          (link),
        .adopt_enable  (adopt_enable[i]),
        .give_up       (give_up[i]),
        .adopt         (slot_adopt[i]),
        .claims        (claims[i]),
        .stale         (stale[i]),
        .follows       (follows[i]),
        .draining      (draining[i]),
        .vacant        (vacant[i]),
        .progress      (progress[i]),
        .catchup_valid (slot_catchup_valid[i]),
        .catchup       (slot_catchup[i]),
        .catchup_take  (catchup_take && catchup_slot == SLOT_W'(i)),
        .catchup_push  (slot_catchup_push[i]),
        .catchup_buffer(catchup_buffer),
        .catchup_busy  (catchup_busy && busy_slot == SLOT_W'(i)),
        .catchup_resume(catchup_resume && busy_slot == SLOT_W'(i)),
        .resume        (resume),
        .copy_valid    (slot_copy_valid[i]),
        .copy_buffer   (slot_copy_buffer[i]),
        .copy_take     (slot_copy_take[i]),
        .copies_idle   (copies_in_flight[i] == '0),
        .early_queued  (slot_queued[i]),
        .commit_ready  (slot_commit_ready[i]),
        .early_head    (slot_head[i]),
        .marker_taken  (marker_taken && match_slot == SLOT_W'(i)),
        .early_done    (early_done && done_slot == SLOT_W'(i)),
        .spent_valid   (slot_spent_valid[i]),
        .spent_buffer  (slot_spent_buffer[i]),
        .spent_take    (spent_take && spent_slot == SLOT_W'(i))
    );

    // Count copies between the address FIFO and the staging rows
    always_ff @(posedge clk) begin
      if (!rst_n) copies_in_flight[i] <= '0;
      else
        copies_in_flight[i] <= copies_in_flight[i] + 3'(slot_copy_take[i] || slot_catchup_push[i]) -
            3'(copy_checked && checked_slot == SLOT_W'(i));
    end
  end

  // Give a slot to the packet with the most cells among those no slot follows, because with
  // equally paced sources it is the next to complete. Ties keep the current leader.
  assign eligible = link_valid && !link.last && !link.drop &&
      link.index < CELLS_W'(EARLY_ROWS - 1) && !(|claims);
  assign leading = eligible &&
      (!leader_valid || link.open_index == leader_open || link.index > leader_index);
  assign leader_link = link_valid && leader_valid && link.open_index == leader_open;

  // Make room for the leader only while no slot is free or on its way to free
  assign contention = leading && !(|vacant) && !(|draining);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leader_valid <= 1'b0;
      leader_open  <= '0;
      leader_index <= '0;
      leader_age   <= '0;
    end else if (|slot_adopt) begin
      leader_valid <= 1'b0;
    end else if (leading) begin
      leader_valid <= 1'b1;
      leader_open  <= link.open_index;
      leader_index <= link.index;
      leader_age   <= '0;
    end else if (leader_link || leader_age == LEADER_AGE_W'(LEADER_CYCLES)) begin
      // The leader ended, outgrew the rows or went quiet
      leader_valid <= 1'b0;
    end else if (leader_valid) begin
      leader_age <= leader_age + 1'b1;
    end
  end

  // Pick the lowest slot for each shared resource. Copies of a packet that is already queued go
  // first, because its marker waits for them.
  always_comb begin
    adopt         = |slot_adopt;
    adopt_slot    = '0;
    copy_valid    = |slot_copy_valid;
    copy_slot     = '0;
    walk_early    = |slot_match;
    match_slot    = '0;
    spent_valid   = |slot_spent_valid;
    spent_slot    = '0;
    catchup_valid = |slot_catchup_valid;
    catchup_slot  = '0;
    for (int i = EARLY_SLOTS - 1; i >= 0; i--) begin
      if (slot_adopt[i]) adopt_slot = SLOT_W'(i);
      if (slot_copy_valid[i]) copy_slot = SLOT_W'(i);
    end
    for (int i = EARLY_SLOTS - 1; i >= 0; i--) begin
      if (slot_copy_valid[i] && slot_queued[i]) copy_slot = SLOT_W'(i);
    end
    for (int i = EARLY_SLOTS - 1; i >= 0; i--) begin
      if (slot_match[i]) match_slot = SLOT_W'(i);
      if (slot_spent_valid[i]) spent_slot = SLOT_W'(i);
      if (slot_catchup_valid[i]) catchup_slot = SLOT_W'(i);
    end
  end

  assign copy_buffer = slot_copy_buffer[copy_slot];
  assign copy_queued = copy_valid && slot_queued[copy_slot];
  assign commit_ready = slot_commit_ready[match_slot];
  assign copies_done = commit_ready && copies_in_flight[match_slot] == '0;
  assign spent_buffer = slot_spent_buffer[spent_slot];
  assign catchup = slot_catchup[catchup_slot];

endmodule
