// Ingress scheduler arrival lane

module afa_isched_queue
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ        = SIZE_FULL,
    parameter  int unsigned EOPS_W    = 16,
    parameter  int unsigned LENGTHS   = 8,
    localparam int unsigned VOQ_IW    = $clog2(SZ.voqs),
    localparam int unsigned LENGTHS_W = LENGTHS * PKT_UNITS_W
) (
    input logic clk,
    input logic rst_n,

    afa_qevt_if.sink qevt,

    // Second read port for the start pipeline
    input  logic                 lookup_read,
    input  logic [   VOQ_IW-1:0] lookup_voq,
    output logic [  COUNT_W-1:0] lookup_enqueued,
    output logic [   EOPS_W-1:0] lookup_eops,
    output logic [LENGTHS_W-1:0] lookup_lengths,

    // Write of the previous cycle, for readers that bypass the RAM
    output logic                 last_write_valid,
    output logic [   VOQ_IW-1:0] last_write_voq,
    output logic [  COUNT_W-1:0] last_write_enqueued,
    output logic [   EOPS_W-1:0] last_write_eops,
    output logic [LENGTHS_W-1:0] last_write_lengths,

    // Unicast arrival as written this cycle
    output logic                   arrive_valid,
    output logic [     VOQ_IW-1:0] arrive_voq,
    output logic                   arrive_sop,
    output logic                   arrive_eop,
    output logic [PKT_UNITS_W-1:0] arrive_units,
    output logic [    COUNT_W-1:0] arrive_enqueued,
    output logic [     EOPS_W-1:0] arrive_eops,
    output logic [  LENGTHS_W-1:0] arrive_lengths
);

  localparam int unsigned LANE_W = EOPS_W + LENGTHS_W;
  localparam int unsigned ENTRY_W = COUNT_W + LANE_W;
  localparam int unsigned SLOT_W = $clog2(LENGTHS);

  logic stage0_valid;
  logic [VOQ_IW-1:0] stage0_voq;
  logic stage0_sop;
  logic stage0_eop;
  logic [COUNT_W-1:0] stage0_enqueued;
  logic [PKT_UNITS_W-1:0] stage0_units;

  logic [LANE_W-1:0] lane_rdata;
  logic [ENTRY_W-1:0] lookup_rdata;
  logic [EOPS_W-1:0] old_eops;
  logic [LENGTHS-1:0][PKT_UNITS_W-1:0] old_lengths;
  logic [LENGTHS-1:0][PKT_UNITS_W-1:0] new_lengths;

  // RAM contents are unknown after reset, so entries never written read as zero
  logic [SZ.voqs-1:0] written;
  logic lane_written;
  logic lookup_written;

  // Register the unicast event
  always_ff @(posedge clk) begin
    if (!rst_n) stage0_valid <= 1'b0;
    else stage0_valid <= qevt.valid && !qevt.mcast && (32'(qevt.voq) < SZ.voqs);
  end

  always_ff @(posedge clk) begin
    stage0_voq <= VOQ_IW'(qevt.voq);
    stage0_sop <= qevt.sop;
    stage0_eop <= qevt.eop;
    stage0_enqueued <= qevt.enqueued;
    stage0_units <= qevt.pkt_units;
  end

  // Count the queued ends of packet and keep the last lengths, indexed by end-of-packet count
  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(LANE_W)
  ) u_arrival_lane (
      .clk  (clk),
      .read (qevt.valid),
      .raddr(VOQ_IW'(qevt.voq)),
      .rdata(lane_rdata),
      .write(arrive_valid),
      .waddr(arrive_voq),
      .wdata({arrive_eops, arrive_lengths})
  );

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(ENTRY_W)
  ) u_arrival_lookup (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(arrive_valid),
      .waddr(arrive_voq),
      .wdata({arrive_enqueued, arrive_eops, arrive_lengths})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) written <= '0;
    else if (arrive_valid) written[arrive_voq] <= 1'b1;
  end

  always_ff @(posedge clk) begin
    lane_written   <= written[VOQ_IW'(qevt.voq)];
    lookup_written <= written[lookup_voq];
  end

  assign lookup_enqueued = lookup_written ? lookup_rdata[ENTRY_W-1:LANE_W] : '0;
  assign lookup_eops = lookup_written ? lookup_rdata[LANE_W-1:LENGTHS_W] : '0;
  assign lookup_lengths = lookup_rdata[LENGTHS_W-1:0];

  always_comb begin
    if (last_write_valid && last_write_voq == stage0_voq) begin
      old_eops = last_write_eops;
      old_lengths = last_write_lengths;
    end else begin
      old_eops = lane_written ? lane_rdata[LANE_W-1:LENGTHS_W] : '0;
      old_lengths = lane_rdata[LENGTHS_W-1:0];
    end
  end

  // Put the packet length in the entry of its end-of-packet count
  always_comb begin
    new_lengths = old_lengths;
    if (stage0_eop) new_lengths[old_eops[SLOT_W-1:0]] = stage0_units;
  end

  assign arrive_valid = stage0_valid;
  assign arrive_voq = stage0_voq;
  assign arrive_sop = stage0_sop;
  assign arrive_eop = stage0_eop;
  assign arrive_units = stage0_units;
  assign arrive_enqueued = stage0_enqueued;
  assign arrive_eops = old_eops + EOPS_W'(stage0_eop);
  assign arrive_lengths = new_lengths;

  always_ff @(posedge clk) begin
    if (!rst_n) last_write_valid <= 1'b0;
    else last_write_valid <= arrive_valid;
  end

  always_ff @(posedge clk) begin
    last_write_voq <= arrive_voq;
    last_write_enqueued <= arrive_enqueued;
    last_write_eops <= arrive_eops;
    last_write_lengths <= arrive_lengths;
  end

endmodule
