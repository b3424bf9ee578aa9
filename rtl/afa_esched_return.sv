// Credit rounding returned by leaving packets

module afa_esched_return
  import afa_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          out_beat,
    input  logic                          out_last,
    input  logic         [CELL_BYTES-1:0] out_keep,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port and the unicast and error flags are used
    input  afa_m_tuser_t                  out_user,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          return_valid,
    output logic         [    PORT_W-1:0] return_port,
    output logic         [           5:0] return_bytes
);

  localparam int unsigned SEGMENTS = CELL_BYTES / UNIT_BYTES;

  logic later_beat;
  logic [UNIT_BYTES-1:0] partial;
  logic [UNIT_BYTES-1:0] partial_q;
  logic eligible;
  logic eligible_q;
  logic [PORT_W-1:0] port_q;
  logic [6:0] tail_bytes;

  // Track the beats of a packet
  always_ff @(posedge clk) begin
    if (!rst_n) later_beat <= 1'b0;
    else if (out_beat) later_beat <= !out_last;
  end

  // Find the unit that the last beat fills in part. The keep bits are contiguous, so every other
  // unit is either full or empty.
  always_comb begin
    partial = '0;
    for (int s = 0; s < SEGMENTS; s++) begin
      if (out_keep[s*UNIT_BYTES+:UNIT_BYTES] != '1) partial |= out_keep[s*UNIT_BYTES+:UNIT_BYTES];
    end
  end

  // Only unicast packets above the packing size were charged by their own units
  assign eligible = out_beat && out_last && !out_user.mcast && !out_user.error &&
      (later_beat || out_keep[PACK_MAX_BYTES]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q   <= 1'b0;
      return_valid <= 1'b0;
    end else begin
      eligible_q   <= eligible;
      return_valid <= eligible_q && partial_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    partial_q <= partial;
    port_q <= out_user.port;
    return_port <= port_q;
    return_bytes <= 6'(7'(UNIT_BYTES) - tail_bytes);
  end

  assign tail_bytes = 7'($countones(partial_q));

endmodule
