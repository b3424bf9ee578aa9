// Round-robin find over a request vector

module afa_isched_find #(
    parameter  int unsigned N       = 256,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned SPAN    = 1 << INDEX_W
) (
    input  logic [      N-1:0] request,
    input  logic [INDEX_W-1:0] pointer,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  // Lowest request at or above the pointer, else the lowest request. Both are found by a tree of
  // pairwise choices, so the depth grows with log2(N) rather than N.
  logic [SPAN-1:0] high;
  logic [SPAN-1:0] any;

  // Trees in heap order, node n has the children 2n and 2n + 1 and the leaves start at SPAN
  logic [2*SPAN-1:1] high_found;
  logic [2*SPAN-1:1][INDEX_W-1:0] high_index;
  logic [2*SPAN-1:1] any_found;
  logic [2*SPAN-1:1][INDEX_W-1:0] any_index;

  // Mask the requests below the pointer
  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      any[i]  = (i < N) ? request[i] : 1'b0;
      high[i] = any[i] && (INDEX_W'(i) >= pointer);
    end
  end

  // Choose between the two halves of every node, the lower half first
  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      high_found[SPAN+i] = high[i];
      high_index[SPAN+i] = INDEX_W'(i);
      any_found[SPAN+i]  = any[i];
      any_index[SPAN+i]  = INDEX_W'(i);
    end
    for (int n = SPAN - 1; n >= 1; n--) begin
      high_found[n] = high_found[2*n] || high_found[2*n+1];
      high_index[n] = high_found[2*n] ? high_index[2*n] : high_index[2*n+1];
      any_found[n]  = any_found[2*n] || any_found[2*n+1];
      any_index[n]  = any_found[2*n] ? any_index[2*n] : any_index[2*n+1];
    end
  end

  assign found = any_found[1];
  assign index = high_found[1] ? high_index[1] : any_index[1];

endmodule
