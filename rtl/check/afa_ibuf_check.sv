// Ingress buffer checker

module afa_ibuf_check
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned ROW_AW = $clog2(SZ.ibufs / 2),
    localparam int unsigned BUF_AW = $clog2(SZ.ibufs)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic enq_valid,
    input logic enq_ready,
    input logic deq_ready,
    input logic adm_query_valid,
    input logic adm_answer_valid,

    // Buffers
    input logic                          init_active,
    input logic [       1:0]             free_avail,
    input logic [       1:0]             free_pop,
    input logic [       1:0]             free_push,
    input logic [       1:0][ROW_AW-1:0] free_row,
    input logic [       1:0][ROW_AW-1:0] free_push_row,
    input logic [  BUF_AW:0]             free_total,
    input logic                          data_write,
    input logic                          data_write_bank,
    input logic [ROW_AW-1:0]             data_write_row,
    input logic                          data_read,
    input logic                          read_bank,
    input logic                          yield,

    // Queue commits
    input logic                      deq_commit,
    input afa_deq_op_e               deq_op,
    input logic        [TOTAL_W-1:0] deq_queued,
    input logic                      deq_walk,
    input logic                      deq_by_buffer,
    input logic                      deq_free,
    input logic                      walk_free,
    input logic        [        2:0] flushes_in_flight,
    input logic        [        2:0] flush_queued,
    input logic                      walk_busy,
    input logic        [        4:0] announce_count
);

  localparam int unsigned TALLY_W = BUF_AW + 2;

  logic owned[SZ.ibufs];
  logic [TALLY_W-1:0] queued;
  logic [TALLY_W-1:0] sent_in_flight;
  logic [TALLY_W-1:0] flushed_in_flight;
  logic [TALLY_W-1:0] flushed_now;
  logic [TALLY_W-1:0] walked_out;
  logic popped_now;
  logic sent_now;
  logic walked_now;
  logic named_now;

  // A multicast walk takes a cell off its queue, a later command names its buffer to send or free
  assign popped_now = deq_commit && deq_op != DEQ_FLUSH && deq_queued != '0
      && (deq_walk || !deq_by_buffer);
  assign walked_now = popped_now && deq_walk;
  assign named_now = deq_commit && deq_op != DEQ_FLUSH && deq_by_buffer;
  assign sent_now = (popped_now && !deq_walk) || named_now;
  assign flushed_now = (deq_commit && deq_op == DEQ_FLUSH) ? TALLY_W'(deq_queued) : '0;

  // Tally cells queued and cells taken from a queue but not yet freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued            <= '0;
      sent_in_flight    <= '0;
      flushed_in_flight <= '0;
      walked_out        <= '0;
    end else begin
      queued <= queued + TALLY_W'(data_write) - TALLY_W'(popped_now) - flushed_now;
      walked_out <= walked_out + TALLY_W'(walked_now) - TALLY_W'(named_now);
      sent_in_flight <= sent_in_flight + TALLY_W'(sent_now) - TALLY_W'(deq_free);
      flushed_in_flight <= flushed_in_flight + flushed_now - TALLY_W'(walk_free);
    end
  end

  // Every buffer is free, queued or on its way to the free list
  property buffers_conserved;
    @(posedge clk) disable iff (!rst_n)
      32'(free_total) + 32'(queued) + 32'(sent_in_flight) + 32'(flushed_in_flight)
          + 32'(walked_out) == SZ.ibufs;
  endproperty
  assert property (buffers_conserved)
  else
    $error(
        "free %0d + queued %0d + in flight %0d differs from %0d buffers",
        free_total,
        queued,
        sent_in_flight + flushed_in_flight,
        SZ.ibufs
    );

  property send_path_drains;
    @(posedge clk) disable iff (!rst_n) sent_in_flight <= TALLY_W'(3);
  endproperty
  assert property (send_path_drains)
  else $error("more cells in the send path than its stages");

  property flush_path_drains;
    @(posedge clk) disable iff (!rst_n)
      flushes_in_flight == '0 && flush_queued == '0 && !walk_busy |-> flushed_in_flight == '0;
  endproperty
  assert property (flush_path_drains)
  else $error("free path went idle with %0d flushed cells not freed", flushed_in_flight);

  // Ownership of every buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '{default: 1'b0};
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (free_pop[b]) owned[{free_row[b], 1'(b)}] <= 1'b1;
        if (free_push[b]) owned[{free_push_row[b], 1'(b)}] <= 1'b0;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    property pop_free_buffer;
      @(posedge clk) disable iff (!rst_n) free_pop[b] |-> free_avail[b] && !owned[{free_row[b], 1'(b)}];
    endproperty
    assert property (pop_free_buffer)
    else $error("bank %0d handed out a buffer that is not free", b);

    property push_owned_buffer;
      @(posedge clk) disable iff (!rst_n) free_push[b] |-> owned[{
        free_push_row[b], 1'(b)
      }];
    endproperty
    assert property (push_owned_buffer)
    else $error("bank %0d took back a buffer that was free", b);
  end

  property write_taken_buffer;
    @(posedge clk) disable iff (!rst_n)
      data_write |-> free_pop[data_write_bank] && free_row[data_write_bank] == data_write_row;
  endproperty
  assert property (write_taken_buffer)
  else $error("data written to a buffer not taken from a free list");

  property write_finds_buffer;
    @(posedge clk) disable iff (!rst_n) data_write |-> free_avail[data_write_bank];
  endproperty
  assert property (write_finds_buffer)
  else $error("admitted cell found no free buffer");

  // Bank steering
  property read_and_write_apart;
    @(posedge clk) disable iff (!rst_n) data_write && data_read |-> data_write_bank != read_bank;
  endproperty
  assert property (read_and_write_apart)
  else $error("read and write met in one bank");

  property yield_only_for_write;
    @(posedge clk) disable iff (!rst_n) yield |-> data_write && !free_avail[!read_bank];
  endproperty
  assert property (yield_only_for_write)
  else $error("read yielded without a write needing its bank");

  // Handshakes
  property enq_written_next;
    @(posedge clk) disable iff (!rst_n) enq_valid && enq_ready |=> data_write;
  endproperty
  assert property (enq_written_next)
  else $error("accepted cell not written in the next cycle");

  property enq_no_write_unasked;
    @(posedge clk) disable iff (!rst_n) !(enq_valid && enq_ready) |=> !data_write;
  endproperty
  assert property (enq_no_write_unasked)
  else $error("cell written without an accepted enqueue");

  property deq_ready_low_for_cause;
    @(posedge clk) disable iff (!rst_n)
      !deq_ready && !init_active |-> yield || 32'(flushes_in_flight) + 32'(flush_queued) >= 4;
  endproperty
  assert property (deq_ready_low_for_cause)
  else $error("dequeue held off without a yield or a full free path");

  property deq_on_queued_cell;
    @(posedge clk) disable iff (!rst_n)
      deq_commit && deq_op != DEQ_FLUSH && (deq_walk || !deq_by_buffer) |-> deq_queued != '0;
  endproperty
  assert property (deq_on_queued_cell)
  else $error("send or free issued for an empty queue");

  property admission_latency;
    @(posedge clk) disable iff (!rst_n) adm_query_valid |-> ##ADM_LATENCY adm_answer_valid;
  endproperty
  assert property (admission_latency)
  else $error("admission answer not %0d cycles after the query", ADM_LATENCY);

  property no_ready_in_clear;
    @(posedge clk) disable iff (!rst_n) init_active |-> !enq_ready && !deq_ready;
  endproperty
  assert property (no_ready_in_clear)
  else $error("transfer accepted while the queue tables are cleared");

  property announcements_fit;
    @(posedge clk) disable iff (!rst_n) announce_count <= 5'd16;
  endproperty
  assert property (announcements_fit)
  else $error("head announcement queue overflowed");

  // Dequeue operations and read yield
  c_dequeue_send :
  cover property (@(posedge clk) disable iff (!rst_n) deq_commit && deq_op == DEQ_SEND);

  c_dequeue_free :
  cover property (@(posedge clk) disable iff (!rst_n) deq_commit && deq_op == DEQ_FREE);

  c_dequeue_flush :
  cover property (@(posedge clk) disable iff (!rst_n) deq_commit && deq_op == DEQ_FLUSH);

  c_multicast_walk :
  cover property (@(posedge clk) disable iff (!rst_n) deq_commit && deq_walk);

  c_read_yield :
  cover property (@(posedge clk) disable iff (!rst_n) yield);

endmodule

bind afa_ibuf afa_ibuf_check #(
    .SZ(SZ)
) u_ibuf_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .enq_valid        (enq.valid),
    .enq_ready        (enq.ready),
    .deq_ready        (deq.ready),
    .adm_query_valid  (adm.query_valid),
    .adm_answer_valid (adm.answer_valid),
    .init_active      (init_active),
    .free_avail       (free_avail),
    .free_pop         (free_pop),
    .free_push        (free_push),
    .free_row         (free_row),
    .free_push_row    (free_push_row),
    .free_total       (free_total),
    .data_write       (data_write),
    .data_write_bank  (data_write_bank),
    .data_write_row   (data_write_row),
    .data_read        (data_read),
    .read_bank        (read_bank),
    .yield            (yield),
    .deq_commit       (u_deq.commit),
    .deq_op           (u_deq.stage_1.op),
    .deq_queued       (u_deq.queued),
    .deq_walk         (u_deq.stage_1.walk),
    .deq_by_buffer    (u_deq.stage_1.by_buffer),
    .deq_free         (deq_free),
    .walk_free        (walk_free),
    .flushes_in_flight(u_deq.flushes_in_flight),
    .flush_queued     (flush_queued),
    .walk_busy        (u_flush.busy),
    .announce_count   (announce_count)
);
