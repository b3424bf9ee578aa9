// Egress early staging slot

module afa_ebuf_early_slot
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        link_valid,
    input  afa_ebuf_link_t              link,
    input  logic                        adopt_enable,
    output logic                        adopt,
    output logic                        copy_valid,
    output logic           [EBUF_W-1:0] copy_buffer,
    input  logic                        copy_take,
    input  logic                        copies_idle,
    output logic                        early_queued,
    output logic                        commit_ready,
    output logic           [EBUF_W-1:0] early_head,
    input  logic                        marker_taken,
    input  logic                        early_done,
    output logic                        spent_valid,
    output logic           [EBUF_W-1:0] spent_buffer,
    input  logic                        spent_take
);

  localparam int unsigned COPY_DEPTH = 8;
  localparam int unsigned COPY_COUNT_W = $clog2(COPY_DEPTH + 1);

  typedef enum logic [2:0] {
    EARLY_IDLE,
    EARLY_FOLLOW,
    EARLY_QUEUED,
    EARLY_OUT,
    EARLY_DRAIN
  } early_state_e;

  early_state_e state;
  logic [OPEN_W-1:0] open_index;
  logic [CELLS_W-1:0] cells;
  logic ours;
  logic cancel;
  logic push;
  logic pop;
  logic pending;
  logic [COPY_COUNT_W-1:0] pending_count;
  logic [CELLS_W-1:0] member_index;

  // Buffers of the followed packet, freed after its marker without a chain walk
  logic [EARLY_ROWS-1:0][EBUF_W-1:0] members;
  logic [CELLS_W-1:0] spent_index;
  logic [CELLS_W-1:0] spent_left;

  assign ours = link_valid && link.open_index == open_index;
  assign adopt = adopt_enable && state == EARLY_IDLE && !spent_valid && link_valid && link.first;

  // Give up when the packet ends without being queued, outgrows the early rows, or the copies
  // fall a whole FIFO behind the reader. Its buffers are still linked, so the packet then takes
  // the normal path.
  assign cancel = state == EARLY_FOLLOW && ours &&
      (link.drop || cells == CELLS_W'(EARLY_ROWS) || pending_count == COPY_COUNT_W'(COPY_DEPTH));

  assign push = adopt || (state == EARLY_FOLLOW && ours && !cancel);
  assign pop = pending && (copy_take || state == EARLY_DRAIN);

  assign member_index = adopt ? '0 : cells;

  always_ff @(posedge clk) begin
    if (push) members[member_index] <= link.buffer;
  end

  afa_ebuf_fifo #(
      .DEPTH(COPY_DEPTH),
      .WIDTH(EBUF_W)
  ) u_copies (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(link.buffer),
      .pop  (pop),
      .valid(pending),
      .rdata(copy_buffer),
      .count(pending_count)
  );

  assign copy_valid   = pending && state != EARLY_DRAIN;
  assign early_queued = state == EARLY_QUEUED;
  assign spent_valid  = spent_left != '0;
  assign spent_buffer = members[spent_index];
  assign commit_ready = early_queued && !pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= EARLY_IDLE;
      open_index  <= '0;
      cells       <= '0;
      early_head  <= '0;
      spent_index <= '0;
      spent_left  <= '0;
    end else begin
      if (spent_take) begin
        spent_index <= spent_index + 1'b1;
        spent_left  <= spent_left - 1'b1;
      end

      unique case (state)
        EARLY_IDLE: begin
          if (adopt) begin
            state      <= EARLY_FOLLOW;
            open_index <= link.open_index;
            early_head <= link.buffer;
            cells      <= CELLS_W'(1);
          end
        end
        EARLY_FOLLOW: begin
          if (cancel) begin
            state <= EARLY_DRAIN;
          end else if (ours) begin
            cells <= cells + 1'b1;
            if (link.last) state <= EARLY_QUEUED;
          end
        end
        EARLY_QUEUED: begin
          if (marker_taken) begin
            state       <= EARLY_OUT;
            spent_index <= '0;
            spent_left  <= cells;
          end
        end
        EARLY_OUT: begin
          if (early_done) state <= EARLY_IDLE;
        end
        default: begin
          // Wait until no copy of the abandoned packet is left in the read pipeline
          if (!pending && copies_idle) state <= EARLY_IDLE;
        end
      endcase
    end
  end

endmodule
