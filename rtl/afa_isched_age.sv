// Ingress scheduler destination age-out

module afa_isched_age
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ           = SIZE_FULL,
    localparam int unsigned VOQ_IW       = $clog2(SZ.voqs),
    localparam int unsigned GROUPS       = SZ.voqs / 8,
    localparam int unsigned SWEEP        = (GROUPS < 16) ? GROUPS : 16,
    localparam int unsigned SWEEP_BLOCKS = GROUPS / SWEEP,
    localparam int unsigned SWEEP_IW     = (SWEEP_BLOCKS > 1) ? $clog2(SWEEP_BLOCKS) : 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The time is counted in sixteenths
    input logic [23:0] age_out_cycles,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic running,
    input logic [255:0] reachable,
    afa_group_if.user group,

    input logic              arrive_valid,
    input logic [VOQ_IW-1:0] arrive_voq,

    output logic [255:0] dest_aged,
    output logic [255:0] dest_startable,

    output logic              flush_request_valid,
    output logic [VOQ_IW-1:0] flush_request_voq,
    input  logic              flush_request_ready
);

  // The age-out time is counted in sixteenths, so a destination ages between
  // AGE_OUT and AGE_OUT * 17 / 16 cycles after it became unreachable
  localparam int unsigned AGE_TICKS = 17;
  localparam int unsigned TICKS_W = 5;
  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNKS = (SZ.voqs + CHUNK - 1) / CHUNK;
  localparam int unsigned CHUNK_IW = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  logic [19:0] tick_period;
  logic [19:0] tick_count;
  logic tick;
  logic [255:0][TICKS_W-1:0] unreachable_ticks;
  logic [255:0] aged_rise;
  logic [255:0] aged_now;
  logic [GROUPS-1:0] group_marked;
  logic [SWEEP_IW-1:0] sweep_block;
  logic [SWEEP_BLOCKS-1:0][SWEEP-1:0][ADAPTER_W-1:0] sweep_dest;
  logic [SWEEP_BLOCKS-1:0][SWEEP-1:0] sweep_valid;
  logic [SWEEP-1:0] sweep_aged;
  logic [SZ.voqs-1:0] flush_pending;
  logic [CHUNK_IW-1:0] chunk_pointer;
  logic [CHUNKS-1:0][CHUNK-1:0] pending_by_chunk;
  logic [CHUNK-1:0] chunk_bits;
  logic chunk_found;
  logic [$clog2(CHUNK)-1:0] chunk_first;
  logic load;
  logic [VOQ_IW-1:0] load_voq;

  // Count age ticks
  assign tick_period = (age_out_cycles[23:4] == '0) ? 20'd1 : age_out_cycles[23:4];
  assign tick = running && tick_count >= tick_period - 20'd1;

  always_ff @(posedge clk) begin
    if (!rst_n || !running) tick_count <= '0;
    else if (tick) tick_count <= '0;
    else tick_count <= tick_count + 20'd1;
  end

  // Time each unreachable destination only while running. Every destination is unreachable
  // until reachability cells are taken, so timing it while stopped would age out and flush the
  // empty VOQs of a slow bring-up.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unreachable_ticks <= '0;
      dest_aged <= '0;
    end else begin
      for (int d = 0; d < 256; d++) begin
        if (d >= SZ.adapters || reachable[d] || !running) begin
          unreachable_ticks[d] <= '0;
          dest_aged[d] <= 1'b0;
        end else if (tick && unreachable_ticks[d] != TICKS_W'(AGE_TICKS)) begin
          unreachable_ticks[d] <= unreachable_ticks[d] + TICKS_W'(1);
          if (unreachable_ticks[d] == TICKS_W'(AGE_TICKS - 1)) dest_aged[d] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int d = 0; d < 256; d++) begin
      aged_rise[d] = !(d >= SZ.adapters || reachable[d]) && tick && !dest_aged[d]
          && unreachable_ticks[d] == TICKS_W'(AGE_TICKS - 1);
      dest_startable[d] = (d < SZ.adapters) && reachable[d] && !dest_aged[d];
      aged_now[d] = dest_aged[d] || aged_rise[d];
    end
  end

  // Visit SWEEP groups a cycle and mark a group once when its destination has aged. Each visit
  // reads the destination's state through a 256-way mux, so visiting every group each cycle would
  // cost one such mux per group. A group is seen within GROUPS / SWEEP cycles, far below the
  // age-out time.
  assign sweep_dest  = group.dest[GROUPS-1:0];
  assign sweep_valid = group.valid[GROUPS-1:0];

  always_comb begin
    for (int k = 0; k < SWEEP; k++)
    sweep_aged[k] = sweep_valid[sweep_block][k] && aged_now[sweep_dest[sweep_block][k]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_marked <= '0;
      sweep_block  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++)
      if (g / SWEEP == int'(sweep_block)) group_marked[g] <= sweep_aged[g%SWEEP];
      sweep_block <= (sweep_block == SWEEP_IW'(SWEEP_BLOCKS - 1)) ? '0 : sweep_block + SWEEP_IW'(1);
    end
  end

  // Mark VOQs for a flush, a set wins over the clear of a load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_pending <= '0;
    end else begin
      if (load) flush_pending[load_voq] <= 1'b0;
      for (int g = 0; g < GROUPS; g++)
      if (g / SWEEP == int'(sweep_block) && sweep_aged[g%SWEEP] && !group_marked[g])
        flush_pending[8*g+:8] <= '1;
      if (arrive_valid && dest_aged[group.dest[arrive_voq[VOQ_IW-1:3]]])
        flush_pending[arrive_voq] <= 1'b1;
    end
  end

  // Scan one chunk of VOQs per cycle
  assign pending_by_chunk = (CHUNKS * CHUNK)'(flush_pending);

  always_comb begin
    chunk_bits  = pending_by_chunk[chunk_pointer];
    chunk_found = 1'b0;
    chunk_first = '0;
    for (int i = CHUNK - 1; i >= 0; i--) begin
      if (chunk_bits[i]) begin
        chunk_found = 1'b1;
        chunk_first = $clog2(CHUNK)'(i);
      end
    end
  end

  assign load = chunk_found && (!flush_request_valid || flush_request_ready);
  assign load_voq = VOQ_IW'(int'(chunk_pointer) * CHUNK + int'(chunk_first));

  always_ff @(posedge clk) begin
    if (!rst_n) chunk_pointer <= '0;
    else if (!chunk_found)
      chunk_pointer <= (chunk_pointer == CHUNK_IW'(CHUNKS - 1)) ? '0 : chunk_pointer + CHUNK_IW'(1);
  end

  // A destination that is reachable again drops its waiting flush
  always_ff @(posedge clk) begin
    if (!rst_n) flush_request_valid <= 1'b0;
    else if (load) flush_request_valid <= 1'b1;
    else if (flush_request_ready || !dest_aged[group.dest[flush_request_voq[VOQ_IW-1:3]]])
      flush_request_valid <= 1'b0;
  end

  always_ff @(posedge clk) if (load) flush_request_voq <= load_voq;

endmodule
