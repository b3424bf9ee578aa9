// Buffer free list checker

module afa_free_list_check #(
    parameter int unsigned ENTRIES = 256,
    parameter int unsigned INDEX_W = $clog2(ENTRIES),
    parameter int unsigned COUNT_W = INDEX_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pop,
    input logic               avail,
    input logic [INDEX_W-1:0] head_index,
    input logic               push,
    input logic [INDEX_W-1:0] push_index,
    input logic [COUNT_W-1:0] count
);

  localparam int unsigned QUIET_CYCLES = 3;

  logic [ENTRIES-1:0] owned;
  logic [INDEX_W:0] owned_total;
  logic [1:0] quiet;

  // Track the entries handed out and not yet returned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
      owned_total <= '0;
    end else begin
      if (pop) owned[head_index] <= 1'b1;
      if (push) owned[push_index] <= 1'b0;
      owned_total <= owned_total + (INDEX_W + 1)'(pop) - (INDEX_W + 1)'(push);
    end
  end

  // Count cycles without a pop or push
  always_ff @(posedge clk) begin
    if (!rst_n || pop || push) quiet <= '0;
    else if (quiet != 2'(QUIET_CYCLES)) quiet <= quiet + 1'b1;
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Start in reset, and take pops and pushes from a caller that follows the protocol
  always_comb begin
    if (!started) assume (!rst_n);
    if (rst_n && pop) assume (avail);
    if (rst_n && push) assume (owned[push_index]);
  end

  // Hand out free entries only, and keep every entry in the list or with the caller
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (pop) assert (!owned[head_index]);
      assert (32'(count) + 32'(owned_total) == ENTRIES);
      assert (owned_total == (INDEX_W + 1)'($countones(owned)));
      if (quiet == 2'(QUIET_CYCLES) && count != '0) assert (avail);
    end
  end
`else
  a_pop_available :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> avail)
  else $error("pop of an empty free list");

  a_push_owned :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> owned[push_index])
  else $error("entry %0d returned to the free list while free", push_index);

  a_pop_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !owned[head_index])
  else $error("entry %0d handed out twice", head_index);

  a_rows_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(owned_total) == ENTRIES)
  else
    $error(
        "free count %0d and %0d entries handed out differ from %0d entries",
        count,
        owned_total,
        ENTRIES
    );

  a_rows_tallied :
  assert property (@(posedge clk) disable iff (!rst_n) owned_total == (INDEX_W + 1)'($countones(
      owned
  )))
  else $error("entries handed out miscounted");

  a_rows_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet == 2'(QUIET_CYCLES) && count != '0 |-> avail)
  else $error("free list holds %0d entries but offers none", count);
`endif

endmodule
