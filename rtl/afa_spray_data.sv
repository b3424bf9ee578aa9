// Spray data lane

module afa_spray_data
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [ADAPTER_W-1:0] adapter_id,
    input  logic                           epoch,
    input  logic                           cell_valid,
    input  logic           [   CELL_W-1:0] cell_data,
    input  afa_cell_meta_t                 cell_meta,
    input  logic           [   LINK_W-1:0] cell_link,
    input  logic           [MAX_LINKS-1:0] link_up,
    output logic           [MAX_LINKS-1:0] data_valid,
    output afa_header_t                    data_header,
    output logic           [   CELL_W-1:0] data_payload,
    output logic           [MAX_LINKS-1:0] data_next,
    output logic                           loop_next,
    output logic                           loop_valid,
    output afa_header_t                    loop_header,
    output logic           [   CELL_W-1:0] loop_payload,
    output logic                           cell_sent,
    output logic                           cell_dropped,
    output logic           [MAX_LINKS-1:0] drop_link
);

  localparam int unsigned ADAPTER_INDEX_W = $clog2(SZ.adapters);
  localparam int unsigned CLASS_INDEX_W = $clog2(SZ.classes);
  localparam int unsigned STREAMS = SZ.adapters * SZ.classes;
  localparam int unsigned STREAM_W = ADAPTER_INDEX_W + CLASS_INDEX_W;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned LINK_IW = $clog2(SZ.links);
  localparam int unsigned TAG_COUNT_W = 5;

  // Stage A: sequence lookup
  logic           [     STREAM_W-1:0] stream_a;
  logic           [CLASS_INDEX_W-1:0] class_a;
  logic           [      INDEX_W-1:0] index_a;
  logic           [      STREAMS-1:0] stream_known;

  // Stage B: header build and hand-off
  logic                               valid_b;
  logic           [       CELL_W-1:0] data_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue number and packet units are not carried in the header
  afa_cell_meta_t                     meta_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [       LINK_W-1:0] link_b;
  logic           [     STREAM_W-1:0] stream_b;
  logic                               known_b;
  logic           [        SEQ_W-1:0] mc_seq_b;
  logic           [        SEQ_W-1:0] ram_seq;
  logic           [        SEQ_W-1:0] unicast_seq;
  logic           [        SEQ_W-1:0] seq_b;
  logic                               last_write_valid;
  logic           [     STREAM_W-1:0] last_write_stream;
  logic           [        SEQ_W-1:0] last_write_seq;
  logic                               seq_write;
  afa_header_t                        header_b;
  logic                               to_loop;
  logic                               to_link;

  assign class_a  = cell_meta.tclass[CLASS_INDEX_W-1:0];
  assign stream_a = {cell_meta.dest[ADAPTER_INDEX_W-1:0], class_a};

  // Number multicast cells per (class, link). Packets of one class leave on several links at once
  // but never interleave on one link, so the tag carries the link to stay unique per class.
  logic [SZ.classes-1:0][SZ.links-1:0][TAG_COUNT_W-1:0] mc_count;
  logic [SZ.classes-1:0][SZ.links-1:0][INDEX_W-1:0] mc_index;
  logic [LINK_IW-1:0] link_a;
  logic mc_link_ok;

  assign link_a = LINK_IW'(cell_link);
  assign mc_link_ok = 32'(cell_link) < SZ.links;
  assign index_a = cell_meta.sop ? '0 : mc_index[class_a][link_a];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mc_count <= '0;
      mc_index <= '0;
    end else if (cell_valid && cell_meta.mcast && mc_link_ok) begin
      if (cell_meta.eop) begin
        mc_count[class_a][link_a] <= mc_count[class_a][link_a] + 1'b1;
        mc_index[class_a][link_a] <= '0;
      end else begin
        mc_index[class_a][link_a] <= index_a + 1'b1;
      end
    end
  end

  // Next sequence number per (destination, class), valid bits reset instead of a RAM sweep
  afa_ram_1r1w #(
      .DEPTH(STREAMS),
      .WIDTH(SEQ_W),
      .COLLISION("DISCARD")
  ) u_seq_ram (
      .clk  (clk),
      .read (cell_valid && !cell_meta.mcast),
      .raddr(stream_a),
      .rdata(ram_seq),
      .write(seq_write),
      .waddr(stream_b),
      .wdata(unicast_seq + 1'b1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= cell_valid;
    end
    data_b   <= cell_data;
    meta_b   <= cell_meta;
    link_b   <= cell_link;
    stream_b <= stream_a;
    known_b  <= stream_known[stream_a];
    mc_seq_b <= {cell_link, mc_count[class_a][link_a], index_a};
  end

  // The RAM returns the old value for a write in the read cycle, so the last write is bypassed
  always_comb begin
    if (last_write_valid && last_write_stream == stream_b) unicast_seq = last_write_seq;
    else if (known_b) unicast_seq = ram_seq;
    else unicast_seq = '0;
  end

  assign seq_write = valid_b && !meta_b.mcast;
  assign seq_b = meta_b.mcast ? mc_seq_b : unicast_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_known      <= '0;
      last_write_valid  <= 1'b0;
      last_write_stream <= '0;
      last_write_seq    <= '0;
    end else if (seq_write) begin
      stream_known[stream_b] <= 1'b1;
      last_write_valid       <= 1'b1;
      last_write_stream      <= stream_b;
      last_write_seq         <= unicast_seq + 1'b1;
    end
  end

  // Build the header, the link fills fc and the header CRC
  always_comb begin
    header_b           = '0;
    header_b.cell_type = meta_b.mcast ? CELL_MCAST : CELL_UNICAST;
    header_b.source    = adapter_id;
    header_b.dest      = meta_b.mcast ? meta_b.mc_group : DEST_W'(meta_b.dest);
    header_b.tclass    = meta_b.tclass;
    header_b.seq       = seq_b;
    header_b.epoch     = epoch;
    header_b.sop       = meta_b.sop;
    header_b.eop       = meta_b.eop;
    header_b.poison    = meta_b.poison;
    header_b.length    = meta_b.length;
    header_b.port      = meta_b.port;
    header_b.offset2   = meta_b.offset2;
    header_b.offset3   = meta_b.offset3;
    header_b.crc32     = meta_b.crc32;
  end

  // Hand the cell to its reserved link, or drop it if the link went down
  assign to_loop = valid_b && (link_b == LOOPBACK_LINK);
  assign to_link = valid_b && !to_loop && (link_b < LINK_W'(SZ.links)) && link_up[link_b];

  always_comb begin
    data_next = '0;
    drop_link = '0;
    if (to_link) data_next[link_b] = 1'b1;
    if (valid_b && !to_loop && !to_link && (link_b < LINK_W'(MAX_LINKS))) drop_link[link_b] = 1'b1;
  end

  assign loop_next = to_loop;
  assign loop_valid = to_loop;
  assign loop_header = header_b;
  assign loop_payload = data_b;
  assign cell_sent = to_loop || to_link;
  assign cell_dropped = valid_b && !to_loop && !to_link;

  always_ff @(posedge clk) begin
    if (!rst_n) data_valid <= '0;
    else data_valid <= data_next;
    if (to_link) begin
      data_header  <= header_b;
      data_payload <= data_b;
    end
  end

endmodule
