// Ingress buffer free path for flushed queues

module afa_ibuf_flush
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter  afa_size_t   SZ     = SIZE_FULL,
    localparam int unsigned BUF_AW = $clog2(SZ.ibufs)
) (
    input logic clk,
    input logic rst_n,

    // Flushed queues from the dequeue pipeline
    input  logic                  push,
    input  afa_ibuf_flush_t       entry,
    output logic            [2:0] queued,

    // Pointer port, used when the dequeue pipeline leaves it idle
    input  logic                        link_busy,
    output logic                        link_read,
    output logic           [BUF_AW-1:0] link_addr,
    input  afa_ibuf_link_t              link_entry,
    input  logic                        link_lost,

    // Free list push, second to the dequeue pipeline in its bank
    input  logic              deq_free,
    input  logic              deq_free_bank,
    output logic              free_push,
    output logic [BUF_AW-1:0] free_buffer
);

  localparam int unsigned DEPTH = 4;

  afa_ibuf_flush_t [ DEPTH-1:0]              fifo;
  logic            [       1:0]              write_pointer;
  logic            [       1:0]              read_pointer;
  logic                                      busy;
  logic                                      load;
  afa_ibuf_link_t  [ LANES-1:0]              head;
  logic            [ LANES-1:0][TOTAL_W-1:0] remaining;
  logic            [ LANES-1:0]              waiting;
  logic                                      read_last;
  logic            [LANE_W-1:0]              read_lane;
  logic                                      pick;
  logic            [LANE_W-1:0]              lane;
  logic                                      walk_on;

  // Queue the flushed lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      queued        <= '0;
    end else begin
      if (push) write_pointer <= write_pointer + 1'b1;
      if (load) read_pointer <= read_pointer + 1'b1;
      queued <= queued + 3'(push) - 3'(load);
    end
  end

  always_ff @(posedge clk) begin
    if (push) fifo[write_pointer] <= entry;
  end

  // Pick the lowest lane that can free its head this cycle
  always_comb begin
    pick = 1'b0;
    lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (busy && remaining[l] != '0 && !waiting[l] && !(read_last && read_lane == LANE_W'(l))
          && !(deq_free && deq_free_bank == head[l].buffer[0])
          && (remaining[l] == TOTAL_W'(1) || !link_busy)) begin
        pick = 1'b1;
        lane = LANE_W'(l);
      end
    end
    walk_on = pick && remaining[lane] != TOTAL_W'(1);
    load = (!busy || (remaining == '0 && waiting == '0 && !read_last)) && queued != '0;
  end

  assign free_push   = pick;
  assign free_buffer = head[lane].buffer[BUF_AW-1:0];
  assign link_read   = walk_on;
  assign link_addr   = head[lane].buffer[BUF_AW-1:0];

  // Follow each lane one cell at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      remaining <= '0;
      waiting   <= '0;
      read_last <= 1'b0;
    end else begin
      read_last <= walk_on;
      if (load) begin
        busy      <= 1'b1;
        remaining <= fifo[read_pointer].cells;
      end else if (remaining == '0 && waiting == '0 && !read_last) begin
        busy <= 1'b0;
      end
      if (read_last) begin
        waiting[read_lane] <= 1'b0;
        if (link_lost) remaining[read_lane] <= '0;
      end
      if (pick) begin
        remaining[lane] <= remaining[lane] - 1'b1;
        if (walk_on) waiting[lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) head <= fifo[read_pointer].head;
    if (read_last) head[read_lane] <= link_entry;
    if (walk_on) read_lane <= lane;
  end

endmodule
