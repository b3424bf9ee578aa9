// Reorder checker

module afa_reorder_check
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter int unsigned INTAKE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                         rdesc_valid,
    input logic                         rdesc_ready,
    input logic         [   EBUF_W-1:0] rdesc_buffer,
    input logic                         rel_valid,
    input logic                         rel_ready,
    input afa_rel_op_e                  rel_op,
    input logic                         rel_has_buffer,
    input logic         [   EBUF_W-1:0] rel_buffer,
    input logic         [CONTEXT_W-1:0] rel_context,
    input afa_rx_meta_t                 rel_meta,

    // Intake queues and slices
    input logic                                                      all_ready,
    input logic         [REORDER_SLICES-1:0][$clog2(INTAKE_DEPTH):0] intake_count,
    input logic         [REORDER_SLICES-1:0]                         arrival_take,
    input logic         [REORDER_SLICES-1:0]                         release_pop,
    input afa_release_t [REORDER_SLICES-1:0]                         release_head
);

  localparam int unsigned TALLY_W = 16;

  // Release handshake
  property release_stable;
    @(posedge clk) disable iff (!rst_n) rel_valid && !rel_ready |=> rel_valid && $stable(
        rel_op
    ) && $stable(
        rel_has_buffer
    ) && $stable(
        rel_buffer
    ) && $stable(
        rel_context
    ) && $stable(
        rel_meta
    );
  endproperty
  assert property (release_stable)
  else $error("release changed while not taken");

  // Nothing taken in before the slices are cleared
  assert property (@(posedge clk) disable iff (!rst_n) rdesc_ready |-> all_ready)
  else $error("descriptor taken during the clearing sweep");

  for (genvar slice = 0; slice < REORDER_SLICES; slice++) begin : g_slice
    assert property (@(posedge clk) disable iff (!rst_n) 32'(intake_count[slice]) <= INTAKE_DEPTH)
    else $error("intake queue %0d overflow", slice);
  end

  // Every buffer taken in once and released once
  afa_reorder_buffer_check u_buffer_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .take_valid    (rdesc_valid && rdesc_ready),
      .take_buffer   (rdesc_buffer),
      .release_valid (rel_valid && rel_ready && rel_has_buffer),
      .release_buffer(rel_buffer)
  );

  // Descriptors taken in are queued for a slice or inside one
  logic [TALLY_W-1:0] taken;
  logic [TALLY_W-1:0] returned;
  logic [TALLY_W-1:0] in_slices;
  logic [TALLY_W-1:0] queued;
  logic [TALLY_W-1:0] slice_in;
  logic [TALLY_W-1:0] slice_out;

  always_comb begin
    queued = '0;
    slice_in = '0;
    slice_out = '0;
    for (int slice = 0; slice < REORDER_SLICES; slice++) begin
      queued = queued + TALLY_W'(intake_count[slice]);
      slice_in = slice_in + TALLY_W'(arrival_take[slice]);
      slice_out = slice_out + TALLY_W'(release_pop[slice] && release_head[slice].has_buffer);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      returned <= '0;
      in_slices <= '0;
    end else begin
      taken <= taken + TALLY_W'(rdesc_valid && rdesc_ready);
      returned <= returned + TALLY_W'(rel_valid && rel_ready && rel_has_buffer);
      in_slices <= in_slices + slice_in - slice_out;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) (taken - returned) == (queued + in_slices))
  else
    $error(
        "descriptor count mismatch: taken %0d returned %0d queued %0d in slices %0d",
        taken,
        returned,
        queued,
        in_slices
    );

  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && rel_ready |-> $countones(
      release_pop
  ) == 1)
  else $error("release taken from %0d slices", $countones(release_pop));

endmodule

bind afa_reorder afa_reorder_check #(
    .INTAKE_DEPTH(INTAKE_DEPTH)
) u_reorder_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .rdesc_valid   (rdesc.valid),
    .rdesc_ready   (rdesc.ready),
    .rdesc_buffer  (rdesc.buffer),
    .rel_valid     (rel.valid),
    .rel_ready     (rel.ready),
    .rel_op        (rel.op),
    .rel_has_buffer(rel.has_buffer),
    .rel_buffer    (rel.buffer),
    .rel_context   (rel.context_id),
    .rel_meta      (rel.meta),
    .all_ready     (all_ready),
    .intake_count  (intake_count),
    .arrival_take  (arrival_take),
    .release_pop   (slice_release_pop),
    .release_head  (slice_release)
);
