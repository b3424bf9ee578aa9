// Egress output queue checker

module afa_ebuf_queue_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned QUEUES = SZ.ports * SZ.classes,
    localparam int unsigned QUEUE_W = $clog2(QUEUES)
) (
    input logic clk,
    input logic rst_n,

    input logic [ QUEUES-1:0] nonempty,
    input logic [ QUEUES-1:0] plural,
    input logic [QUEUE_W-1:0] enqueue_queue,
    input logic               pick_valid,
    input logic [QUEUE_W-1:0] pick_queue,
    input logic [QUEUE_W-1:0] fetch_queue,
    input logic               head_enqueue_write,
    input logic               head_pop_write,
    input logic               second_enqueue_write,
    input logic               second_fetch_write
);

  // Each copy of a table has one writer, so two writers never meet on one queue
  a_head_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_enqueue_write && head_pop_write |-> enqueue_queue != pick_queue)
  else $error("head of queue %0d written by the enqueue and the pop at once", pick_queue);

  a_second_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_enqueue_write && second_fetch_write |-> enqueue_queue != fetch_queue)
  else
    $error("second packet of queue %0d written by the enqueue and the fetch at once", fetch_queue);

  // A pop takes a packet that is there
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> nonempty[pick_queue])
  else $error("pop from empty queue %0d", pick_queue);

  a_plural_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) (plural & ~nonempty) == '0)
  else $error("queue holds two packets but none");

endmodule

bind afa_ebuf_queue afa_ebuf_queue_check #(
    .SZ(SZ)
) u_queue_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .nonempty            (nonempty),
    .plural              (plural),
    .enqueue_queue       (enqueue_queue),
    .pick_valid          (pick_valid),
    .pick_queue          (pick_queue),
    .fetch_queue         (fetch_queue),
    .head_enqueue_write  (head_enqueue_write),
    .head_pop_write      (head_pop_write),
    .second_enqueue_write(second_enqueue_write),
    .second_fetch_write  (second_fetch_write)
);
