// Single-port RAM wrapper

module afa_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Model the macro behaviour: one access a cycle, read data registered
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) mem[addr] <= wdata;
      else rdata <= mem[addr];
    end
  end

endmodule
