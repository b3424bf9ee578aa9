// Port credit shapers

module afa_esched_shaper #(
    parameter  int unsigned PORTS  = 32,
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    running,
    input  logic [ PORTS-1:0][15:0] rate,
    input  logic [ PORTS-1:0]       port_full,
    input  logic                    consume,
    input  logic [PORT_W-1:0]       consume_port,
    output logic [ PORTS-1:0]       credit
);

  // Two credits at most, so a port whose flows are idle builds no burst
  localparam logic [1:0] BUCKET_MAX = 2'd2;

  logic [PORTS-1:0][15:0] phase;
  logic [PORTS-1:0][ 1:0] bucket;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [16:0] sum;
    logic earn;
    logic spend;

    assign sum = {1'b0, phase[p]} + {1'b0, rate[p]};
    assign earn = running && !port_full[p] && sum[16];
    assign spend = consume && consume_port == PORT_W'(p);
    assign credit[p] = bucket[p] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase[p]  <= '0;
        bucket[p] <= '0;
      end else if (!running) begin
        phase[p]  <= '0;
        bucket[p] <= '0;
      end else begin
        if (!port_full[p]) phase[p] <= sum[15:0];
        if (earn && !spend && bucket[p] != BUCKET_MAX) bucket[p] <= bucket[p] + 1'b1;
        else if (spend && !earn) bucket[p] <= bucket[p] - 1'b1;
      end
    end
  end

endmodule
