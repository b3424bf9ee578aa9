// Receive arbiter checker

module afa_rxarb_check #(
    parameter  int unsigned SOURCES = 25,
    localparam int unsigned COUNT_W = $clog2(SOURCES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [SOURCES-1:0] data_request,
    input logic [SOURCES-1:0] data_grant,
    input logic               data_in_ready
);

  logic [SOURCES-1:0][COUNT_W-1:0] passed;

  // Count the cells taken while each data cell waits
  always_ff @(posedge clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (!rst_n || !data_request[i] || data_grant[i]) passed[i] <= '0;
      else if (data_grant != '0) passed[i] <= passed[i] + 1'b1;
    end
  end

  a_one_data_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(data_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (data_grant & ~data_request) == '0);

  a_grant_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_in_ready && (data_request != '0) |-> (data_grant != '0));

  // A waiting cell is passed by at most one cell of every other source
  for (genvar i = 0; i < SOURCES; i++) begin : g_wait
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) passed[i] <= COUNT_W'(SOURCES - 1));
  end

endmodule

bind afa_rxarb afa_rxarb_check #(
    .SOURCES(SOURCES)
) u_rxarb_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .data_request (data_request),
    .data_grant   (data_grant),
    .data_in_ready(data_in_ready)
);
