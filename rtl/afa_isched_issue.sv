// Ingress scheduler dequeue issue

module afa_isched_issue
  import afa_pkg::*;
  import afa_isched_pkg::*;
#(
    parameter  afa_size_t   SZ     = SIZE_FULL,
    parameter  int unsigned EOPS_W = 16,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic clk,
    input logic rst_n,
    input logic [7:0][3:0] class_weight,
    input logic [3:0] mc_weight,
    input logic [15:0] mc_settle_cycles,

    // Multicast enqueue events and announcements
    input logic                  mc_event_valid,
    input logic [           2:0] mc_event_class,
    input logic                  mc_event_eop,
    input logic                  head_valid,
    input logic                  head_mcast,
    input logic [           2:0] head_class,
    input logic [MC_GROUP_W-1:0] head_group,

    afa_issue_if.issue issue,
    afa_pick_if.scheduler pick,
    afa_deq_if.source deq,

    // Arrivals, for the flushed count
    input logic               arrive_valid,
    input logic [ VOQ_IW-1:0] arrive_voq,
    input logic [COUNT_W-1:0] arrive_enqueued,
    input logic [ EOPS_W-1:0] arrive_eops,

    // Flush operation
    input  logic               flush_op_valid,
    input  logic [ VOQ_IW-1:0] flush_op_voq,
    input  logic [COUNT_W-1:0] flush_op_enqueued,
    input  logic [ EOPS_W-1:0] flush_op_eops,
    output logic               flush_slot_busy,

    // Flush completion
    output logic               flush_done_valid,
    output logic [ VOQ_IW-1:0] flush_done_voq,
    output logic [COUNT_W-1:0] flush_done_enqueued,
    output logic               flush_done_more,

    // Dequeued count table
    input  logic               lookup_read,
    input  logic [ VOQ_IW-1:0] lookup_voq,
    output logic [COUNT_W-1:0] lookup_dequeued,
    output logic [ EOPS_W-1:0] lookup_eops,
    output logic               last_write_valid,
    output logic [ VOQ_IW-1:0] last_write_voq,
    output logic [COUNT_W-1:0] last_write_dequeued,
    output logic [ EOPS_W-1:0] last_write_eops,

    output logic cell_sent,
    output logic cell_abandoned,
    output logic voq_flushed
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned ENTRY_W = COUNT_W + EOPS_W;

  typedef struct packed {
    afa_deq_op_e       op;
    logic              mcast;
    logic [VOQ_IW-1:0] voq;
    logic [LINK_W-1:0] link;
    logic              walk;
    logic              by_buffer;
    logic [IBUF_W-1:0] buffer;
  } deq_entry_t;

  logic [7:0] class_request;

  // Multicast lane
  logic mc_request;
  logic mc_walk;
  logic [2:0] mc_class;
  logic mc_send;
  logic mc_send_free;
  logic [IBUF_W-1:0] mc_buffer;
  logic [LINK_W-1:0] mc_link;
  logic mc_pick;

  // Issue choice
  logic deq_space;
  logic flush_held;
  logic flush_waiting;
  logic flush_report;
  logic flush_arrival_now;
  logic [VOQ_IW-1:0] flush_held_voq;
  logic [COUNT_W-1:0] flush_held_enqueued;
  logic [EOPS_W-1:0] flush_held_eops;
  logic flush_arrival;
  logic [COUNT_W-1:0] flush_enqueued;
  logic [EOPS_W-1:0] flush_eops;
  logic class_grant_valid;
  logic [2:0] class_grant;
  logic [7:0][SLOT_IW-1:0] class_index;
  logic [7:0] class_dest_ok;
  logic unicast_found;
  logic unicast_dest_ok;
  logic [SLOT_IW-1:0] unicast_index;
  logic [SLOT_IW-1:0] slot_pointer;
  logic [1:0] lane_request;
  logic [1:0][3:0] lane_weight;
  logic lane_grant_valid;
  logic lane_grant;
  issue_e issue_op;
  logic [SLOT_IW-1:0] issue_index;

  // Stage 1 and the dequeue FIFO
  logic stage1_valid;
  logic stage1_pick;
  afa_deq_op_e stage1_op;
  logic stage1_mcast;
  logic [VOQ_IW-1:0] stage1_voq;
  logic [ADAPTER_W-1:0] stage1_dest;
  logic [LINK_W-1:0] stage1_mc_link;
  logic stage1_walk;
  logic stage1_by_buffer;
  logic [IBUF_W-1:0] stage1_buffer;
  logic table_write;
  logic [VOQ_IW-1:0] table_write_voq;
  logic [COUNT_W-1:0] table_write_dequeued;
  logic [EOPS_W-1:0] table_write_eops;
  deq_entry_t [FIFO_DEPTH-1:0] fifo;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic fifo_push;
  logic fifo_pop;

  // Count the sendable slots of each class
  always_comb begin
    class_request = '0;
    for (int s = 0; s < SLOTS; s++) if (issue.send_ok[s]) class_request[issue.send_class[s]] = 1'b1;
  end

  // Choose the class by weight, then the stream round robin
  afa_isched_wrr #(
      .N(8),
      .WEIGHT_W(4)
  ) u_class_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (class_request),
      .weight     (class_weight),
      .advance    (issue_op == ISSUE_UNICAST),
      .grant_valid(class_grant_valid),
      .grant      (class_grant)
  );

  // Find every class's next stream at once, so the class choice only selects one
  always_comb begin
    for (int c = 0; c < 8; c++) begin
      logic found_high;
      logic [SLOT_IW-1:0] first_high;
      logic [SLOT_IW-1:0] first_any;
      found_high = 1'b0;
      first_high = '0;
      first_any  = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (issue.send_ok[s] && issue.send_class[s] == 3'(c)) begin
          first_any = SLOT_IW'(s);
          if (SLOT_IW'(s) >= slot_pointer) begin
            found_high = 1'b1;
            first_high = SLOT_IW'(s);
          end
        end
      end
      class_index[c] = found_high ? first_high : first_any;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) slot_pointer <= '0;
    else if (issue_op == ISSUE_UNICAST) slot_pointer <= issue_index + SLOT_IW'(1);
  end

  assign unicast_found = class_grant_valid;
  assign unicast_index = class_index[class_grant];

  // Check each class's next stream against this cycle's dest_ok beside the class choice
  always_comb begin
    for (int c = 0; c < 8; c++) class_dest_ok[c] = issue.dest_ok_now[class_index[c]];
  end

  assign unicast_dest_ok = class_dest_ok[class_grant];

  // Weigh multicast against unicast
  afa_isched_mcast #(
      .SZ(SZ)
  ) u_mcast (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid  (mc_event_valid),
      .event_class  (mc_event_class),
      .event_eop    (mc_event_eop),
      .head_valid   (head_valid),
      .head_mcast   (head_mcast),
      .head_class   (head_class),
      .head_group   (head_group),
      .bucket_link  (pick.mc_bucket_link),
      .link_ok      (pick.link_ok),
      .settle_cycles(mc_settle_cycles),
      .request      (mc_request),
      .walk         (mc_walk),
      .walk_class   (mc_class),
      .send         (mc_send),
      .send_free    (mc_send_free),
      .send_buffer  (mc_buffer),
      .send_link    (mc_link),
      .granted      (issue_op == ISSUE_MCAST),
      .walked       (deq.walked),
      .walked_buffer(deq.walked_buffer),
      .walked_eop   (deq.walked_eop)
  );

  assign mc_pick = mc_send && !mc_send_free;
  assign lane_request = {mc_request, class_grant_valid && unicast_found};
  assign lane_weight = {mc_weight, 4'd1};

  afa_isched_wrr #(
      .N(2),
      .WEIGHT_W(4)
  ) u_lane_wrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lane_request),
      .weight     (lane_weight),
      .advance    (issue_op == ISSUE_UNICAST || issue_op == ISSUE_MCAST),
      .grant_valid(lane_grant_valid),
      .grant      (lane_grant)
  );

  // Choose the operation of this cycle
  assign deq_space = (32'(fifo_count) + 32'(stage1_valid)) < FIFO_DEPTH;

  always_comb begin
    issue_op = ISSUE_NONE;
    issue_index = '0;
    if (flush_report && flush_waiting) begin
      issue_op = ISSUE_FLUSH_DONE;
    end else if (issue.kill_found) begin
      issue_op = ISSUE_KILL;
      issue_index = issue.kill_index;
    end else if (deq_space) begin
      if (flush_held && !issue.flush_conflict) begin
        issue_op = ISSUE_FLUSH;
      end else if (issue.free_found) begin
        issue_op = ISSUE_FREE;
        issue_index = issue.free_index;
      end else if (lane_grant_valid) begin
        if (lane_grant) begin
          issue_op = ISSUE_MCAST;
        end else begin
          // Hold the cell when its destination lost dest_ok this cycle
          if (unicast_dest_ok) issue_op = ISSUE_UNICAST;
          issue_index = unicast_index;
        end
      end
    end
  end

  assign issue.op = issue_op;
  assign issue.index = issue_index;
  assign issue.flush_waiting = flush_waiting;
  assign issue.flush_voq = flush_held_voq;

  // Flushes
  //
  // A flush is held until a dequeue cycle is free, issued, and then waits for the ingress buffer
  // to report it on deq.flushed. The buffer frees every cell whose enqueue event came before the
  // report, so the arrivals of the VOQ are added to the flushed count until the cycle before the
  // report, and Q is set to that count when the report comes. An arrival in the report cycle
  // stays queued.
  assign flush_slot_busy = flush_held || flush_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_held <= 1'b0;
    else if (flush_op_valid) flush_held <= 1'b1;
    else if (issue_op == ISSUE_FLUSH || (flush_held && issue.flush_conflict)) flush_held <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_waiting <= 1'b0;
      flush_report  <= 1'b0;
    end else begin
      if (issue_op == ISSUE_FLUSH) flush_waiting <= 1'b1;
      else if (issue_op == ISSUE_FLUSH_DONE) flush_waiting <= 1'b0;
      flush_report <= deq.flushed;
    end
  end

  // Add cells that arrive until the report, because the ingress buffer frees them too
  assign flush_arrival_now = arrive_valid && arrive_voq == flush_held_voq;
  assign flush_arrival = (flush_held || (flush_waiting && !flush_report)) && flush_arrival_now;
  assign flush_enqueued = flush_arrival ? arrive_enqueued : flush_held_enqueued;
  assign flush_eops = flush_arrival ? arrive_eops : flush_held_eops;

  always_ff @(posedge clk) begin
    if (flush_op_valid) begin
      flush_held_voq <= flush_op_voq;
      flush_held_enqueued <= flush_op_enqueued;
      flush_held_eops <= flush_op_eops;
    end else begin
      flush_held_enqueued <= flush_enqueued;
      flush_held_eops <= flush_eops;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flush_done_valid <= 1'b0;
    else flush_done_valid <= issue_op == ISSUE_FLUSH_DONE;
  end

  always_ff @(posedge clk) begin
    flush_done_voq <= flush_held_voq;
    flush_done_enqueued <= flush_held_enqueued;
    flush_done_more <= flush_arrival_now;
  end

  // Stage 1 picks the link and writes the dequeued count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage1_pick  <= 1'b0;
      table_write  <= 1'b0;
    end else begin
      stage1_valid <= issue_op == ISSUE_FLUSH || issue_op == ISSUE_FREE || issue_op == ISSUE_UNICAST
          || issue_op == ISSUE_MCAST;
      stage1_pick <= issue_op == ISSUE_UNICAST || (issue_op == ISSUE_MCAST && mc_pick);
      table_write <= issue_op == ISSUE_FLUSH_DONE || issue_op == ISSUE_KILL || issue_op == ISSUE_FREE
          || issue_op == ISSUE_UNICAST;
    end
  end

  always_ff @(posedge clk) begin
    stage1_mcast <= issue_op == ISSUE_MCAST;
    stage1_dest <= issue.dest;
    stage1_mc_link <= mc_link;
    stage1_walk <= issue_op == ISSUE_MCAST && mc_walk;
    stage1_by_buffer <= issue_op == ISSUE_MCAST && mc_send;
    case (issue_op)
      ISSUE_FLUSH: begin
        stage1_op  <= DEQ_FLUSH;
        stage1_voq <= flush_held_voq;
      end
      ISSUE_FLUSH_DONE: begin
        table_write_voq <= flush_held_voq;
        table_write_dequeued <= flush_held_enqueued;
        table_write_eops <= flush_held_eops;
      end
      ISSUE_FREE: begin
        stage1_op <= DEQ_FREE;
        stage1_voq <= issue.voq;
        table_write_voq <= issue.voq;
        table_write_dequeued <= issue.next_dequeued;
        table_write_eops <= issue.next_deq_eops;
      end
      ISSUE_MCAST: begin
        stage1_op <= (mc_send && mc_send_free) ? DEQ_FREE : DEQ_SEND;
        stage1_voq <= VOQ_IW'(mc_class);
        table_write_voq <= issue.voq;
        table_write_dequeued <= issue.next_dequeued;
        table_write_eops <= issue.next_deq_eops;
      end
      ISSUE_KILL: begin
        stage1_op <= DEQ_SEND;
        stage1_voq <= issue.voq;
        table_write_voq <= issue.voq;
        table_write_dequeued <= issue.dequeued;
        table_write_eops <= issue.deq_eops;
      end
      default: begin
        stage1_op <= DEQ_SEND;
        stage1_voq <= issue.voq;
        table_write_voq <= issue.voq;
        table_write_dequeued <= issue.next_dequeued;
        table_write_eops <= issue.next_deq_eops;
      end
    endcase
  end

  // The multicast lane reads the buffer of its send from RAM during stage 1
  assign stage1_buffer = mc_buffer;

  assign pick.valid = stage1_pick;
  assign pick.mcast = stage1_mcast;
  assign pick.dest = stage1_dest;
  assign pick.mc_link = stage1_mc_link;

  // Keep Q, entries never written read as zero
  logic [SZ.voqs-1:0] written;
  logic lookup_written;
  logic [ENTRY_W-1:0] lookup_rdata;

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(ENTRY_W),
      .COLLISION("DISCARD")
  ) u_dequeued (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(table_write),
      .waddr(table_write_voq),
      .wdata({table_write_dequeued, table_write_eops})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (table_write) written[table_write_voq] <= 1'b1;
  end

  always_ff @(posedge clk) lookup_written <= written[lookup_voq];

  assign lookup_dequeued = lookup_written ? lookup_rdata[ENTRY_W-1:EOPS_W] : '0;
  assign lookup_eops = lookup_written ? lookup_rdata[EOPS_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) last_write_valid <= 1'b0;
    else last_write_valid <= table_write;
  end

  always_ff @(posedge clk) begin
    last_write_voq <= table_write_voq;
    last_write_dequeued <= table_write_dequeued;
    last_write_eops <= table_write_eops;
  end

  // Queue the dequeue commands, the link is reserved one stage earlier
  assign fifo_push = stage1_valid;
  assign fifo_pop  = deq.valid && deq.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count <= '0;
    end else begin
      fifo_count <= fifo_count + $bits(fifo_count)'(fifo_push) - $bits(fifo_count)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (fifo_pop) begin
        if (i < FIFO_DEPTH - 1) fifo[i] <= fifo[i+1];
        if (fifo_push && 32'(fifo_count) - 1 == i) begin
          fifo[i].op <= stage1_op;
          fifo[i].mcast <= stage1_mcast;
          fifo[i].voq <= stage1_voq;
          fifo[i].link <= stage1_pick ? pick.link : '0;
          fifo[i].walk <= stage1_walk;
          fifo[i].by_buffer <= stage1_by_buffer;
          fifo[i].buffer <= stage1_buffer;
        end
      end else if (fifo_push && 32'(fifo_count) == i) begin
        fifo[i].op <= stage1_op;
        fifo[i].mcast <= stage1_mcast;
        fifo[i].voq <= stage1_voq;
        fifo[i].link <= stage1_pick ? pick.link : '0;
        fifo[i].walk <= stage1_walk;
        fifo[i].by_buffer <= stage1_by_buffer;
        fifo[i].buffer <= stage1_buffer;
      end
    end
  end

  assign deq.valid = fifo_count != '0;
  assign deq.op = fifo[0].op;
  assign deq.mcast = fifo[0].mcast;
  assign deq.voq = VOQ_W'(fifo[0].voq);
  assign deq.link = fifo[0].link;
  assign deq.walk = fifo[0].walk;
  assign deq.by_buffer = fifo[0].by_buffer;
  assign deq.buffer = fifo[0].buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_sent <= 1'b0;
      cell_abandoned <= 1'b0;
      voq_flushed <= 1'b0;
    end else begin
      cell_sent <= issue_op == ISSUE_UNICAST || (issue_op == ISSUE_MCAST && mc_pick);
      cell_abandoned <= issue_op == ISSUE_FREE || (issue_op == ISSUE_MCAST && mc_send && mc_send_free);
      voq_flushed <= issue_op == ISSUE_FLUSH;
    end
  end


endmodule
