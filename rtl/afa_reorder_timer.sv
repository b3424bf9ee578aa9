// Reorder timer scan

module afa_reorder_timer
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter  int unsigned CONTEXTS = SIZE_FULL.contexts,
    localparam int unsigned INDEX_W  = $clog2(CONTEXTS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init,
    input logic [TIME_W-1:0] now,
    input logic [      15:0] gap_timeout,
    input logic [      19:0] open_timeout,
    input logic [      15:0] skew_hold,

    // Timer copy written with every context update
    input logic                     write,
    input logic       [INDEX_W-1:0] write_context,
    input afa_timer_t               write_timer,

    // Expired context, re-checked by the engine
    output logic               expired_valid,
    output logic [INDEX_W-1:0] expired_context,
    input  logic               expired_take
);

  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned ROWS = (CONTEXTS + LANES - 1) / LANES;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TIMER_W = $bits(afa_timer_t);

  // Lane RAMs, lane = low context bits
  logic [ROW_W-1:0] scan_row;
  logic scan_read;
  logic [LANES-1:0][TIMER_W-1:0] lane_rdata;
  logic [ROW_W-1:0] write_row;
  logic [LANE_W-1:0] write_lane;

  assign write_row  = ROW_W'(write_context >> LANE_W);
  assign write_lane = LANE_W'(write_context);

  // Give a scan that meets the write of its row the new timer. The undefined word could raise a
  // false expiry, and each one costs the engine an operation slot ahead of the arrivals.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    afa_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(TIMER_W),
        .COLLISION("WRITE_FIRST")
    ) u_lane (
        .clk  (clk),
        .read (scan_read),
        .raddr(scan_row),
        .rdata(lane_rdata[l]),
        .write(init || (write && (write_lane == LANE_W'(l)))),
        .waddr(init ? scan_row : write_row),
        .wdata(init ? '0 : write_timer)
    );
  end

  // Pending expired lanes of one row, handed out lowest first
  logic [LANES-1:0] pending;
  logic [ROW_W-1:0] pending_row;
  logic [LANE_W-1:0] pending_lane;
  logic [LANES-1:0] pending_left;
  logic load;

  // Contexts taken in the last RECENT cycles. Their copies are written only once the engine has
  // decided, so they are not loaded again before, or each would take another operation.
  localparam int unsigned RECENT = 3;

  logic [RECENT-1:0] recent_valid;
  logic [RECENT-1:0][INDEX_W-1:0] recent_context;

  always_ff @(posedge clk) begin
    if (!rst_n) recent_valid <= '0;
    else recent_valid <= {recent_valid[RECENT-2:0], expired_take};
    recent_context <= {recent_context[RECENT-2:0], expired_context};
  end

  // Expiry test on the row read in the last cycle
  logic data_valid;
  logic [ROW_W-1:0] data_row;
  logic [LANES-1:0] data_expired;
  logic [LANES-1:0] data_recent;

  // A row is loaded only once the last pending lane is taken, so that lane counts as taken now
  always_comb begin
    data_recent = '0;
    if ((pending != '0) && (pending_row == data_row)) data_recent[pending_lane] = 1'b1;
    for (int r = 0; r < RECENT; r++) begin
      if (recent_valid[r] && (ROW_W'(recent_context[r] >> LANE_W) == data_row)) begin
        data_recent[LANE_W'(recent_context[r])] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      afa_timer_t timer;
      logic [TIME_W-1:0] age;
      timer = afa_timer_t'(lane_rdata[l]);
      age   = now - timer.stamp;
      unique case (timer.kind)
        TIMER_GAP: data_expired[l] = age >= TIME_W'(gap_timeout);
        TIMER_OPEN: data_expired[l] = age >= TIME_W'(open_timeout);
        TIMER_SKEW: data_expired[l] = age >= TIME_W'(skew_hold);
        default: data_expired[l] = 1'b0;
      endcase
      if (!data_valid || data_recent[l] || ((ROW_W'(data_row) * LANES + l) >= CONTEXTS)) begin
        data_expired[l] = 1'b0;
      end
    end
  end

  // Pick the lowest pending lane
  always_comb begin
    pending_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (pending[l]) pending_lane = LANE_W'(l);
    end
    pending_left = pending;
    if (expired_take) pending_left[pending_lane] = 1'b0;
  end

  // Read the next row whenever no expired lane is left over. A row read while lanes are still
  // pending is read again once they are taken, so a loaded row is never more than a cycle old.
  assign scan_read = init || (pending_left == '0);
  assign load = data_valid && (pending_left == '0);
  assign expired_valid = |pending;
  assign expired_context = INDEX_W'({pending_row, pending_lane});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_row <= '0;
      data_valid <= 1'b0;
      data_row <= '0;
      pending <= '0;
      pending_row <= '0;
    end else begin
      if (scan_read) begin
        scan_row   <= (scan_row == ROW_W'(ROWS - 1)) ? '0 : scan_row + 1'b1;
        data_row   <= scan_row;
        data_valid <= !init;
      end else begin
        data_valid <= 1'b0;
        if (data_valid) scan_row <= data_row;
      end
      if (load) begin
        pending <= data_expired;
        pending_row <= data_row;
      end else begin
        pending <= pending_left;
      end
    end
  end

endmodule
