// Two-port RAM wrapper checker

module afa_ram_1r1w_check #(
    parameter  int unsigned DEPTH     = 256,
    parameter  string       COLLISION = "NONE",
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              read,
    input logic [ADDR_W-1:0] raddr,
    input logic              write,
    input logic [ADDR_W-1:0] waddr
);

  localparam bit COVERED = (COLLISION == "WRITE_FIRST") || (COLLISION == "DISCARD");

  logic collide;
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign collide = read && write && (raddr == waddr);

  // Skip the first edge. The wrapper has no reset, and its caller's enables are unknown until the
  // caller's reset has been seen by one edge.
  always_ff @(posedge clk) started <= 1'b1;

  // Catch a read beside a write of its row that the collision rule leaves undefined
`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (started && !COVERED) assert (!collide);
  end
`else
  // Count the failures, so a testbench can tell which accesses were flagged without reading the
  // simulator's output
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */
  int unsigned failures = 0;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on PROCASSINIT */

  a_collision_covered :
  assert property (@(posedge clk) !started || COVERED || !collide)
  else begin
    failures++;
    $error("read of row %0d met its write, which collision rule %s leaves undefined", raddr,
           COLLISION);
  end
`endif

endmodule

bind afa_ram_1r1w afa_ram_1r1w_check #(
    .DEPTH    (DEPTH),
    .COLLISION(COLLISION)
) u_ram_check (
    .clk  (clk),
    .read (read),
    .raddr(raddr),
    .write(write),
    .waddr(waddr)
);
