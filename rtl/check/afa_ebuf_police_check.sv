// Egress admission checker

module afa_ebuf_police_check
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter int unsigned BALANCE_W = 26,
    parameter int unsigned KEY_W = 16,
    parameter int unsigned FLOW_INDEX_W = 11,
    parameter int unsigned MAP_SLOTS = 4,
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned BANKS = 8,
    localparam int unsigned MAP_SLOT_W = $clog2(MAP_SLOTS)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 leave,
    input logic                                                 checked,
    input logic                                                 refuse,
    input logic                                                 counted,
    input logic                                                 armed_flow,
    input afa_rel_op_e                                          s2_op,
    input logic                                                 s2_mcast,
    input logic                                                 s2_sop,
    input logic                                                 s2_has_buffer,
    input logic        [                EBUF_W-1:0]             s2_buffer,
    input afa_rel_op_e                                          downstream_op,
    input logic                                                 downstream_has_buffer,
    input logic        [                EBUF_W-1:0]             downstream_buffer,
    input logic                                                 grant_event,
    input logic        [                       5:0]             grant_units,
    input logic                                                 police_drop,
    input logic signed [             BALANCE_W-1:0]             balance,
    input logic        [               COUNT_W-1:0]             total,
    input logic        [               COUNT_W-1:0]             taken_after,
    input logic        [              POLICE_W-1:0]             start,
    input logic        [              POLICE_W-1:0]             ceiling,
    input logic                                                 config_write,
    input logic                                                 upstream_ready,
    input logic                                                 intake,
    input logic        [                 KEY_W-1:0]             upstream_key,
    input logic                                                 move,
    input logic                                                 s1_valid,
    input logic                                                 s1_forward,
    input logic                                                 s2_valid,
    input logic                                                 s2_forward,
    input logic                                                 upstream_start,
    input logic                                                 pass_s2,
    input logic                                                 downstream_valid,
    input logic                                                 downstream_ready,
    input logic        [          FLOW_INDEX_W-1:0]             map_flow,
    input logic                                                 map_write,
    input logic        [      KEY_W-MAP_SLOT_W-1:0]             map_waddr,
    input logic        [            MAP_SLOT_W-1:0]             map_wslot,
    input logic        [          FLOW_INDEX_W-1:0]             map_wflow,
    input logic        [MAP_SLOTS*FLOW_INDEX_W-1:0]             map_wdata,
    input logic                                                 upstream_lookup,
    input logic                                                 upstream_sop,
    input logic        [                 LEN_W-1:0]             upstream_length,
    input logic                                                 upstream_has_buffer,
    input logic        [                EBUF_W-1:0]             upstream_buffer,
    input logic                                                 fast,
    input logic                                                 hazard,
    input logic                                                 fast_take,
    input logic                                                 fast_checked,
    input logic                                                 fast_refuse,
    input logic                                                 fast_counted,
    input logic        [               ENTRIES-1:0]             cache_hit,
    input logic        [          FLOW_INDEX_W-1:0]             fast_flow,
    input logic        [               COUNT_W-1:0]             fast_total,
    input logic        [               COUNT_W-1:0]             fast_taken,
    input logic        [               COUNT_W-1:0]             fast_taken_after,
    input logic        [          FLOW_INDEX_W-1:0]             s2_flow,
    input logic        [                 LEN_W-1:0]             s2_length,
    input logic                                                 grant_valid,
    input logic        [          FLOW_INDEX_W-1:0]             grant_flow,
    input logic        [                       5:0]             grant_write_units,
    input logic        [                 BANKS-1:0]             adopt,
    input logic        [                 BANKS-1:0][FLOW_W-1:0] adopt_flow,
    input logic        [                FLOW_W-1:0]             config_flow
);

  localparam int unsigned KEYS = 1 << KEY_W;
  localparam int unsigned FLOWS = 1 << FLOW_INDEX_W;

  logic signed [BALANCE_W-1:0] balance_after;
  logic written[KEYS];
  logic [FLOW_INDEX_W-1:0] shadow[KEYS];
  logic [KEY_W-1:0] write_key;
  logic neighbour_lost;
  logic s1_known;
  logic [FLOW_INDEX_W-1:0] s1_expected;
  logic [31:0] taken_count;
  logic [31:0] passed_count;
  logic [31:0] s1_tag;
  logic [31:0] s2_tag;
  logic [31:0] pass_tag;
  logic pass;

  // Keep every key map entry written since reset, key by key
  assign write_key = {map_waddr, map_wslot};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < KEYS; k++) written[k] <= 1'b0;
    end else if (map_write) begin
      written[write_key] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (map_write) shadow[write_key] <= map_wflow;
  end

  // Compare the neighbours of each word written with the entries last written
  always_comb begin
    neighbour_lost = 1'b0;
    for (int s = 0; s < MAP_SLOTS; s++) begin
      if (s != 32'(map_wslot) && written[{map_waddr, MAP_SLOT_W'(s)}] &&
          map_wdata[s*FLOW_INDEX_W+:FLOW_INDEX_W] != shadow[{map_waddr, MAP_SLOT_W'(s)}]) begin
        neighbour_lost = 1'b1;
      end
    end
  end

  a_map_neighbours_kept :
  assert property (@(posedge clk) disable iff (!rst_n) map_write |-> !neighbour_lost);

  a_map_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    map_write |-> map_wdata[32'(map_wslot)*FLOW_INDEX_W+:FLOW_INDEX_W] == map_wflow);

  // Expect the entry as of the release's read, a write in that cycle included
  always_ff @(posedge clk) begin
    if (!rst_n) s1_known <= 1'b0;
    else if (move) begin
      if (map_write && write_key == upstream_key) begin
        s1_known <= intake && upstream_lookup;
        s1_expected <= map_wflow;
      end else begin
        s1_known <= intake && upstream_lookup && written[upstream_key];
        s1_expected <= shadow[upstream_key];
      end
    end
  end

  a_map_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    move && s1_valid && s1_known |-> map_flow == s1_expected);

  // A FLOW write holds the release for its cycle
  a_config_holds_release :
  assert property (@(posedge clk) disable iff (!rst_n) config_write |-> !upstream_ready);

  c_config_beside_release :
  cover property (@(posedge clk) disable iff (!rst_n) config_write && s1_valid);

  c_release_meets_map_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    intake && map_write && write_key[KEY_W-1:MAP_SLOT_W] == upstream_key[KEY_W-1:MAP_SLOT_W]);

  // Only a unicast start of an armed flow is refused, and it leaves as an abort of its own cell
  a_refuse_unicast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> checked && armed_flow && s2_op == REL_DELIVER && s2_sop && !s2_mcast);

  a_refuse_as_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    refuse |-> pass_s2 && downstream_op == REL_ABORT && downstream_has_buffer &&
        downstream_buffer == s2_buffer);

  a_pass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_s2 && !refuse |-> downstream_op == s2_op && downstream_has_buffer == s2_has_buffer &&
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
  assert property (@(posedge clk) disable iff (!rst_n)
    (leave && refuse) || (fast_take && fast_refuse) |=> police_drop);

  a_drop_has_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) police_drop |-> $past(
      (leave && refuse) || (fast_take && fast_refuse)
  ));

  // A grant adds a whole credit or the cut part of one
  a_grant_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_event |-> grant_units != '0 && 32'(grant_units) <= CREDIT_UNITS);

  // Number every release taken and expect them at the release stage in that order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count  <= '0;
      passed_count <= '0;
    end else begin
      if (intake) taken_count <= taken_count + 1;
      if (pass) passed_count <= passed_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      s1_tag <= taken_count;
      s2_tag <= s1_tag;
    end
  end

  assign pass = downstream_valid && downstream_ready;
  assign pass_tag = pass_s2 ? s2_tag : taken_count;

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> pass_tag == passed_count);

  a_bypass_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) pass && !pass_s2 |-> intake);

  a_bypass_behind_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    downstream_valid && !pass_s2 |-> !(s1_valid && s1_forward) && !(s2_valid && s2_forward));

  // Never pass a start of a checked flow around the decision
  a_bypass_start_cached :
  assert property (@(posedge clk) disable iff (!rst_n) downstream_valid && !pass_s2 |->
      !upstream_start || fast);

  a_count_only_not_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_valid && !s2_forward |-> !(checked && s2_sop) && !refuse);

  c_bypass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
    downstream_valid && !pass_s2 && !downstream_ready);

  c_bypass_beside_count :
  cover property (@(posedge clk) disable iff (!rst_n)
    pass && !pass_s2 && s2_valid && !s2_forward && checked);

  c_follower_through_stages :
  cover property (@(posedge clk) disable iff (!rst_n) pass && pass_s2 && !s2_sop);

  c_bypass_after_drain :
  cover property (@(posedge clk) disable iff (!rst_n) pass && !pass_s2 && $past(pass && pass_s2));

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) leave && refuse);

  c_refused_cached :
  cover property (@(posedge clk) disable iff (!rst_n) fast_take && fast_refuse);

  c_start_cached :
  cover property (@(posedge clk) disable iff (!rst_n) fast_take && fast_checked && upstream_sop);

  c_start_uncached :
  cover property (@(posedge clk) disable iff (!rst_n)
    intake && upstream_lookup && upstream_start && !pass_s2);

  c_refused_packet_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
    leave && checked && !s2_sop && s2_op == REL_DELIVER && !counted);

  c_at_ceiling :
  cover property (@(posedge clk) disable iff (!rst_n) leave && checked && balance == $signed(
      {2'b00, COUNT_W'(ceiling)}
  ));

  // One entry at most holds a key, and it names the flow last written with that key
  a_cache_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cache_hit));

  a_cache_flow_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast && written[upstream_key] |-> fast_flow == shadow[upstream_key]);

  a_cached_refuse_unicast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_refuse |-> fast && fast_checked && upstream_start);

  a_cached_refuse_as_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_take && fast_refuse |-> downstream_op == REL_ABORT && downstream_has_buffer &&
        downstream_buffer == upstream_buffer);

  a_cached_pass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast_take && !fast_refuse |-> downstream_has_buffer == upstream_has_buffer &&
        downstream_buffer == upstream_buffer);

  a_cached_refuse_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) fast_refuse |-> !fast_counted);

  // Keep the grants and units of every flow from the events alone, and expect each decision,
  // cached or looked up, to see the same balance. A cached and a looked-up decision can fall in
  // one cycle, always for two flows.
  logic flow_armed[FLOWS];
  logic flow_fresh[FLOWS];
  logic [COUNT_W-1:0] flow_total[FLOWS];
  logic [COUNT_W-1:0] flow_taken[FLOWS];
  logic cached_decide;
  logic stage_decide;
  logic signed [BALANCE_W-1:0] cached_raw;
  logic signed [BALANCE_W-1:0] cached_balance;
  logic signed [BALANCE_W-1:0] cached_balance_after;
  logic signed [BALANCE_W-1:0] cached_expect;
  logic [COUNT_W-1:0] cached_expect_after;
  logic signed [BALANCE_W-1:0] stage_expect;
  logic [COUNT_W-1:0] stage_expect_after;

  function automatic logic signed [BALANCE_W-1:0] expect_balance(
      input logic [COUNT_W-1:0] granted, input logic [COUNT_W-1:0] spent,
      input logic [POLICE_W-1:0] opening, input logic [POLICE_W-1:0] cap);
    logic signed [BALANCE_W-1:0] raw;
    raw = BALANCE_W'($signed(granted - spent)) + BALANCE_W'(opening);
    return (raw > $signed({2'b00, COUNT_W'(cap)})) ? BALANCE_W'(cap) : raw;
  endfunction

  function automatic logic [COUNT_W-1:0] expect_after(
      input logic [COUNT_W-1:0] granted, input logic [COUNT_W-1:0] spent,
      input logic [POLICE_W-1:0] opening, input logic [POLICE_W-1:0] cap, input logic charge,
      input logic [LEN_W-1:0] length);
    logic signed [BALANCE_W-1:0] raw;
    logic [COUNT_W-1:0] base;
    raw = BALANCE_W'($signed(granted - spent)) + BALANCE_W'(opening);
    base = (raw > $signed({2'b00, COUNT_W'(cap)})) ? granted + COUNT_W'(opening) - COUNT_W'(cap) :
        spent;
    return base + (charge ? COUNT_W'((32'(length) + UNIT_BYTES - 1) / UNIT_BYTES) : '0);
  endfunction

  assign cached_decide = fast_take && fast_checked;
  assign stage_decide = leave && checked;

  assign cached_raw = BALANCE_W'($signed(fast_total - fast_taken)) + BALANCE_W'(start);
  assign cached_balance = (cached_raw > $signed(
      {2'b00, COUNT_W'(ceiling)}
  )) ? BALANCE_W'(ceiling) : cached_raw;
  assign cached_balance_after = BALANCE_W'($signed(
      fast_total - fast_taken_after
  )) + BALANCE_W'(start);

  assign cached_expect = expect_balance(
      flow_total[fast_flow], flow_taken[fast_flow], start, ceiling
  );
  assign cached_expect_after = expect_after(
      flow_total[fast_flow], flow_taken[fast_flow], start, ceiling, fast_counted, upstream_length
  );
  assign stage_expect = expect_balance(flow_total[s2_flow], flow_taken[s2_flow], start, ceiling);
  assign stage_expect_after = expect_after(
      flow_total[s2_flow], flow_taken[s2_flow], start, ceiling, counted, s2_length
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        flow_armed[f] <= 1'b0;
        flow_fresh[f] <= 1'b0;
      end
    end else begin
      if (grant_valid) begin
        flow_total[grant_flow] <= flow_fresh[grant_flow] ? COUNT_W'(grant_write_units) :
            flow_total[grant_flow] + COUNT_W'(grant_write_units);
        flow_fresh[grant_flow] <= 1'b0;
      end
      if (stage_decide) flow_taken[s2_flow] <= stage_expect_after;
      if (cached_decide) flow_taken[fast_flow] <= cached_expect_after;
      for (int b = 0; b < BANKS; b++) begin
        if (adopt[b] && 32'(adopt_flow[b]) < FLOWS) begin
          flow_armed[FLOW_INDEX_W'(adopt_flow[b])] <= 1'b1;
          flow_fresh[FLOW_INDEX_W'(adopt_flow[b])] <= 1'b1;
          flow_total[FLOW_INDEX_W'(adopt_flow[b])] <= '0;
          flow_taken[FLOW_INDEX_W'(adopt_flow[b])] <= '0;
        end
      end
      if (config_write && 32'(config_flow) < FLOWS) flow_armed[FLOW_INDEX_W'(config_flow)] <= 1'b0;
    end
  end

  a_decisions_two_flows :
  assert property (@(posedge clk) disable iff (!rst_n)
    cached_decide && stage_decide |-> fast_flow != s2_flow);

  a_cached_decision_armed :
  assert property (@(posedge clk) disable iff (!rst_n) cached_decide |-> flow_armed[fast_flow]);

  a_stage_decision_armed :
  assert property (@(posedge clk) disable iff (!rst_n) stage_decide |-> flow_armed[s2_flow]);

  a_cached_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
    cached_decide |-> cached_balance == cached_expect);

  a_cached_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    cached_decide |-> fast_taken_after == cached_expect_after);

  a_stage_balance :
  assert property (@(posedge clk) disable iff (!rst_n) stage_decide |-> balance == stage_expect);

  a_stage_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_decide |-> taken_after == stage_expect_after);

  a_cached_overdraft_below_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    cached_decide |-> cached_balance_after > -$signed(
      BALANCE_W'(MAX_PKT_UNITS)
  ));

  c_cached_behind_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
    intake && upstream_lookup && cache_hit != '0 && hazard);

  c_decisions_beside :
  cover property (@(posedge clk) disable iff (!rst_n) cached_decide && stage_decide);

endmodule

bind afa_ebuf_police afa_ebuf_police_check #(
    .BALANCE_W(BALANCE_W),
    .KEY_W(KEY_W),
    .FLOW_INDEX_W(FLOW_INDEX_W),
    .MAP_SLOTS(MAP_SLOTS),
    .ENTRIES(ENTRIES),
    .BANKS(BANKS)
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
    .ceiling              (ceiling),
    .config_write         (police.config_write),
    .upstream_ready       (upstream.ready),
    .intake               (intake),
    .upstream_key         (upstream_key),
    .move                 (move),
    .s1_valid             (s1_valid),
    .s1_forward           (s1_forward),
    .s2_valid             (s2_valid),
    .s2_forward           (s2_forward),
    .upstream_start       (upstream_start),
    .pass_s2              (pass_s2),
    .downstream_valid     (downstream.valid),
    .downstream_ready     (downstream.ready),
    .map_flow             (map_flow),
    .map_write            (map_write),
    .map_waddr            (map_waddr),
    .map_wslot            (map_wslot),
    .map_wflow            (map_wflow),
    .map_wdata            (map_wdata),
    .upstream_lookup      (upstream_lookup),
    .upstream_sop         (upstream.meta.sop),
    .upstream_length      (upstream.meta.length),
    .upstream_has_buffer  (upstream.has_buffer),
    .upstream_buffer      (upstream.buffer),
    .fast                 (fast),
    .hazard               (hazard),
    .fast_take            (fast_take),
    .fast_checked         (fast_checked),
    .fast_refuse          (fast_refuse),
    .fast_counted         (fast_counted),
    .cache_hit            (cache_hit),
    .fast_flow            (hit_entry.flow),
    .fast_total           (hit_entry.total),
    .fast_taken           (hit_entry.taken.taken),
    .fast_taken_after     (fast_taken_next.taken),
    .s2_flow              (s2_flow),
    .s2_length            (s2_meta.length),
    .grant_valid          (grant_valid),
    .grant_flow           (grant_flow),
    .grant_write_units    (grant_units),
    .adopt                (police.adopt),
    .adopt_flow           (police.adopt_flow),
    .config_flow          (police.config_flow)
);
