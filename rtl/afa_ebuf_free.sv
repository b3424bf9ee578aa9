// Egress free buffer list, one bank

module afa_ebuf_free #(
    parameter  int unsigned DEPTH   = 3072,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [INDEX_W-1:0] push_index,
    input  logic               pop,
    output logic               head_valid,
    output logic [INDEX_W-1:0] head_index,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);

  // Buffers never used since reset are handed out from a counter
  logic [COUNT_W-1:0] fresh;
  logic fresh_valid;

  logic [INDEX_W-1:0] write_pointer;
  logic [INDEX_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;
  logic [INDEX_W-1:0] ram_rdata;
  logic read_issue;
  logic read_pending;

  logic [PREFETCH-1:0][INDEX_W-1:0] prefetch;
  logic [PREFETCH_W-1:0] prefetch_count;
  logic pop_prefetch;

  assign fresh_valid = fresh < COUNT_W'(DEPTH);
  assign head_valid = fresh_valid || (prefetch_count != '0);
  assign head_index = fresh_valid ? INDEX_W'(fresh) : prefetch[0];
  assign pop_prefetch = pop && !fresh_valid;

  // Keep the prefetch topped up so one bank can be popped every cycle
  assign read_issue = (stored != '0) &&
      ((prefetch_count + PREFETCH_W'(read_pending)) < PREFETCH_W'(PREFETCH - 1));

  afa_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(INDEX_W)
  ) u_list (
      .clk  (clk),
      .read (read_issue),
      .raddr(read_pointer),
      .rdata(ram_rdata),
      .write(push),
      .waddr(write_pointer),
      .wdata(push_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh          <= '0;
      write_pointer  <= '0;
      read_pointer   <= '0;
      stored         <= '0;
      read_pending   <= 1'b0;
      prefetch_count <= '0;
      count          <= COUNT_W'(DEPTH);
    end else begin
      if (pop && fresh_valid) fresh <= fresh + 1'b1;

      // Advance list pointers
      if (push) write_pointer <= (write_pointer == INDEX_W'(DEPTH - 1)) ? '0 : write_pointer + 1'b1;
      if (read_issue)
        read_pointer <= (read_pointer == INDEX_W'(DEPTH - 1)) ? '0 : read_pointer + 1'b1;
      stored <= stored + COUNT_W'(push) - COUNT_W'(read_issue);
      read_pending <= read_issue;

      // Shift out the popped entry and append the returning read
      prefetch_count <= prefetch_count - PREFETCH_W'(pop_prefetch) + PREFETCH_W'(read_pending);
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PREFETCH; i++) begin
      if (pop_prefetch) begin
        if (i < PREFETCH - 1) prefetch[i] <= prefetch[i+1];
      end
    end
    if (read_pending) begin
      prefetch[prefetch_count-PREFETCH_W'(pop_prefetch)] <= ram_rdata;
    end
  end

endmodule
