// Reorder timer expiry checker

module afa_reorder_expiry_check
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter afa_size_t   SZ            = SIZE_FULL,
    parameter int unsigned FOLLOW_DEPTH  = 8,
    parameter int unsigned RELEASE_DEPTH = 64,
    parameter int unsigned TIMER_TURN    = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [TIME_W-1:0] now,
    input logic [      15:0] gap_timeout,
    input logic [      19:0] open_timeout,
    input logic [      15:0] skew_hold,

    // Context writes and decisions
    input logic                                                  ctx_write,
    input logic         [$clog2(SZ.contexts/REORDER_SLICES)-1:0] ctx_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that choose the timer are read
    input afa_ctx_t                                              ctx_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                  decide_valid,
    input afa_op_kind_e                                          decide_kind,
    input logic         [                         CONTEXT_W-1:0] decide_context,

    // Expiry offered by the timer scan
    input logic offer_valid,
    input logic offer_take,

    // Room for a new operation
    input logic       engine_ready,
    input logic       compare_valid,
    input logic       decide_busy,
    input logic [7:0] follow_count,
    input logic [7:0] release_count
);

  localparam int unsigned CONTEXTS = SZ.contexts / REORDER_SLICES;
  localparam int unsigned INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned LANES = 16;
  localparam int unsigned ROWS = (CONTEXTS + LANES - 1) / LANES;
  localparam int unsigned ROW_MATES = (CONTEXTS < LANES) ? CONTEXTS - 1 : LANES - 1;

  // Every other context can be offered ahead once, and those of its own row once more after the
  // scan comes round. Each offer is taken within TIMER_TURN counted cycles, the scan spends at
  // most two cycles on every row, and three cycles pass from the last row read to the decision.
  localparam int unsigned EXPIRY_BOUND = (CONTEXTS + ROW_MATES) * TIMER_TURN + 2 * ROWS + 3;
  localparam int unsigned WAIT_W = $clog2(EXPIRY_BOUND + 2);
`ifdef FORMAL
  localparam int unsigned WATCHERS = 1;
`else
  localparam int unsigned WATCHERS = (CONTEXTS < 4) ? CONTEXTS : 4;
