// Single-port FakeRAM macro model

module afa_tb_fakeram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

  // Draw a new word every cycle, because --x-assign unique gives an X one value for the whole run
  function automatic logic [WIDTH-1:0] unknown_word();
    logic [CHUNKS*32-1:0] bits;
    for (int c = 0; c < CHUNKS; c++) bits[c*32+:32] = $urandom;
    return bits[WIDTH-1:0];
  endfunction

  // Every enabled cycle reads, a write cycle returns the old word. The output is unknown after a
  // cycle without ce_in, as in the FakeRAM generator's own model, so a wrapper that relied on a
  // held word reads garbage.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
