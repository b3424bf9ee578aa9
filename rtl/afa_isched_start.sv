// Ingress scheduler packet starts

module afa_isched_start
  import afa_pkg::*;
  import afa_isched_pkg::*;
#(
    parameter  afa_size_t   SZ           = SIZE_FULL,
    parameter  int unsigned EOPS_W       = 16,
    localparam int unsigned VOQ_IW       = $clog2(SZ.voqs),
    localparam int unsigned GROUPS       = SZ.voqs / 8,
    localparam int unsigned GROUP_IW     = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned SWEEP        = (GROUPS < 16) ? GROUPS : 16,
    localparam int unsigned SWEEP_BLOCKS = GROUPS / SWEEP,
    localparam int unsigned SWEEP_IW     = (SWEEP_BLOCKS > 1) ? $clog2(SWEEP_BLOCKS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0][3:0] class_weight,

    afa_group_if.user group,
    afa_head_if.sink head,
    input logic [255:0] dest_startable,

    // Registered head announcement, for the slots
    output logic                   head_valid,
    output logic                   head_mcast,
    output logic [     VOQ_IW-1:0] head_voq,
    output logic [PKT_UNITS_W-1:0] head_units,
    output logic [ MC_GROUP_W-1:0] head_group,
    output logic [PKT_COUNT_W-1:0] head_number,

    // Events that can enable a start
    input logic                           arrive_valid,
    input logic             [ VOQ_IW-1:0] arrive_voq,
    input logic                           arrive_sop,
    input logic                           arrive_eop,
    input logic             [COUNT_W-1:0] arrive_enqueued,
    input logic             [ EOPS_W-1:0] arrive_eops,
    input afa_isched_ring_t               arrive_ring,
    input logic                           credit_wake_valid,
    input logic             [ VOQ_IW-1:0] credit_wake_voq,

    // Slot retire and flush completion
    input logic                 retire_valid,
    input logic [   VOQ_IW-1:0] retire_voq,
    input logic [ADAPTER_W-1:0] retire_dest,
    input logic                 retire_more,
    input logic                 retire_empty,
    input logic                 retire_standby,
    input logic                 retire_handover,
    input logic                 flush_done_valid,
    input logic [   VOQ_IW-1:0] flush_done_voq,
    input logic                 flush_done_more,

    // Flush requests from the age-out logic
    input  logic              flush_request_valid,
    input  logic [VOQ_IW-1:0] flush_request_voq,
    output logic              flush_request_ready,
    input  logic              flush_slot_busy,

    // Register reads of C and Q
    input  logic               lookup_request,
    input  logic [ VOQ_IW-1:0] lookup_request_voq,
    output logic               lookup_done,
    output logic [COUNT_W-1:0] lookup_credit,
    output logic [COUNT_W-1:0] lookup_dequeued,

    // Table read ports and last writes
    output logic                           table_read,
    output logic             [ VOQ_IW-1:0] table_voq,
    input  logic             [COUNT_W-1:0] table_credit,
    input  logic             [COUNT_W-1:0] table_enqueued,
    input  logic             [ EOPS_W-1:0] table_enq_eops,
    input  afa_isched_ring_t               table_arrived,
    input  logic             [COUNT_W-1:0] table_dequeued,
    input  logic             [ EOPS_W-1:0] table_deq_eops,
    input  logic                           credit_write_valid,
    input  logic             [ VOQ_IW-1:0] credit_write_voq,
    input  logic             [COUNT_W-1:0] credit_write_value,
    input  logic                           arrival_write_valid,
    input  logic             [ VOQ_IW-1:0] arrival_write_voq,
    input  logic             [COUNT_W-1:0] arrival_write_enqueued,
    input  logic             [ EOPS_W-1:0] arrival_write_eops,
    input  afa_isched_ring_t               arrival_write_ring,
    input  logic                           sched_write_valid,
    input  logic             [ VOQ_IW-1:0] sched_write_voq,
    input  logic             [COUNT_W-1:0] sched_write_dequeued,
    input  logic             [ EOPS_W-1:0] sched_write_eops,

    // Slot allocation
    output logic                               alloc_valid,
    output logic             [     VOQ_IW-1:0] alloc_voq,
    output logic             [  ADAPTER_W-1:0] alloc_dest,
    output logic             [    COUNT_W-1:0] alloc_dequeued,
    output logic             [     EOPS_W-1:0] alloc_deq_eops,
    output logic             [    COUNT_W-1:0] alloc_enqueued,
    output logic             [     EOPS_W-1:0] alloc_enq_eops,
    output logic                               alloc_known,
    output logic             [PKT_UNITS_W-1:0] alloc_units,
    output afa_isched_ring_t                   alloc_ring,
    output logic             [    COUNT_W-1:0] alloc_credit,
    input  logic                               alloc_accept,
    input  logic                               alloc_standby,

    // VOQs waiting for a stream held by another VOQ
    output logic [SZ.voqs-1:0] stream_waiting,

    // Flush operation toward the slots
    output logic               flush_op_valid,
    output logic [ VOQ_IW-1:0] flush_op_voq,
    output logic [COUNT_W-1:0] flush_op_enqueued,
    output logic [ EOPS_W-1:0] flush_op_eops
);

  // Stalls and bypasses
  //
  // Stage 0 finds one candidate group per class in flops, stage 1 picks the class and clears the
  // candidate bit, stage 2 reads the count tables, stages 3 and 4 each fold in the table writes of
  // the cycle before, and stage 4 decides. Bypasses are by VOQ at stages 3 and 4: C from the credit
  // lane, E, its end-of-packet count and the ring of lengths that arrived within the lookahead from
  // the arrival lane, Q and its end-of-packet count from the issue stage, and the ring of announced
  // lengths. The head length comes from either ring, and the new slot takes the two merged. The
  // arrival and announcement of the deciding cycle go straight into the new slot. Any write in the
  // deciding cycle that can allow a start also sets the candidate bit, so the VOQ is decided again.
  //
  // This pipeline starts only the first packet of a run. The slot then starts each following
  // packet of its VOQ itself, in the cycle it issues the last cell of the one before, so back-to-
  // back packets of one VOQ leave at one cell a cycle. Every announcement is written to the ring
  // by packet number, whether or not a slot holds the VOQ, so nothing is handed back at retire.
  //
  // Stalls: a start that meets a full slot table, a stream that already has a standby slot or an
  // unreachable destination sets its candidate bit again. A flush waits while another is in stages
  // 2 to 4 or held by the slots, and a register read waits for the one before it. The slots count
  // each cell in the cycle it is picked, so back-to-back cells of one VOQ need no bypass. A slot
  // that has chained packets waits after its last one until their late announcements have
  // arrived, and only then retires.

  typedef enum logic [1:0] {
    OP_START,
    OP_FLUSH,
    OP_LOOKUP
  } op_e;

  localparam int unsigned VOQ_LOW_W = VOQ_IW / 2;
  localparam int unsigned VOQ_HIGH_W = VOQ_IW - VOQ_LOW_W;

  // One-hot of a VOQ, from a decode of each half of its number
  function automatic logic [SZ.voqs-1:0] voq_bit(input logic enable, input logic [VOQ_IW-1:0] voq);
    logic [(1<<VOQ_HIGH_W)-1:0] high;
    logic [(1<<VOQ_LOW_W)-1:0] low;
    logic [SZ.voqs-1:0] result;
    for (int h = 0; h < (1 << VOQ_HIGH_W); h++)
    high[h] = enable && voq[VOQ_IW-1:VOQ_LOW_W] == VOQ_HIGH_W'(h);
    for (int l = 0; l < (1 << VOQ_LOW_W); l++) low[l] = voq[VOQ_LOW_W-1:0] == VOQ_LOW_W'(l);
    for (int v = 0; v < SZ.voqs; v++) result[v] = high[v>>VOQ_LOW_W] && low[v%(1<<VOQ_LOW_W)];
    return result;
  endfunction

  // Per-VOQ state bits
  logic [SZ.voqs-1:0] start_candidate;
  logic [SZ.voqs-1:0] active;
  logic [SZ.voqs-1:0] idle_start;
  logic [SZ.voqs-1:0] empty;
  logic [GROUPS-1:0][7:0] stream_blocked;
  logic [GROUPS-1:0][7:0] stream_standby;
  logic [GROUPS-1:0] group_ok;
  logic [SZ.voqs-1:0] candidate_clear;
  logic [SZ.voqs-1:0] candidate_set;
  logic [SZ.voqs-1:0] active_clear;
  logic [SZ.voqs-1:0] active_set;
  logic [SZ.voqs-1:0] idle_clear;
  logic [SZ.voqs-1:0] idle_set;
  logic [SZ.voqs-1:0] empty_clear;
  logic [SZ.voqs-1:0] empty_set;
  logic empty_arrive;
  logic [SWEEP_IW-1:0] sweep_block;
  logic [SWEEP_BLOCKS-1:0][SWEEP-1:0][ADAPTER_W-1:0] sweep_dest;
  logic [SWEEP_BLOCKS-1:0][SWEEP-1:0] sweep_valid;
  logic [SWEEP-1:0] sweep_ok;
  logic [GROUP_IW-1:0] stage3_group;
  logic stage4_group_ok;

  // Stage 0, one candidate group per class
  logic [SZ.voqs-1:0] eligible;
  logic [7:0][GROUP_IW-1:0] group_pointer;
  logic [7:0] class_found;
  logic [7:0][GROUP_IW-1:0] class_group;

  // Stage 1
  logic [7:0] stage1_found;
  logic [7:0][GROUP_IW-1:0] stage1_group;
  logic [7:0] stage1_request;
  logic class_grant_valid;
  logic [2:0] class_grant;
  logic stage1_take_start;
  logic stage1_take_flush;
  logic stage1_take_lookup;
  logic [VOQ_IW-1:0] stage1_start_voq;
  logic flush_in_flight;

  // Stages 2 to 4
  logic stage2_valid;
  op_e stage2_op;
  logic [VOQ_IW-1:0] stage2_voq;
  logic stage3_valid;
  op_e stage3_op;
  logic [VOQ_IW-1:0] stage3_voq;
  logic stage4_valid;
  op_e stage4_op;
  logic [VOQ_IW-1:0] stage4_voq;

  afa_isched_ring_t ring_rdata;
  logic [SZ.voqs-1:0] ring_written;
  logic ring_read_written;
  logic last_head_valid;
  logic [VOQ_IW-1:0] last_head_voq;
  logic [PKT_UNITS_W-1:0] last_head_units;
  logic [PKT_COUNT_W-1:0] last_head_number;

  logic [COUNT_W-1:0] stage3_credit;
  logic [COUNT_W-1:0] stage3_enqueued;
  logic [EOPS_W-1:0] stage3_enq_eops;
  logic [COUNT_W-1:0] stage3_dequeued;
  logic [EOPS_W-1:0] stage3_deq_eops;
  afa_isched_ring_t stage3_ring;
  afa_isched_ring_t stage3_arrived;

  logic [COUNT_W-1:0] stage4_credit_q;
  logic [COUNT_W-1:0] stage4_enqueued_q;
  logic [EOPS_W-1:0] stage4_enq_eops_q;
  logic [COUNT_W-1:0] stage4_dequeued_q;
  logic [EOPS_W-1:0] stage4_deq_eops_q;
  afa_isched_ring_t stage4_ring_q;
  afa_isched_ring_t stage4_arrived_q;

  logic [COUNT_W-1:0] stage4_credit;
  logic [COUNT_W-1:0] stage4_enqueued;
  logic [EOPS_W-1:0] stage4_enq_eops;
  logic [COUNT_W-1:0] stage4_dequeued;
  logic [EOPS_W-1:0] stage4_deq_eops;
  afa_isched_ring_t stage4_ring;
  afa_isched_ring_t stage4_arrived;

  logic [COUNT_W-1:0] credit_margin;
  logic present;
  logic [PKT_COUNT_W-1:0] head_packet;
  logic length_arrived;
  logic length_known;
  logic [PKT_UNITS_W-1:0] length_units;
  afa_isched_ring_t alloc_arrived;
  afa_isched_ring_t alloc_announced;
  logic alloc_from_arrival;
  logic alloc_arrival;
  logic alloc_head;
  logic rule_complete;
  logic rule_arriving;
  logic rule_idle;
  logic rule_met;
  logic [GROUP_IW-1:0] stage4_group;
  logic start_now;
  logic start_retry;

  logic [ADAPTER_W-1:0] alloc_dest_index;
  logic block_valid;

  // Register the head announcement
  always_ff @(posedge clk) begin
    if (!rst_n) head_valid <= 1'b0;
    else head_valid <= head.valid && (head.mcast || 32'(head.voq) < SZ.voqs);
  end

  always_ff @(posedge clk) begin
    head_mcast <= head.mcast;
    head_voq <= VOQ_IW'(head.voq);
    head_units <= head.pkt_units;
    head_group <= head.mc_group;
    head_number <= head.number;
  end

  // Keep every unicast announcement, a late one of a flushed packet only fills an unused entry
  logic head_unicast;
  assign head_unicast = head_valid && !head_mcast;

  // One RAM per ring entry, the first write of a VOQ clears its other entries
  afa_isched_ahead_t head_entry;
  assign head_entry = '{
          valid: 1'b1,
          tag: head_number[PKT_COUNT_W-1:AHEAD_W],
          pkt_units: head_units
      };

  for (genvar e = 0; e < HEAD_LOOKAHEAD; e++) begin : g_ring
    logic entry_hit;
    assign entry_hit = head_number[AHEAD_W-1:0] == AHEAD_W'(e);

    afa_ram_1r1w #(
        .DEPTH(SZ.voqs),
        .WIDTH($bits(afa_isched_ahead_t)),
        .COLLISION("DISCARD")
    ) u_ring (
        .clk  (clk),
        .read (table_read),
        .raddr(table_voq),
        .rdata(ring_rdata[e]),
        .write(head_unicast && (entry_hit || !ring_written[head_voq])),
        .waddr(head_voq),
        .wdata(entry_hit ? head_entry : '0)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ring_written <= '0;
    else ring_written <= ring_written | voq_bit(head_unicast, head_voq);
  end

  always_ff @(posedge clk) ring_read_written <= ring_written[table_voq];

  always_ff @(posedge clk) begin
    if (!rst_n) last_head_valid <= 1'b0;
    else last_head_valid <= head_unicast;
  end

  always_ff @(posedge clk) begin
    last_head_voq    <= head_voq;
    last_head_units  <= head_units;
    last_head_number <= head_number;
  end

  // Refresh the group eligibility hint, SWEEP groups a cycle. Each group reads its destination's
  // state through a 256-way mux, so refreshing every group each cycle would cost one such mux per
  // group. The hint only steers the search. The start itself checks the exact state of its
  // group one cycle behind reachability, so a stale hint costs a retry or a few cycles of delay.
  assign sweep_dest  = group.dest[GROUPS-1:0];
  assign sweep_valid = group.valid[GROUPS-1:0];

  always_comb begin
    for (int k = 0; k < SWEEP; k++)
    sweep_ok[k] = sweep_valid[sweep_block][k] && dest_startable[sweep_dest[sweep_block][k]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_ok <= '0;
      sweep_block <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++)
      if (g / SWEEP == int'(sweep_block)) group_ok[g] <= sweep_ok[g%SWEEP];
      sweep_block <= (sweep_block == SWEEP_IW'(SWEEP_BLOCKS - 1)) ? '0 : sweep_block + SWEEP_IW'(1);
    end
  end

  // Check the group of the start exactly, as the hint was when it held every group
  always_ff @(posedge clk) begin
    if (!rst_n) stage4_group_ok <= 1'b0;
    else stage4_group_ok <= group.valid[stage3_group] && dest_startable[group.dest[stage3_group]];
  end

  // Find one group per class round robin
  always_comb begin
    for (int v = 0; v < SZ.voqs; v++)
    eligible[v] = start_candidate[v] && !active[v] && !stream_standby[v/8][v%8] && group_ok[v/8];
  end

  for (genvar c = 0; c < 8; c++) begin : g_class_find
    logic [GROUPS-1:0] class_eligible;

    always_comb begin
      for (int g = 0; g < GROUPS; g++) class_eligible[g] = eligible[8*g+c];
    end

    afa_isched_find #(
        .N(GROUPS)
    ) u_find (
        .request(class_eligible),
        .pointer(group_pointer[c]),
        .found  (class_found[c]),
        .index  (class_group[c])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stage1_found <= '0;
    else stage1_found <= class_found;
  end

  always_ff @(posedge clk) stage1_group <= class_group;

  // Drop a candidate selected in the previous cycle
  always_comb begin
    for (int c = 0; c < 8; c++)
    stage1_request[c] = stage1_found[c]
          && !(stage2_valid && stage2_op == OP_START
               && stage2_voq == VOQ_IW'({stage1_group[c], 3'(c)}));
  end

  afa_isched_wrr #(
      .N(8),
      .WEIGHT_W(4)
  ) u_class_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (stage1_request),
      .weight     (class_weight),
      .advance    (stage1_take_start),
      .grant_valid(class_grant_valid),
      .grant      (class_grant)
  );

  // Admit register reads first, then flushes, then starts
  assign flush_in_flight = (stage2_valid && stage2_op == OP_FLUSH)
      || (stage3_valid && stage3_op == OP_FLUSH) || (stage4_valid && stage4_op == OP_FLUSH)
      || flush_slot_busy;
  assign stage1_take_lookup = lookup_request && !(stage2_valid && stage2_op == OP_LOOKUP)
      && !(stage3_valid && stage3_op == OP_LOOKUP) && !(stage4_valid && stage4_op == OP_LOOKUP)
      && !lookup_done;
  assign stage1_take_flush = !stage1_take_lookup && flush_request_valid && !flush_in_flight;
  assign stage1_take_start = !stage1_take_lookup && !stage1_take_flush && class_grant_valid;
  assign flush_request_ready = stage1_take_flush;
  assign stage1_start_voq = VOQ_IW'({stage1_group[class_grant], class_grant});

  // Move a class's pointer past each group taken. Starts of one stream that follow a standby start
  // through the pipeline are refused, so the pointer is set back to the first of them, which then
  // takes the next standby slot in turn. Only the first refusal after a start moves it back, to
  // avoid pointing every time at a VOQ that is refused again.
  logic [7:0] pointer_restored;
  logic stream_refused;

  assign stream_refused = alloc_valid && !alloc_accept && alloc_standby;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_pointer <= '0;
      pointer_restored <= '0;
    end else begin
      if (stage1_take_start) begin
        if (stage1_group[class_grant] == GROUP_IW'(GROUPS - 1)) group_pointer[class_grant] <= '0;
        else group_pointer[class_grant] <= stage1_group[class_grant] + GROUP_IW'(1);
      end
      if (stream_refused && !pointer_restored[stage4_voq[2:0]]) begin
        group_pointer[stage4_voq[2:0]] <= stage4_group;
        pointer_restored[stage4_voq[2:0]] <= 1'b1;
      end
      if (start_now) pointer_restored[stage4_voq[2:0]] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
      stage4_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_take_lookup || stage1_take_flush || stage1_take_start;
      stage3_valid <= stage2_valid;
      stage4_valid <= stage3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_take_lookup) begin
      stage2_op  <= OP_LOOKUP;
      stage2_voq <= lookup_request_voq;
    end else if (stage1_take_flush) begin
      stage2_op  <= OP_FLUSH;
      stage2_voq <= flush_request_voq;
    end else begin
      stage2_op  <= OP_START;
      stage2_voq <= stage1_start_voq;
    end
    stage3_op  <= stage2_op;
    stage3_voq <= stage2_voq;
    stage4_op  <= stage3_op;
    stage4_voq <= stage3_voq;
  end

  // Read every table
  assign table_read = stage2_valid;
  assign table_voq  = stage2_voq;

  // Add the writes made while the tables were read
  always_comb begin
    stage3_credit = table_credit;
    stage3_enqueued = table_enqueued;
    stage3_enq_eops = table_enq_eops;
    stage3_dequeued = table_dequeued;
    stage3_deq_eops = table_deq_eops;
    stage3_ring = ring_read_written ? ring_rdata : '0;
    stage3_arrived = table_arrived;
    if (credit_write_valid && credit_write_voq == stage3_voq) stage3_credit = credit_write_value;
    if (arrival_write_valid && arrival_write_voq == stage3_voq) begin
      stage3_enqueued = arrival_write_enqueued;
      stage3_enq_eops = arrival_write_eops;
      stage3_arrived  = arrival_write_ring;
    end
    if (sched_write_valid && sched_write_voq == stage3_voq) begin
      stage3_dequeued = sched_write_dequeued;
      stage3_deq_eops = sched_write_eops;
    end
    if (last_head_valid && last_head_voq == stage3_voq)
      stage3_ring = ring_put(stage3_ring, last_head_number, last_head_units);
  end

  always_ff @(posedge clk) begin
    stage4_credit_q <= stage3_credit;
    stage4_enqueued_q <= stage3_enqueued;
    stage4_enq_eops_q <= stage3_enq_eops;
    stage4_dequeued_q <= stage3_dequeued;
    stage4_deq_eops_q <= stage3_deq_eops;
    stage4_ring_q <= stage3_ring;
    stage4_arrived_q <= stage3_arrived;
  end

  // Add the writes of the next cycle
  always_comb begin
    stage4_credit = stage4_credit_q;
    stage4_enqueued = stage4_enqueued_q;
    stage4_enq_eops = stage4_enq_eops_q;
    stage4_dequeued = stage4_dequeued_q;
    stage4_deq_eops = stage4_deq_eops_q;
    stage4_ring = stage4_ring_q;
    stage4_arrived = stage4_arrived_q;
    if (credit_write_valid && credit_write_voq == stage4_voq) stage4_credit = credit_write_value;
    if (arrival_write_valid && arrival_write_voq == stage4_voq) begin
      stage4_enqueued = arrival_write_enqueued;
      stage4_enq_eops = arrival_write_eops;
      stage4_arrived  = arrival_write_ring;
    end
    if (sched_write_valid && sched_write_voq == stage4_voq) begin
      stage4_dequeued = sched_write_dequeued;
      stage4_deq_eops = sched_write_eops;
    end
    if (last_head_valid && last_head_voq == stage4_voq)
      stage4_ring = ring_put(stage4_ring, last_head_number, last_head_units);
  end

  // Take the head length from either ring
  assign head_packet = PKT_COUNT_W'(stage4_deq_eops);
  assign length_arrived = ring_hit(stage4_arrived, head_packet);
  assign length_known = length_arrived || ring_hit(stage4_ring, head_packet);
  assign length_units = ring_units(
      length_arrived ? stage4_arrived : stage4_ring, head_packet[AHEAD_W-1:0]
  );

  // Apply the start rule
  assign credit_margin = stage4_credit - stage4_dequeued;
  assign present = stage4_enqueued != stage4_dequeued;
  assign rule_complete = length_known && !credit_margin[COUNT_W-1]
      && credit_margin >= COUNT_W'(length_units);
  assign rule_arriving = !credit_margin[COUNT_W-1] && credit_margin >= COUNT_W'(MAX_PKT_UNITS);
  assign rule_idle = idle_start[stage4_voq] && !credit_margin[COUNT_W-1] && credit_margin != '0;
  assign rule_met = present && (rule_complete || rule_arriving || rule_idle);
  assign stage3_group = GROUP_IW'(stage3_voq[VOQ_IW-1:3]);
  assign stage4_group = GROUP_IW'(stage4_voq[VOQ_IW-1:3]);

  // Offer the slot, with this cycle's arrival and announcement folded in
  assign alloc_valid = stage4_valid && stage4_op == OP_START && rule_met && stage4_group_ok
      && !active[stage4_voq];
  assign alloc_voq = stage4_voq;
  assign alloc_dest = group.dest[stage4_group];
  assign alloc_dequeued = stage4_dequeued;
  assign alloc_deq_eops = stage4_deq_eops;
  assign alloc_arrival = arrive_valid && arrive_voq == stage4_voq;
  assign alloc_head = head_unicast && head_voq == stage4_voq;
  assign alloc_enqueued = alloc_arrival ? arrive_enqueued : stage4_enqueued;
  assign alloc_enq_eops = alloc_arrival ? arrive_eops : stage4_enq_eops;
  assign alloc_credit = stage4_credit;
  assign alloc_arrived = alloc_arrival ? arrive_ring : stage4_arrived;
  assign alloc_announced = alloc_head ? ring_put(
      stage4_ring, head_number, head_units
  ) : stage4_ring;
  assign alloc_ring = ring_merge(alloc_arrived, alloc_announced, head_packet);
  assign alloc_from_arrival = ring_hit(alloc_arrived, head_packet);
  assign alloc_known = alloc_from_arrival || ring_hit(alloc_announced, head_packet);
  assign alloc_units = ring_units(
      alloc_from_arrival ? alloc_arrived : alloc_announced, head_packet[AHEAD_W-1:0]
  );

  assign start_now = alloc_valid && alloc_accept;
  assign start_retry = stage4_valid && stage4_op == OP_START && rule_met && !start_now;

  assign flush_op_valid = stage4_valid && stage4_op == OP_FLUSH;
  assign flush_op_voq = stage4_voq;
  assign flush_op_enqueued = alloc_enqueued;
  assign flush_op_eops = alloc_enq_eops;

  always_ff @(posedge clk) begin
    if (!rst_n) lookup_done <= 1'b0;
    else lookup_done <= stage4_valid && stage4_op == OP_LOOKUP;
  end

  always_ff @(posedge clk) begin
    lookup_credit   <= stage4_credit;
    lookup_dequeued <= stage4_dequeued;
  end

  // Decode every write of the per-VOQ bits
  always_comb begin
    candidate_set = voq_bit(arrive_valid && (empty_arrive || arrive_eop), arrive_voq);
    candidate_set |= voq_bit(credit_wake_valid, credit_wake_voq);
    candidate_set |= voq_bit(head_unicast, head_voq);
    candidate_set |= voq_bit(retire_valid && retire_more, retire_voq);
    candidate_set |= voq_bit(flush_done_valid && flush_done_more, flush_done_voq);
    candidate_set |= voq_bit(start_retry, stage4_voq);
  end

  always_comb begin
    empty_set = voq_bit(retire_valid && retire_empty, retire_voq);
    empty_set |= voq_bit(flush_done_valid && !flush_done_more, flush_done_voq);
  end

  assign candidate_clear = voq_bit(stage1_take_start, stage1_start_voq);
  assign active_clear = voq_bit(retire_valid, retire_voq);
  assign active_set = voq_bit(start_now, stage4_voq);
  assign idle_clear = voq_bit(start_now, stage4_voq) | voq_bit(flush_done_valid, flush_done_voq);
  assign idle_set = voq_bit(arrive_valid && arrive_sop && empty_arrive, arrive_voq);
  assign empty_clear = voq_bit(arrive_valid, arrive_voq);
  assign empty_arrive = empty[arrive_voq];

  // Update the per-VOQ bits, a set in the same cycle wins over a clear except for empty, which an
  // arrival clears
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_candidate <= '0;
      active <= '0;
      idle_start <= '0;
      empty <= '1;
    end else begin
      start_candidate <= (start_candidate & ~candidate_clear) | candidate_set;
      active <= (active & ~active_clear) | active_set;
      idle_start <= (idle_start & ~idle_clear) | idle_set;
      empty <= (empty | empty_set) & ~empty_clear;
    end
  end

  assign stream_waiting = start_candidate & stream_blocked;

  // Mark every VOQ of a stream while one of them owns it, and while one waits in a standby slot.
  // A VOQ of an owned stream can still start into the standby slot.
  assign alloc_dest_index = alloc_dest;
  assign block_valid = start_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_blocked <= '0;
      stream_standby <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        if (retire_valid && group.dest[g] == retire_dest) begin
          if (retire_standby || retire_handover) stream_standby[g][retire_voq[2:0]] <= 1'b0;
          else stream_blocked[g][retire_voq[2:0]] <= 1'b0;
        end
        if (block_valid && group.dest[g] == alloc_dest_index) begin
          if (alloc_standby) stream_standby[g][stage4_voq[2:0]] <= 1'b1;
          else stream_blocked[g][stage4_voq[2:0]] <= 1'b1;
        end
      end
    end
  end

endmodule