`endif

  // Timer that runs for a context, by the timers table of the reorder guide
  afa_timer_kind_e written_timer;

  always_comb begin
    if (ctx_data.mode == MODE_GATHER) written_timer = TIMER_SKEW;
    else if (ctx_data.mode != MODE_RUN) written_timer = TIMER_NONE;
    else if (ctx_data.held != '0) begin
      written_timer = (ctx_data.oldest_known && (ctx_data.next_known || (ctx_data.walking
          && !ctx_data.lapsed && (ctx_data.walk_pos != ctx_data.expected)))) ? TIMER_GAP : TIMER_NONE;
    end else written_timer = ctx_data.open ? TIMER_OPEN : TIMER_NONE;
  end

  // Count only cycles in which the engine could take a new operation
  logic engine_open;

  assign engine_open = engine_ready
      && ((32'(RELEASE_DEPTH) - 32'(release_count)) >= 4 * LOOKUP_WIDTH)
      && ((32'(follow_count) + 32'(compare_valid) + 32'(decide_busy)) < FOLLOW_DEPTH);

  // Every offer is taken by the TIMER_TURN-th counted cycle
  logic [WAIT_W-1:0] offer_waited;

  always_ff @(posedge clk) begin
    if (!rst_n || !offer_valid || offer_take) offer_waited <= '0;
    else if (engine_open && (offer_waited != '1)) offer_waited <= offer_waited + 1'b1;
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) a_offer_taken_proof : assert (32'(offer_waited) < TIMER_TURN);
  end
`else
  a_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(offer_waited) < TIMER_TURN)
  else $error("timer expiry offered for %0d counted cycles", offer_waited);

  c_offer_on_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      offer_take && (32'(offer_waited) == TIMER_TURN - 1));
`endif

  for (genvar watcher = 0; watcher < WATCHERS; watcher++) begin : g_watch
    logic [INDEX_W-1:0] watched;
    logic armed;
    afa_timer_kind_e kind;
    logic [TIME_W-1:0] stamp;
    logic [TIME_W-1:0] age;
    logic expired;
    logic served;
    logic [WAIT_W-1:0] waited;
    logic changed;
    logic own_write;
    logic take;
    logic done;

    assign age = now - stamp;
    assign served = decide_valid && (decide_kind == OP_TIMER)
        && (INDEX_W'(decide_context >> 1) == watched);
    assign changed = (written_timer != kind) || (ctx_data.stamp != stamp);

    always_comb begin
      unique case (kind)
        TIMER_GAP: expired = armed && (age >= TIME_W'(gap_timeout));
        TIMER_OPEN: expired = armed && (age >= TIME_W'(open_timeout));
        TIMER_SKEW: expired = armed && (age >= TIME_W'(skew_hold));
        default: expired = 1'b0;
      endcase
    end

    assign own_write = ctx_write && (ctx_index == watched) && (changed || !armed);

`ifdef FORMAL
    // Watch any one context, a register that never changes and starts anywhere
    assign take = 1'b0;

    always_ff @(posedge clk) watched <= watched;
`else
    // Take the next context of this watcher's share that starts a timer, once the last one was
    // served or stopped its timer
    assign take = ctx_write && (!armed || (kind == TIMER_NONE) || done)
        && (32'(ctx_index) % WATCHERS == watcher) && (written_timer != TIMER_NONE);

    always_ff @(posedge clk) begin
      if (!rst_n) watched <= '0;
      else if (take) watched <= ctx_index;
    end

    always_ff @(posedge clk) begin
      if (!rst_n || take) done <= 1'b0;
      else if (served) done <= 1'b1;
    end
`endif

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed  <= 1'b0;
        waited <= '0;
      end else if (take || own_write) begin
        armed  <= 1'b1;
        kind   <= written_timer;
        stamp  <= ctx_data.stamp;
        waited <= '0;
      end else if (served || !expired) begin
        waited <= '0;
      end else if (engine_open && (waited != '1)) begin
        waited <= waited + 1'b1;
      end
    end

`ifdef FORMAL
    always_ff @(posedge clk) begin
      if (rst_n) a_expiry_decided_proof : assert (32'(waited) <= EXPIRY_BOUND);
    end
`else
    a_expiry_decided :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(waited) <= EXPIRY_BOUND)
    else
      $error(
          "context %0d expired %0d counted cycles ago without a timer operation, bound %0d",
          watched,
          waited,
          EXPIRY_BOUND
      );

    c_expiry_decided :
    cover property (@(posedge clk) disable iff (!rst_n) served && expired && (waited != '0));
`endif
  end

endmodule

bind afa_reorder_slice afa_reorder_expiry_check #(
    .SZ           (SZ),
    .FOLLOW_DEPTH (FOLLOW_DEPTH),
    .RELEASE_DEPTH(RELEASE_DEPTH),
    .TIMER_TURN   (TIMER_TURN)
) u_reorder_expiry_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .now           (now),
    .gap_timeout   (gap_timeout),
    .open_timeout  (open_timeout),
    .skew_hold     (skew_hold),
    .ctx_write     (ctx_wr_valid),
    .ctx_index     (ctx_wr_addr),
    .ctx_data      (ctx_wr_data),
    .decide_valid  (s2_valid),
    .decide_kind   (s2_op.kind),
    .decide_context(s2_op.context_id),
    .offer_valid   (timer_valid),
    .offer_take    (timer_take),
    .engine_ready  (engine_ready),
    .compare_valid (s1_valid),
    .decide_busy   (s2_valid),
    .follow_count  (8'(follow_queued)),
    .release_count (8'(release_count))
);
