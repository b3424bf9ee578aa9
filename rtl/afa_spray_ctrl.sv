// Spray control lane

module afa_spray_ctrl
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned QUEUED_W = $clog2(TX_SLOTS + 1)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            mesh_mode,
    input  logic        [     ADAPTER_W-1:0]                adapter_id,
    input  logic                                            status_valid,
    output logic                                            status_ready,
    input  afa_header_t                                     status_header,
    input  logic        [CTRL_PAYLOAD_W-1:0]                status_payload,
    input  logic                                            credit_valid,
    output logic                                            credit_ready,
    input  afa_header_t                                     credit_header,
    input  logic        [CTRL_PAYLOAD_W-1:0]                credit_payload,
    input  logic                                            reach_valid,
    output logic                                            reach_ready,
    input  afa_header_t                                     reach_header,
    input  logic        [CTRL_PAYLOAD_W-1:0]                reach_payload,
    input  logic        [        LINK_W-1:0]                reach_link,
    input  logic        [             255:0][MAX_LINKS-1:0] link_mask,
    input  logic        [     MAX_LINKS-1:0]                link_set,
    input  logic        [     MAX_LINKS-1:0]                link_up,
    input  logic        [     MAX_LINKS-1:0]                link_ctrl_ready,
    input  logic        [     MAX_LINKS-1:0][ QUEUED_W-1:0] slot_count,
    input  logic        [     MAX_LINKS-1:0]                data_next,
    input  logic                                            loop_next,
    input  logic                                            loop_ctrl_ready,
    output logic        [     MAX_LINKS-1:0]                ctrl_valid,
    output afa_header_t                                     ctrl_header,
    output logic        [CTRL_PAYLOAD_W-1:0]                ctrl_payload,
    output logic                                            loop_ctrl_valid,
    output afa_header_t                                     loop_ctrl_header,
    output logic        [CTRL_PAYLOAD_W-1:0]                loop_ctrl_payload,
    output logic                                            cell_sent,
    output logic                                            cell_dropped
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned STATUS = 0;
  localparam int unsigned CREDIT = 1;
  localparam int unsigned REACH = 2;
  localparam int unsigned ADAPTERS = SZ.adapters;
  localparam int unsigned DEST_INDEX_W = $clog2(ADAPTERS);

  logic        [       SOURCES-1:0]                     source_valid;
  afa_header_t [       SOURCES-1:0]                     source_header;
  logic        [       SOURCES-1:0][CTRL_PAYLOAD_W-1:0] source_payload;
  logic        [       SOURCES-1:0][     MAX_LINKS-1:0] eligible;
  logic        [       SOURCES-1:0]                     to_self;
  logic        [       SOURCES-1:0]                     can_send;
  logic        [       SOURCES-1:0]                     discard;
  logic        [       SOURCES-1:0]                     grant;
  logic        [       SOURCES-1:0]                     last_grant;
  logic        [     MAX_LINKS-1:0]                     link_free;
  logic        [     MAX_LINKS-1:0]                     winner_eligible;
  logic                                                 winner_self;
  afa_header_t                                          winner_header;
  logic        [CTRL_PAYLOAD_W-1:0]                     winner_payload;
  logic        [     MAX_LINKS-1:0]                     least;
  logic        [     MAX_LINKS-1:0]                     chosen;
  logic        [     MAX_LINKS-1:0]                     last_link;
  logic        [     MAX_LINKS-1:0]                     present;
  logic        [      ADAPTERS-1:0][        LINK_W-1:0] dest_last;
  logic        [         REACH-1:0][  DEST_INDEX_W-1:0] source_dest;
  logic        [         REACH-1:0][        LINK_W-1:0] source_last;
  logic        [  DEST_INDEX_W-1:0]                     winner_dest;
  logic        [        LINK_W-1:0]                     winner_last;
  logic                                                 winner_spread;
  logic        [        LINK_W-1:0]                     chosen_index;

  assign present = MAX_LINKS'((64'(1) << SZ.links) - 1);

  assign source_valid = {reach_valid, credit_valid, status_valid};
  assign source_header = {reach_header, credit_header, status_header};
  assign source_payload = {reach_payload, credit_payload, status_payload};

  // A link is free for control when its buffer is empty and the data lane leaves it alone
  assign link_free = link_ctrl_ready & ~ctrl_valid & ~data_next & present;

  // Find the links each source may use
  always_comb begin
    for (int s = 0; s < REACH; s++) begin
      logic [ADAPTER_W-1:0] dest;
      logic [MAX_LINKS-1:0] routable;
      dest = source_header[s].dest[ADAPTER_W-1:0];
      to_self[s] = mesh_mode && (dest == adapter_id);
      routable = link_mask[dest] & link_set;
      eligible[s] = routable & link_free;
      can_send[s] = source_valid[s] && (to_self[s] ? (loop_ctrl_ready && !loop_next)
                                                    : (eligible[s] != '0));
      discard[s] = source_valid[s] && !to_self[s] && (routable == '0);
    end

    // Reachability cells name their own link and are dropped if it is down
    to_self[REACH]  = 1'b0;
    eligible[REACH] = '0;
    discard[REACH]  = 1'b0;
    can_send[REACH] = 1'b0;
    if (reach_link < LINK_W'(SZ.links)) begin
      eligible[REACH][reach_link] = link_free[reach_link];
      can_send[REACH] = reach_valid && link_up[reach_link] && link_free[reach_link];
      discard[REACH] = reach_valid && !link_up[reach_link];
    end else begin
      discard[REACH] = reach_valid;
    end
  end

  // Take one control cell a cycle, round robin over the sources
  always_comb begin
    logic [SOURCES-1:0] above;
    logic [SOURCES-1:0] masked;
    above  = ~((last_grant << 1) - 1'b1);
    masked = can_send & above;
    if (masked != '0) grant = masked & (~masked + 1'b1);
    else grant = can_send & (~can_send + 1'b1);
  end

  assign status_ready = grant[STATUS] || discard[STATUS];
  assign credit_ready = grant[CREDIT] || discard[CREDIT];
  assign reach_ready  = grant[REACH] || discard[REACH];

  always_comb begin
    winner_eligible = '0;
    winner_self     = 1'b0;
    winner_header   = '0;
    winner_payload  = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        winner_eligible = winner_eligible | eligible[s];
        winner_self     = winner_self | to_self[s];
        winner_header   = winner_header | source_header[s];
        winner_payload  = winner_payload | source_payload[s];
      end
    end
  end

  // Keep a rotation pointer for each destination. One pointer shared by every destination wraps
  // onto the lowest link that names a destination left out of the top links, and that link's
  // plane then carries more than its share of the cells toward the destination.
  always_comb begin
    for (int s = 0; s < REACH; s++) begin
      source_dest[s] = source_header[s].dest[DEST_INDEX_W-1:0];
      source_last[s] = dest_last[source_dest[s]];
    end
  end

  assign winner_dest = grant[CREDIT] ? source_dest[CREDIT] : source_dest[STATUS];
  assign winner_last = grant[CREDIT] ? source_last[CREDIT] : source_last[STATUS];
  assign winner_spread = (grant[STATUS] || grant[CREDIT]) && !winner_self;
  assign last_link = MAX_LINKS'(1) << winner_last;

  // Choose the least occupied eligible link, rotating among equals
  always_comb begin
    least = '0;
    for (int level = TX_SLOTS; level >= 0; level--) begin
      logic [MAX_LINKS-1:0] at_level;
      for (int l = 0; l < MAX_LINKS; l++) begin
        at_level[l] = winner_eligible[l] && (slot_count[l] == QUEUED_W'(level));
      end
      if (at_level != '0) least = at_level;
    end
  end

  always_comb begin
    logic [MAX_LINKS-1:0] above;
    logic [MAX_LINKS-1:0] masked;
    above  = ~((last_link << 1) - 1'b1);
    masked = least & above;
    if (masked != '0) chosen = masked & (~masked + 1'b1);
    else chosen = least & (~least + 1'b1);
  end

  always_comb begin
    chosen_index = '0;
    for (int l = 0; l < MAX_LINKS; l++) if (chosen[l]) chosen_index = chosen_index | LINK_W'(l);
  end

  assign loop_ctrl_valid   = (grant != '0) && winner_self;
  assign loop_ctrl_header  = winner_header;
  assign loop_ctrl_payload = winner_payload;
  assign cell_sent         = grant != '0;
  assign cell_dropped      = discard != '0;

  // Register the hand-off to the links
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_valid <= '0;
      last_grant <= '0;
      dest_last  <= '1;
    end else begin
      ctrl_valid <= (grant != '0) && !winner_self ? chosen : '0;
      if (grant != '0) last_grant <= grant;
      if (winner_spread) dest_last[winner_dest] <= chosen_index;
    end
    if ((grant != '0) && !winner_self) begin
      ctrl_header  <= winner_header;
      ctrl_payload <= winner_payload;
    end
  end

endmodule
