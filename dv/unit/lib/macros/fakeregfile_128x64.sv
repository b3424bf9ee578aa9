// ASAP7 fakeregfile_128x64 model

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // Draw a new word every cycle, because --x-assign unique gives an X one value for the whole run
  function automatic logic [63:0] unknown_word();
    return {$urandom, $urandom};
  endfunction

  // Write the bits that wmask_in selects
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  // A read in the cycle of a write to the same row returns the old word, as both clocks share one
  // edge here. No view states that, so AFA_TB_COLLISION_UNKNOWN makes it unknown instead. The
  // output is unknown after a cycle without ren_in.
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= unknown_word();
`ifdef AFA_TB_COLLISION_UNKNOWN
    if (ren_in && wen_in && (raddr_in == waddr_in)) rdata_out <= unknown_word();
`endif
  end

`ifdef AFA_TB_COLLISION_UNKNOWN
  // Count collisions, so a run shows which instances met one
  int unsigned collisions = 0;

  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && (raddr_in == waddr_in)) collisions <= collisions + 1;
  end

  final if (collisions != 0) $display("%m: %0d reads met a write to the same row", collisions);
`endif

endmodule
