// Egress output queue testbench wrapper

module afa_ebuf_queue_tb
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter bit FULL_SIZE = 1'b0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 enqueue_valid,
    input  logic [   EBUF_W-1:0] enqueue_head,
    input  logic [  CELLS_W-1:0] enqueue_cells,
    input  logic [ADAPTER_W-1:0] enqueue_source,
    input  logic [  CLASS_W-1:0] enqueue_tclass,
    input  logic [   PORT_W-1:0] enqueue_port,
    input  logic [         31:0] class_weight,
    input  logic [     EBUF_W:0] port_threshold,
    input  logic                 pop_enable,
    output logic                 pick_fire,
    output logic                 popped_valid,
    output logic [   EBUF_W-1:0] popped_head,
    output logic [  CELLS_W-1:0] popped_cells,
    output logic [ADAPTER_W-1:0] popped_source,
    output logic [  CLASS_W-1:0] popped_tclass,
    output logic [   PORT_W-1:0] popped_port,
    output logic [         31:0] port_full
);

  afa_ebuf_packet_t enqueue;
  afa_ebuf_packet_t popped;

  // Fill the fields the queue only carries from the head, so a mixed-up descriptor shows
  always_comb begin
    enqueue = '0;
    enqueue.head = enqueue_head;
    enqueue.cells = enqueue_cells;
    enqueue.source = enqueue_source;
    enqueue.tclass = enqueue_tclass;
    enqueue.port = enqueue_port;
    enqueue.mc_group = enqueue_head;
  end

  afa_ebuf_queue #(
      .SZ(FULL_SIZE ? SIZE_FULL : SIZE_SMALL)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enqueue_valid (enqueue_valid),
      .enqueue       (enqueue),
      .class_weight  (class_weight),
      .port_threshold(port_threshold),
      .pop_enable    (pop_enable),
      .pick_fire     (pick_fire),
      .popped_valid  (popped_valid),
      .popped        (popped),
      .port_full     (port_full)
  );

  assign popped_head   = popped.head;
  assign popped_cells  = popped.cells;
  assign popped_source = popped.source;
  assign popped_tclass = popped.tclass;
  assign popped_port   = popped.port;

  // Check that every popped descriptor was stored under its own first buffer
  always_ff @(posedge clk) begin
    if (rst_n && popped_valid) begin
      assert (popped.mc_group == popped.head)
      else $error("popped descriptor of %0d carries the tag of %0d", popped.head, popped.mc_group);
    end
  end

endmodule
