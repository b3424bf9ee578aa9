// Ingress admission age-out

module afa_pkt_in_age
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The time is counted in sixteenths
    input logic [23:0] age_out_cycles,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mesh_mode,
    input logic [ADAPTER_W-1:0] adapter_id,
    afa_reach_if.user reach,
    output logic [SZ.adapters-1:0] dest_aged
);

  // Run the timer of afa_isched_age on the same registered reachability, so that admission
  // refuses a destination in exactly the cycles in which the scheduler holds it aged
  localparam int unsigned AGE_TICKS = 17;
  localparam int unsigned TICKS_W = 5;

  logic [SZ.adapters-1:0] reachable;
  logic [19:0] tick_period;
  logic [19:0] tick_count;
  logic tick;
  logic [SZ.adapters-1:0][TICKS_W-1:0] unreachable_ticks;

  // Register reachability, the own adapter counts as reachable in mesh mode
  always_ff @(posedge clk) begin
    if (!rst_n) reachable <= '0;
    else
      for (int d = 0; d < SZ.adapters; d++)
      reachable[d] <= reach.reachable[d] || (mesh_mode && adapter_id == ADAPTER_W'(d));
  end

  // Count age ticks
  assign tick_period = (age_out_cycles[23:4] == '0) ? 20'd1 : age_out_cycles[23:4];
  assign tick = tick_count >= tick_period - 20'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) tick_count <= '0;
    else if (tick) tick_count <= '0;
    else tick_count <= tick_count + 20'd1;
  end

  // Time each unreachable destination
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unreachable_ticks <= '0;
      dest_aged <= '0;
    end else begin
      for (int d = 0; d < SZ.adapters; d++) begin
        if (reachable[d]) begin
          unreachable_ticks[d] <= '0;
          dest_aged[d] <= 1'b0;
        end else if (tick && unreachable_ticks[d] != TICKS_W'(AGE_TICKS)) begin
          unreachable_ticks[d] <= unreachable_ticks[d] + TICKS_W'(1);
          if (unreachable_ticks[d] == TICKS_W'(AGE_TICKS - 1)) dest_aged[d] <= 1'b1;
        end
      end
    end
  end

  // Only the rows of adapters present in this build are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_reach;
  assign unused_reach = ^reach.link_mask ^ ^reach.reachable;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
