// Egress reordering

module afa_reorder
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the timer fields of the shared configuration are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_rdesc_if.sink rdesc,
    afa_rel_if.source rel,
    afa_peer_if.user peer,
    output logic hold,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned SLICES = REORDER_SLICES;
  localparam int unsigned CLASS_SHIFT = $clog2(SZ.classes);
  localparam int unsigned INTAKE_DEPTH = 16;
  localparam int unsigned INTAKE_PTR_W = $clog2(INTAKE_DEPTH);
  localparam int unsigned PENDING_W = 4;

  localparam int unsigned EVENT_GAP_TIMEOUT = 0;
  localparam int unsigned EVENT_OPEN_TIMEOUT = 1;
  localparam int unsigned EVENT_RESYNC = 2;
  localparam int unsigned EVENT_HOLD = 3;

  typedef enum logic [REG_ADDR_W-1:0] {
    REG_RELEASED       = 16'h0000,
    REG_DUPLICATES     = 16'h0001,
    REG_GAP_TIMEOUTS   = 16'h0002,
    REG_OPEN_TIMEOUTS  = 16'h0003,
    REG_STASH_USED     = 16'h0004,
    REG_HOLD_CYCLES    = 16'h0005,
    REG_RESYNCS        = 16'h0006,
    REG_MC_TABLE_DROPS = 16'h0007,
    REG_INTAKE_STALLS  = 16'h0008
  } reg_addr_e;

  // Time base
  logic [TIME_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Slice of the offered descriptor, multicast goes to the slice with the reassembly table
  logic target;
  logic [SLICES-1:0] slice_ready;
  logic all_ready;
  logic [SLICES-1:0] intake_full;

  assign target = !rdesc.meta.mcast && slice_of(
      CONTEXT_W'({rdesc.meta.source, CLASS_SHIFT'(rdesc.meta.tclass)})
  );
  assign all_ready = &slice_ready;

  // Take a descriptor only while every intake queue has room, to keep the context hash off the
  // ready path
  assign rdesc.ready = all_ready && (intake_full == '0);

  // Intake queue and engine of each slice
  logic [SLICES-1:0] arrival_valid;
  logic [SLICES-1:0][EBUF_W-1:0] arrival_buffer;
  afa_rx_meta_t [SLICES-1:0] arrival_meta;
  logic [SLICES-1:0] arrival_take;
  logic [SLICES-1:0][INTAKE_PTR_W:0] intake_count;
  logic [SLICES-1:0] slice_release_valid;
  afa_release_t [SLICES-1:0] slice_release;
  logic [SLICES-1:0] slice_release_pop;
  logic [SLICES-1:0] slice_hold;
  logic [SLICES-1:0][SLOT_W:0] slice_stash_used;
  logic [SLICES-1:0] duplicate_pulse;
  logic [SLICES-1:0] gap_timeout_pulse;
  logic [SLICES-1:0] open_timeout_pulse;
  logic [SLICES-1:0] resync_pulse;
  logic [SLICES-1:0] mc_drop_pulse;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [EBUF_W-1:0] intake_buffer[INTAKE_DEPTH];
    afa_rx_meta_t intake_meta[INTAKE_DEPTH];
    logic [INTAKE_PTR_W-1:0] intake_read;
    logic [INTAKE_PTR_W-1:0] intake_write;
    logic intake_push;

    assign intake_push = rdesc.valid && rdesc.ready && (target == 1'(slice));
    assign intake_full[slice] = (intake_count[slice] == (INTAKE_PTR_W + 1)'(INTAKE_DEPTH));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        intake_read <= '0;
        intake_write <= '0;
        intake_count[slice] <= '0;
      end else begin
        if (intake_push) intake_write <= intake_write + 1'b1;
        if (arrival_take[slice]) intake_read <= intake_read + 1'b1;
        intake_count[slice] <= intake_count[slice] + (INTAKE_PTR_W + 1)'(intake_push)
            - (INTAKE_PTR_W + 1)'(arrival_take[slice]);
      end
    end

    always_ff @(posedge clk) begin
      if (intake_push) begin
        intake_buffer[intake_write] <= rdesc.buffer;
        intake_meta[intake_write]   <= rdesc.meta;
      end
    end

    assign arrival_valid[slice]  = (intake_count[slice] != '0);
    assign arrival_buffer[slice] = intake_buffer[intake_read];
    assign arrival_meta[slice]   = intake_meta[intake_read];

    // Register the timeouts for each slice. They are held settings, and the age tests of the
    // decision would otherwise start late, at the end of the input budget. The slice also takes the
    // settings ahead of the registers for the tests it makes a cycle early.
    logic [15:0] gap_limit;
    logic [19:0] open_limit;
    logic [15:0] skew_limit;

    always_ff @(posedge clk) begin
      gap_limit  <= cfg.gap_timeout_cycles;
      open_limit <= cfg.open_timeout_cycles;
      skew_limit <= cfg.skew_hold_cycles;
    end

    afa_reorder_slice #(
        .SZ   (SZ),
        .SLICE(slice)
    ) u_slice (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .now                     (now),
        .gap_timeout             (gap_limit),
        .open_timeout            (open_limit),
        .skew_hold               (skew_limit),
        .gap_timeout_next        (cfg.gap_timeout_cycles),
        .open_timeout_next       (cfg.open_timeout_cycles),
        .skew_hold_next          (cfg.skew_hold_cycles),
        .peer_generation         (peer.generation),
        .ready                   (slice_ready[slice]),
        .arrival_valid           (arrival_valid[slice]),
        .arrival_buffer          (arrival_buffer[slice]),
        .arrival_meta            (arrival_meta[slice]),
        .arrival_take            (arrival_take[slice]),
        .release_valid           (slice_release_valid[slice]),
        .release_head            (slice_release[slice]),
        .release_pop             (slice_release_pop[slice]),
        .hold                    (slice_hold[slice]),
        .stash_used              (slice_stash_used[slice]),
        .count_duplicate_pulse   (duplicate_pulse[slice]),
        .count_gap_timeout_pulse (gap_timeout_pulse[slice]),
        .count_open_timeout_pulse(open_timeout_pulse[slice]),
        .count_resync_pulse      (resync_pulse[slice]),
        .mc_table_drop_pulse     (mc_drop_pulse[slice])
    );
  end

  // Merge the release queues round robin, a grant stays until its release is taken
  logic turn;
  logic grant;
  logic grant_locked;
  logic grant_last;

  always_comb begin
    if (grant_locked) grant = grant_last;
    else if (slice_release_valid[turn]) grant = turn;
    else grant = !turn;
  end

  assign rel.valid = slice_release_valid[grant];
  assign rel.op = slice_release[grant].op;
  assign rel.has_buffer = slice_release[grant].has_buffer;
  assign rel.buffer = slice_release[grant].buffer;
  assign rel.context_id = slice_release[grant].context_id;
  assign rel.meta = slice_release[grant].meta;

  always_comb begin
    slice_release_pop = '0;
    slice_release_pop[grant] = rel.valid && rel.ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= 1'b0;
      grant_locked <= 1'b0;
      grant_last <= 1'b0;
    end else begin
      if (rel.valid && rel.ready) turn <= !grant;
      grant_locked <= rel.valid && !rel.ready;
      grant_last   <= grant;
    end
  end

  // Stash use and link hold over the slices
  logic [SLOT_W+1:0] stash_used;

  always_comb begin
    stash_used = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      stash_used = stash_used + (SLOT_W + 2)'(slice_stash_used[slice]);
    end
  end

  assign hold = |slice_hold;

  // Counters
  logic [REG_DATA_W-1:0] released;
  logic [REG_DATA_W-1:0] duplicates;
  logic [REG_DATA_W-1:0] gap_timeouts;
  logic [REG_DATA_W-1:0] open_timeouts;
  logic [REG_DATA_W-1:0] hold_cycles;
  logic [REG_DATA_W-1:0] resyncs;
  logic [REG_DATA_W-1:0] mc_table_drops;
  logic [REG_DATA_W-1:0] intake_stalls;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= '0;
      duplicates <= '0;
      gap_timeouts <= '0;
      open_timeouts <= '0;
      hold_cycles <= '0;
      resyncs <= '0;
      mc_table_drops <= '0;
      intake_stalls <= '0;
    end else begin
      if (rel.valid && rel.ready && (rel.op == REL_DELIVER)) released <= released + 1'b1;
      duplicates <= duplicates + REG_DATA_W'($countones(duplicate_pulse));
      gap_timeouts <= gap_timeouts + REG_DATA_W'($countones(gap_timeout_pulse));
      open_timeouts <= open_timeouts + REG_DATA_W'($countones(open_timeout_pulse));
      if (hold) hold_cycles <= hold_cycles + 1'b1;
      resyncs <= resyncs + REG_DATA_W'($countones(resync_pulse));
      mc_table_drops <= mc_table_drops + REG_DATA_W'($countones(mc_drop_pulse));
      if (rdesc.valid && !rdesc.ready && all_ready) intake_stalls <= intake_stalls + 1'b1;
    end
  end

  // Events, one pulse a cycle, so occurrences in two slices at once are spread over two cycles
  function automatic logic [PENDING_W-1:0] pending_next(input logic [PENDING_W-1:0] pending,
                                                        input logic [SLICES-1:0] pulses);
    logic [PENDING_W:0] sum;
    sum = (PENDING_W + 1)'(pending) + (PENDING_W + 1)'($countones(pulses)) -
        (PENDING_W + 1)'(pending != '0);
    return sum[PENDING_W] ? '1 : sum[PENDING_W-1:0];
  endfunction

  logic [PENDING_W-1:0] gap_pending;
  logic [PENDING_W-1:0] open_pending;
  logic [PENDING_W-1:0] resync_pending;
  logic hold_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
      hold_last <= 1'b0;
      gap_pending <= '0;
      open_pending <= '0;
      resync_pending <= '0;
    end else begin
      hold_last <= hold;
      gap_pending <= pending_next(gap_pending, gap_timeout_pulse);
      open_pending <= pending_next(open_pending, open_timeout_pulse);
      resync_pending <= pending_next(resync_pending, resync_pulse);
      events[EVENT_GAP_TIMEOUT] <= (gap_pending != '0);
      events[EVENT_OPEN_TIMEOUT] <= (open_pending != '0);
      events[EVENT_RESYNC] <= (resync_pending != '0);
      events[EVENT_HOLD] <= hold && !hold_last;
    end
  end

  // Register reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= regs.req && !regs.ack;
      regs.rdata <= '0;
      if (regs.req && !regs.write) begin
        unique case (regs.addr)
          REG_RELEASED: regs.rdata <= released;
          REG_DUPLICATES: regs.rdata <= duplicates;
          REG_GAP_TIMEOUTS: regs.rdata <= gap_timeouts;
          REG_OPEN_TIMEOUTS: regs.rdata <= open_timeouts;
          REG_STASH_USED: regs.rdata <= REG_DATA_W'(stash_used);
          REG_HOLD_CYCLES: regs.rdata <= hold_cycles;
          REG_RESYNCS: regs.rdata <= resyncs;
          REG_MC_TABLE_DROPS: regs.rdata <= mc_table_drops;
          REG_INTAKE_STALLS: regs.rdata <= intake_stalls;
          default: regs.rdata <= '0;
        endcase
      end
    end
  end

endmodule
