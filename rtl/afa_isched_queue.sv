// Ingress scheduler arrival lane

module afa_isched_queue
  import afa_pkg::*;
  import afa_isched_pkg::*;
#(
    parameter  afa_size_t   SZ     = SIZE_FULL,
    parameter  int unsigned EOPS_W = 16,
    localparam int unsigned VOQ_IW = $clog2(SZ.voqs)
) (
    input logic clk,
    input logic rst_n,

    afa_qevt_if.sink qevt,

    // Second read port for the start pipeline
    input  logic                           lookup_read,
    input  logic             [ VOQ_IW-1:0] lookup_voq,
    output logic             [COUNT_W-1:0] lookup_enqueued,
    output logic             [ EOPS_W-1:0] lookup_eops,
    output afa_isched_ring_t               lookup_ring,

    // Write of the previous cycle, for readers that bypass the RAM
    output logic                           last_write_valid,
    output logic             [ VOQ_IW-1:0] last_write_voq,
    output logic             [COUNT_W-1:0] last_write_enqueued,
    output logic             [ EOPS_W-1:0] last_write_eops,
    output afa_isched_ring_t               last_write_ring,

    // Unicast arrival as written this cycle
    output logic                               arrive_valid,
    output logic             [     VOQ_IW-1:0] arrive_voq,
    output logic                               arrive_sop,
    output logic                               arrive_eop,
    output logic                               arrive_ahead,
    output logic             [PKT_UNITS_W-1:0] arrive_units,
    output logic             [    COUNT_W-1:0] arrive_enqueued,
    output logic             [     EOPS_W-1:0] arrive_eops,
    output afa_isched_ring_t                   arrive_ring
);

  localparam int unsigned LANE_W = EOPS_W + $bits(afa_isched_ring_t);
  localparam int unsigned ENTRY_W = COUNT_W + LANE_W;

  logic stage0_valid;
  logic [VOQ_IW-1:0] stage0_voq;
  logic stage0_sop;
  logic stage0_eop;
  logic stage0_ahead;
  logic [COUNT_W-1:0] stage0_enqueued;
  logic [PKT_UNITS_W-1:0] stage0_units;

  logic [LANE_W-1:0] lane_rdata;
  logic [ENTRY_W-1:0] lookup_rdata;
  logic [EOPS_W-1:0] old_eops;
  afa_isched_ring_t old_ring;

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
    stage0_ahead <= qevt.eop && qevt.ahead;
    stage0_enqueued <= qevt.enqueued;
    stage0_units <= qevt.pkt_units;
  end

  // Count the queued ends of packet and keep the lengths of packets that are never announced
  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(LANE_W),
      .COLLISION("DISCARD")
  ) u_arrival_lane (
      .clk  (clk),
      .read (qevt.valid),
      .raddr(VOQ_IW'(qevt.voq)),
      .rdata(lane_rdata),
      .write(arrive_valid),
      .waddr(arrive_voq),
      .wdata({arrive_eops, arrive_ring})
  );

  afa_ram_1r1w #(
      .DEPTH(SZ.voqs),
      .WIDTH(ENTRY_W),
      .COLLISION("DISCARD")
  ) u_arrival_lookup (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_voq),
      .rdata(lookup_rdata),
      .write(arrive_valid),
      .waddr(arrive_voq),
      .wdata({arrive_enqueued, arrive_eops, arrive_ring})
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
  assign lookup_eops = lookup_written ? lookup_rdata[LANE_W-1:$bits(afa_isched_ring_t)] : '0;
  assign lookup_ring = lookup_written ? lookup_rdata[$bits(afa_isched_ring_t)-1:0] : '0;

  always_comb begin
    if (last_write_valid && last_write_voq == stage0_voq) begin
      old_eops = last_write_eops;
      old_ring = last_write_ring;
    end else begin
      old_eops = lane_written ? lane_rdata[LANE_W-1:$bits(afa_isched_ring_t)] : '0;
      old_ring = lane_written ? lane_rdata[$bits(afa_isched_ring_t)-1:0] : '0;
    end
  end

  // Put the length of a packet within the lookahead at its packet number
  assign arrive_valid = stage0_valid;
  assign arrive_voq = stage0_voq;
  assign arrive_sop = stage0_sop;
  assign arrive_eop = stage0_eop;
  assign arrive_ahead = stage0_ahead;
  assign arrive_units = stage0_units;
  assign arrive_enqueued = stage0_enqueued;
  assign arrive_eops = old_eops + EOPS_W'(stage0_eop);
  assign arrive_ring = stage0_ahead ? ring_put(
      old_ring, PKT_COUNT_W'(old_eops), stage0_units
  ) : old_ring;

  always_ff @(posedge clk) begin
    if (!rst_n) last_write_valid <= 1'b0;
    else last_write_valid <= arrive_valid;
  end

  always_ff @(posedge clk) begin
    last_write_voq <= arrive_voq;
    last_write_enqueued <= arrive_enqueued;
    last_write_eops <= arrive_eops;
    last_write_ring <= arrive_ring;
  end

endmodule
