// Testbench packet pattern

package afa_tb_pattern_pkg;

  import afa_pkg::*;

  localparam int unsigned DESC_W = 1 + 32 + 32 + 16;
  localparam int unsigned RECORD_W = 1 + 32 + 16 + 32 + 32 + 2;
  localparam logic [15:0] MARK = 16'hA5F0;

  // Mix a 64-bit word, as pattern_bytes in perf_env.py does
  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] x;
    x = value + 64'h9E3779B97F4A7C15;
    x = (x ^ (x >> 30)) * 64'hBF58476D1CE4E5B9;
    x = (x ^ (x >> 27)) * 64'h94D049BB133111EB;
    return x ^ (x >> 31);
  endfunction

  // One beat of a packet: word 0 carries the ident, the length and a mark
  function automatic logic [CELL_W-1:0] pattern_beat(
      input logic [31:0] ident, input logic [15:0] length, input logic [5:0] beat);
    logic [CELL_W-1:0] data;
    for (int w = 0; w < CELL_W / 64; w++) begin
      data[w*64+:64] = mix64({ident, 32'(int'(beat) * (CELL_W / 64) + w)});
    end
    if (beat == '0) data[63:0] = {MARK, length, ident};
    return data;
  endfunction

endpackage
