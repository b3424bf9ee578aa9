// Round trip estimate checker

module afa_esched_trip_check
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter  int unsigned SOURCES  = 256,
    localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ SOURCES-1:0] known,
    input logic                lookup,
    input logic [SOURCE_W-1:0] lookup_index,
    input logic [ STAMP_W-1:0] wait_steps,
    input logic                update_valid,
    input logic [SOURCE_W-1:0] update_index,
    input logic                write_valid,
    input logic                write_known,
    input logic [  TRIP_W-1:0] write_old,
    input logic                trip_write,
    input logic [SOURCE_W-1:0] write_index,
    input logic [  TRIP_W-1:0] trip_next
);

  // Estimates as the update writes them
  logic [SOURCES-1:0][TRIP_W-1:0] shadow_trip;
  logic [TRIP_W-1:0] expected_old;
  logic looked_up;
  logic expected_known;
  logic [TRIP_W-1:0] expected_trip;

  // A read beside the write of its source returns the written estimate
  always_ff @(posedge clk) begin
    if (trip_write) shadow_trip[write_index] <= trip_next;
    if (update_valid) begin
      expected_old <= (trip_write && write_index == update_index) ? trip_next :
          shadow_trip[update_index];
    end
    if (lookup) begin
      expected_trip <= (trip_write && write_index == lookup_index) ? trip_next :
          shadow_trip[lookup_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_up <= 1'b0;
    end else begin
      looked_up <= lookup;
      if (lookup)
        expected_known <= known[lookup_index] || (write_valid && write_index == lookup_index);
    end
  end

  // The update of a measured source reads the estimate it replaces
  a_update_reads_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_known |-> write_old == expected_old)
  else
    $error(
        "estimate of source %0d read as %0d, last written %0d", write_index, write_old, expected_old
    );

  // A lookup of a measured source waits the last estimate, at least the floor
  a_lookup_reads_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      looked_up && expected_known |->
      wait_steps == ((STAMP_W'(expected_trip) > RESEND_FLOOR) ? STAMP_W'(expected_trip) :
                     RESEND_FLOOR))
  else $error("lookup waits %0d, last estimate %0d", wait_steps, expected_trip);

endmodule

bind afa_esched_trip afa_esched_trip_check #(
    .SOURCES(SOURCES)
) u_trip_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .known       (known),
    .lookup      (lookup),
    .lookup_index(lookup_index),
    .wait_steps  (wait_steps),
    .update_valid(update_valid),
    .update_index(update_index),
    .write_valid (write_valid),
    .write_known (write_known),
    .write_old   (write_old),
    .trip_write  (trip_write),
    .write_index (write_index),
    .trip_next   (trip_next)
);
