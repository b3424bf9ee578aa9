// Ingress buffer free list, one bank

module afa_ibuf_free #(
    parameter  int unsigned ROWS  = 256,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             pop,
    output logic             avail,
    output logic [ROW_W-1:0] head_row,
    input  logic             push,
    input  logic [ROW_W-1:0] push_row,
    output logic [  ROW_W:0] count
);

  localparam int unsigned READY_DEPTH = 2;

  logic [        ROW_W:0]            fresh;
  logic [        ROW_W:0]            stored;
  logic [      ROW_W-1:0]            write_pointer;
  logic [      ROW_W-1:0]            read_pointer;
  logic [            1:0]            ready_count;
  logic [            1:0]            kept_count;
  logic [READY_DEPTH-1:0][ROW_W-1:0] ready_row;
  logic                              fetch;
  logic                              fetch_stored;
  logic                              landing;
  logic                              landing_stored;
  logic [      ROW_W-1:0]            landing_fresh_row;
  logic [      ROW_W-1:0]            stored_row;
  logic [      ROW_W-1:0]            landing_row;

  // Rows never used are handed out from a counter, so no fill is needed after reset
  afa_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_list (
      .clk  (clk),
      .read (fetch && fetch_stored),
      .raddr(read_pointer),
      .rdata(stored_row),
      .write(push),
      .waddr(write_pointer),
      .wdata(push_row)
  );

  assign avail = ready_count != '0;
  assign head_row = ready_row[0];
  assign kept_count = ready_count - 2'(pop);
  assign landing_row = landing_stored ? stored_row : landing_fresh_row;

  // Refill the ready registers one row a cycle
  always_comb begin
    fetch_stored = stored != '0;
    fetch = (32'(kept_count) + 32'(landing) < READY_DEPTH)
        && (fetch_stored || fresh != (ROW_W + 1)'(ROWS));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh          <= '0;
      stored         <= '0;
      write_pointer  <= '0;
      read_pointer   <= '0;
      ready_count    <= '0;
      landing        <= 1'b0;
      landing_stored <= 1'b0;
      count          <= (ROW_W + 1)'(ROWS);
    end else begin
      landing        <= fetch;
      landing_stored <= fetch_stored;
      if (fetch && fetch_stored) read_pointer <= read_pointer + 1'b1;
      if (fetch && !fetch_stored) fresh <= fresh + 1'b1;
      if (push) write_pointer <= write_pointer + 1'b1;
      stored      <= stored + (ROW_W + 1)'(push) - (ROW_W + 1)'(fetch && fetch_stored);
      ready_count <= kept_count + 2'(landing);
      count       <= count + (ROW_W + 1)'(push) - (ROW_W + 1)'(pop);
    end
  end

  // Shift out the popped row and append the landing one
  always_ff @(posedge clk) begin
    landing_fresh_row <= fresh[ROW_W-1:0];
    if (pop) ready_row[0] <= ready_row[1];
    if (landing) ready_row[kept_count[0]] <= landing_row;
  end

endmodule
