// Weighted round robin choice

module afa_isched_wrr #(
    parameter  int unsigned N        = 8,
    parameter  int unsigned WEIGHT_W = 4,
    localparam int unsigned INDEX_W  = (N > 1) ? $clog2(N) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [      N-1:0]               request,
    input  logic [      N-1:0][WEIGHT_W-1:0] weight,
    input  logic                             advance,
    output logic                             grant_valid,
    output logic [INDEX_W-1:0]               grant
);

  logic [INDEX_W-1:0] current;
  logic [WEIGHT_W-1:0] served;
  logic [WEIGHT_W-1:0] current_weight;
  logic stay;
  logic [INDEX_W-1:0] next_index;
  logic next_found;

  // Weight 0 counts as 1
  assign current_weight = (weight[current] == '0) ? WEIGHT_W'(1) : weight[current];
  assign stay = request[current] && (served < current_weight);

  // Find the next requester after the current one
  always_comb begin
    next_index = current;
    next_found = 1'b0;
    for (int step = 1; step <= N; step++) begin
      int unsigned candidate;
      candidate = int'(current) + step;
      if (candidate >= N) candidate -= N;
      if (!next_found && request[candidate]) begin
        next_index = INDEX_W'(candidate);
        next_found = 1'b1;
      end
    end
  end

  assign grant_valid = stay || next_found;
  assign grant = stay ? current : next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current <= '0;
      served  <= '0;
    end else if (advance && grant_valid) begin
      if (stay) begin
        served <= served + WEIGHT_W'(1);
      end else begin
        current <= next_index;
        served  <= WEIGHT_W'(1);
      end
    end
  end

endmodule
