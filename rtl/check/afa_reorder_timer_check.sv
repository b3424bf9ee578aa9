// Reorder timer checker

module afa_reorder_timer_check
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter int unsigned CONTEXTS = SIZE_FULL.contexts,
    parameter int unsigned INDEX_W  = $clog2(CONTEXTS),
    parameter int unsigned ROWS     = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init,
    input logic       [ TIME_W-1:0] now,
    input logic       [       15:0] gap_timeout,
    input logic       [       19:0] open_timeout,
    input logic       [       15:0] skew_hold,
    input logic                     write,
    input logic       [INDEX_W-1:0] write_context,
    input afa_timer_t               write_timer,
    input logic                     scan_read,
    input logic                     expired_valid,
    input logic       [INDEX_W-1:0] expired_context,
    input logic                     expired_take
);

  localparam int unsigned LOADS_W = $clog2(ROWS + 3) + 1;

  // Rows loaded since the watched timer expired, before it was offered
  logic [INDEX_W-1:0] watched;
  logic watched_armed;
  afa_timer_t watched_timer;
  logic [TIME_W-1:0] watched_age;
  logic watched_expired;
  logic watched_offered;
  logic [LOADS_W-1:0] loads_since;
  logic retarget;
  logic watched_write;

  // Count a row when its read is loaded. A read made while expired lanes still wait is dropped
  // and the row is read again, so the scan can read a row twice in one round.
  logic read_last;
  logic row_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) read_last <= 1'b0;
    else read_last <= scan_read && !init;
  end

  assign row_loaded = read_last && scan_read;

  // The engine writes a taken context's copy three cycles after the take, and the scan does not
  // load it again before, so the count starts again after those cycles
  logic [2:0] watched_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) watched_taken <= '0;
    else watched_taken <= {watched_taken[1:0], watched_offered && expired_take};
  end

  assign watched_age = now - watched_timer.stamp;
  assign watched_offered = expired_valid && (expired_context == watched);
  assign watched_write = write && (retarget || (write_context == watched));

  always_comb begin
    unique case (watched_timer.kind)
      TIMER_GAP: watched_expired = watched_age >= TIME_W'(gap_timeout);
      TIMER_OPEN: watched_expired = watched_age >= TIME_W'(open_timeout);
      TIMER_SKEW: watched_expired = watched_age >= TIME_W'(skew_hold);
      default: watched_expired = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      watched_armed <= 1'b0;
      loads_since   <= '0;
    end else if (watched_write) begin
      watched_armed <= 1'b1;
      watched_timer <= write_timer;
      loads_since   <= '0;
    end else if (!watched_armed || !watched_expired || watched_offered || (watched_taken != '0)) begin
      loads_since <= '0;
    end else if (row_loaded && (loads_since != '1)) begin
      loads_since <= loads_since + 1'b1;
    end
  end

`ifdef FORMAL
  // Watch any one context, a register that never changes and starts anywhere
  assign retarget = 1'b0;

  always_ff @(posedge clk) watched <= watched;

  always_comb begin
    if (expired_take) assume (expired_valid);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init) assert (32'(loads_since) <= ROWS + 2);
  end
`else
  // Watch one context at a time, the next one written once the last was offered
  assign retarget = !watched_armed || watched_offered;

  always_ff @(posedge clk) begin
    if (!rst_n || init) watched <= '0;
    else if (write && retarget) watched <= write_context;
  end

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) expired_take |-> expired_valid)
  else $error("timer expiry taken with none offered");

  a_expiry_offered :
  assert property (@(posedge clk) disable iff (!rst_n || init) 32'(loads_since) <= ROWS + 2)
  else $error("context %0d expired and was not offered within %0d row loads", watched, ROWS + 2);
`endif

endmodule

bind afa_reorder_timer afa_reorder_timer_check #(
    .CONTEXTS(CONTEXTS),
    .INDEX_W (INDEX_W),
    .ROWS    (ROWS)
) u_timer_check (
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
    .scan_read      (scan_read),
    .expired_valid  (expired_valid),
    .expired_context(expired_context),
    .expired_take   (expired_take)
);
