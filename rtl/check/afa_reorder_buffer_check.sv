// Reorder buffer ownership checker

module afa_reorder_buffer_check
  import afa_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              take_valid,
    input logic [EBUF_W-1:0] take_buffer,
    input logic              release_valid,
    input logic [EBUF_W-1:0] release_buffer
);

  localparam int unsigned BUFFERS = 1 << EBUF_W;

`ifdef FORMAL
  // Follow one buffer, any of them, which keeps the state small and covers every buffer
  logic [EBUF_W-1:0] watched;
  logic watched_inside;

  always_ff @(posedge clk) watched <= watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_inside <= 1'b0;
    end else begin
      if (release_valid && release_buffer == watched) watched_inside <= 1'b0;
      if (take_valid && take_buffer == watched) watched_inside <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (release_valid && release_buffer == watched) assert (watched_inside);
      if (take_valid && take_buffer == watched) assert (!watched_inside);
    end
  end
`else
  // Track the buffers held inside
  logic [BUFFERS-1:0] buffer_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_inside <= '0;
    end else begin
      if (release_valid) buffer_inside[release_buffer] <= 1'b0;
      if (take_valid) buffer_inside[take_buffer] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> buffer_inside[release_buffer])
  else $error("buffer %0d released but not held", release_buffer);

  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> !buffer_inside[take_buffer])
  else $error("buffer %0d taken in while still held", take_buffer);
`endif

endmodule
