// Two-port RAM wrapper proof harness

module afa_ram_1r1w_formal #(
    parameter  int unsigned DEPTH  = 8,
    parameter  int unsigned WIDTH  = 4,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              read,
    input logic [ADDR_W-1:0] raddr,
    input logic              write,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata
);

  logic [ADDR_W-1:0] watched;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] stored;
  logic stored_valid = 1'b0;
  logic [WIDTH-1:0] expected;
  logic expected_valid = 1'b0;

  afa_ram_1r1w #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .COLLISION("WRITE_FIRST")
  ) u_ram (
      .clk  (clk),
      .read (read),
      .raddr(raddr),
      .rdata(rdata),
      .write(write),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Pick any address to watch, a register that never changes and starts anywhere
  always_ff @(posedge clk) watched <= watched;

  // Follow the watched word
  always_ff @(posedge clk) begin
    if (write && waddr == watched) begin
      stored <= wdata;
      stored_valid <= 1'b1;
    end
  end

  // Expect the word of the last read, or the word written beside it
  always_ff @(posedge clk) begin
    if (read) begin
      expected_valid <= raddr == watched && (stored_valid || write && waddr == watched);
      expected <= (write && waddr == watched) ? wdata : stored;
    end
  end

  always_comb begin
    if (expected_valid) assert (rdata == expected);
  end

endmodule
