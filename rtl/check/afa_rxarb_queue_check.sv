// Receive control queue checker

module afa_rxarb_queue_check #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned LANES   = 2,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [  LANES-1:0] in_valid,
    input logic [  LANES-1:0] accept,
    input logic [  LANES-1:0] dropped,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [LEVEL_W-1:0] level
);

  logic [WIDTH-1:0] last_data;

  always_ff @(posedge clk) last_data <= out_data;

  // Every cell offered is either written or dropped
  a_taken_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((accept | dropped) == in_valid) && ((accept & dropped) == '0));

  // Drop only at a full queue
  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dropped != '0) |-> (32'(level) + 32'($countones(
      accept
  )) == DEPTH));

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));

  // A presented cell holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && (out_data == last_data));

  c_two_written :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(accept) == 2);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == LEVEL_W'(DEPTH));

  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) dropped != '0);

endmodule

bind afa_rxarb_queue afa_rxarb_queue_check #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .LANES(LANES)
) u_rxarb_queue_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .accept   (accept),
    .dropped  (dropped),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);
