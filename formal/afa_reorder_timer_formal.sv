// Reorder timer proof harness

module afa_reorder_timer_formal
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 32,
    localparam int unsigned INDEX_W  = $clog2(CONTEXTS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init,
    input logic     [      15:0] gap_timeout,
    input logic     [      19:0] open_timeout,
    input logic     [      15:0] skew_hold,
    input logic                  write,
    input logic     [INDEX_W-1:0] write_context,
    input afa_timer_t             write_timer,
    input logic                  expired_take
);

  logic started = 1'b0;
  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Start in reset, then keep the limits, as the configuration holds while the core runs. Limits
  // below 8 cycles let an expiry fall within the depth of the proof.
  always_ff @(posedge clk) begin
    if (!started) assume (!rst_n);
    if (started) assume (rst_n);
    assume (gap_timeout < 16'd8 && open_timeout < 20'd8 && skew_hold < 16'd8);
    if (started && $past(rst_n)) begin
      assume (gap_timeout == $past(gap_timeout));
      assume (open_timeout == $past(open_timeout));
      assume (skew_hold == $past(skew_hold));
    end
  end

  afa_reorder_timer #(
      .CONTEXTS(CONTEXTS)
  ) u_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (init),
      .now            (now),
      .gap_timeout    (gap_timeout),
      .open_timeout   (open_timeout),
      .skew_hold      (skew_hold),
      .write          (write),
      .write_context  (write_context),
      .write_timer    (write_timer),
      .expired_valid  (),
      .expired_context(),
      .expired_take   (expired_take)
  );

endmodule
