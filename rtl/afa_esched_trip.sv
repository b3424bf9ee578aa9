// Round trip per source adapter

module afa_esched_trip
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter int unsigned SOURCES = 256
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [  STAMP_W-1:0]             resend_wait,
    input  logic                             lookup,
    input  logic [ADAPTER_W-1:0]             lookup_source,
    output logic [  STAMP_W-1:0]             wait_steps,
    output logic [  STAMP_W-1:0]             pending_steps,
    input  logic                             sample_valid,
    input  logic [ADAPTER_W-1:0]             sample_source,
    input  logic [    BANKS-1:0]             sample_seen,
    input  logic [    BANKS-1:0][TRIP_W-1:0] sample_steps
);

  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam logic [TRIP_W-1:0] TRIP_FLOOR = TRIP_W'(RESEND_FLOOR);

  logic [SOURCES-1:0] known;

  logic update_valid;
  logic [ADAPTER_W-1:0] update_source;
  logic [BANKS-1:0] update_seen;
  logic [BANKS-1:0][TRIP_W-1:0] update_steps;
  logic [TRIP_W-1:0] longest;
  logic [SOURCE_W-1:0] update_index;
  logic write_valid;
  logic [ADAPTER_W-1:0] write_source;
  logic [SOURCE_W-1:0] write_index;
  logic [TRIP_W-1:0] write_longest;
  logic [TRIP_W-1:0] write_old;
  logic write_known;
  logic trip_raise;
  logic trip_lower;
  logic trip_write;
  logic [TRIP_W-1:0] trip_next;
  logic [TRIP_W-1:0] trip_next_floored;
  logic [SOURCE_W-1:0] lookup_index;
  logic lookup_known;
  logic [TRIP_W-1:0] lookup_floored;
  logic wait_known;
  logic [STAMP_W-1:0] wait_default;
  logic [TRIP_W-1:0] longest_floored;
  logic [TRIP_W-1:0] update_bound;
  logic [TRIP_W-1:0] write_bound;
  logic [TRIP_W-1:0] pending_bound;

  // Take the samples of one status into a register stage
  always_ff @(posedge clk) begin
    if (!rst_n) update_valid <= 1'b0;
    else update_valid <= sample_valid && (sample_seen != '0);
  end

  always_ff @(posedge clk) begin
    update_source <= sample_source;
    update_seen   <= sample_seen;
    update_steps  <= sample_steps;
  end

  always_comb begin
    longest = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (update_seen[b] && update_steps[b] > longest) longest = update_steps[b];
    end
  end

  assign update_index = SOURCE_W'(update_source);

  // Read the estimate beside the longest sample, and write it back a cycle later for timing. A
  // status of the same source one cycle ahead writes in the cycle of the read, and the RAM
  // returns the written word.
  always_ff @(posedge clk) begin
    if (!rst_n) write_valid <= 1'b0;
    else write_valid <= update_valid && 32'(update_source) < SOURCES;
  end

  always_ff @(posedge clk) begin
    write_source  <= update_source;
    write_index   <= update_index;
    write_longest <= longest;
    write_known   <= known[update_index] || (write_valid && write_index == update_index);
  end

  // Follow a longer round trip at once and a shorter one a step at a time. Samples include up
  // to one refresh period of waiting for the status, so only a sample a whole period below the
  // estimate lowers it.
  assign trip_raise = !write_known || write_longest > write_old;
  assign trip_lower = 9'(write_longest) + 9'(STEPS_PER_REFRESH) < 9'(write_old);
  assign trip_write = write_valid && (trip_raise || trip_lower);
  assign trip_next = trip_raise ? write_longest : write_old - 1'b1;
  assign trip_next_floored = (trip_next > TRIP_FLOOR) ? trip_next : TRIP_FLOOR;

  always_ff @(posedge clk) begin
    if (!rst_n) known <= '0;
    else if (write_valid) known[write_index] <= 1'b1;
  end

  // Estimates in two copies written together. The update reads the estimate itself and the
  // lookup reads it with the floor already applied, which keeps the compare off its RAM output.
  afa_ram_1r1w #(
      .DEPTH(SOURCES),
      .WIDTH(TRIP_W),
      .COLLISION("WRITE_FIRST")
  ) u_trip_update (
      .clk  (clk),
      .read (update_valid),
      .raddr(update_index),
      .rdata(write_old),
      .write(trip_write),
      .waddr(write_index),
      .wdata(trip_next)
  );

  afa_ram_1r1w #(
      .DEPTH(SOURCES),
      .WIDTH(TRIP_W),
      .COLLISION("WRITE_FIRST")
  ) u_trip_lookup (
      .clk  (clk),
      .read (lookup),
      .raddr(lookup_index),
      .rdata(lookup_floored),
      .write(trip_write),
      .waddr(write_index),
      .wdata(trip_next_floored)
  );

  // Wait for the status in its apply stage: the estimate with the floor, or the register
  // while the source has no measured round trip
  assign lookup_index = SOURCE_W'(lookup_source);
  assign lookup_known = 32'(lookup_source) < SOURCES &&
      (known[lookup_index] || (write_valid && write_index == lookup_index));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_known   <= 1'b0;
      wait_default <= resend_wait;
    end else if (lookup) begin
      wait_known   <= lookup_known;
      wait_default <= resend_wait;
    end
  end

  assign wait_steps = wait_known ? STAMP_W'(lookup_floored) : wait_default;

  // Samples of the statuses one and two cycles ahead are not in the estimate read yet. Each can
  // raise it to its longest sample at most, so the status also waits that long, which never
  // resends earlier than the finished estimate would. The two waits are compared apart to keep
  // the maximum off the RAM output.
  assign longest_floored = (longest > TRIP_FLOOR) ? longest : TRIP_FLOOR;
  assign update_bound = (update_valid && update_source == sample_source) ? longest_floored : '0;
  assign write_bound = (trip_write && write_source == sample_source) ? trip_next_floored : '0;
  assign pending_bound = (update_bound > write_bound) ? update_bound : write_bound;
  assign pending_steps = STAMP_W'(pending_bound);

endmodule
