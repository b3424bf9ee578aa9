// Packet ingress and segmentation

module afa_pkt_in
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The shared configuration carries fields for every unit, this one reads a few of them
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [CELL_W-1:0] s_axis_tdata,
    input logic [CELL_BYTES-1:0] s_axis_tkeep,
    input logic s_axis_tlast,
    input logic [31:0] s_axis_tuser,
    afa_aged_if.admission aged,
    afa_adm_if.requester adm,
    afa_enq_if.source enq,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam logic [REG_ADDR_W-1:0] TABLE_BASE = 16'h1000;
  localparam int unsigned ENTRY_W = VOQ_W + 1;

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] REG_CLASS_MAP = 16'h000;
  localparam logic [REG_ADDR_W-1:0] REG_RX_PACKETS_LO = 16'h010;
  localparam logic [REG_ADDR_W-1:0] REG_RX_PACKETS_HI = 16'h011;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_UNMAPPED = 16'h012;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_DEPTH = 16'h013;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_RESERVE = 16'h014;
  localparam logic [REG_ADDR_W-1:0] REG_TRUNCATED = 16'h015;
  localparam logic [REG_ADDR_W-1:0] REG_ABORTED = 16'h016;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_AGED = 16'h017;
  localparam logic [REG_ADDR_W-1:0] REG_RX_BYTES_LO = 16'h018;
  localparam logic [REG_ADDR_W-1:0] REG_RX_BYTES_HI = 16'h019;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_CLASS = 16'h01A;

  localparam logic [8*CLASS_W-1:0] CLASS_MAP_IDENTITY = 24'hFAC688;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic                  abort_packet;
    logic                  mcast;
    logic [MC_GROUP_W-1:0] mc_group;
    logic [CLASS_W-1:0]    tclass;
    logic [ADAPTER_W-1:0]  dest;
    logic [PORT_W-1:0]     port;
  } beat_info_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved sideband bit is ignored
  afa_s_tuser_t                  user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          ready;
  logic                          accept;
  logic                          in_packet;
  logic         [ SYSPORT_W-1:0] sysport;
  logic                          lookup_valid;

  logic         [ 8*CLASS_W-1:0] class_map;

  // Hold each beat four cycles, until its admission answer arrives
  logic                          valid_1;
  logic                          valid_2;
  logic                          valid_3;
  logic                          valid_4;
  beat_info_t                    info_1;
  logic                          in_range_1;
  logic                          aged_1;
  logic                          class_refused_1;
  logic         [    CELL_W-1:0] data_1;
  logic         [CELL_BYTES-1:0] keep_1;
  beat_info_t                    info_2;
  logic         [    CELL_W-1:0] data_2;
  logic         [     LEN_W-1:0] bytes_2;
  logic                          mapped_2;
  logic         [     VOQ_W-1:0] voq_2;
  logic                          aged_2;
  logic                          class_refused_2;
  beat_info_t                    info_3;
  logic         [    CELL_W-1:0] data_3;
  logic         [     LEN_W-1:0] bytes_3;
  logic                          mapped_3;
  logic         [     VOQ_W-1:0] voq_3;
  logic                          aged_3;
  logic                          class_refused_3;
  beat_info_t                    info_4;
  logic         [    CELL_W-1:0] data_4;
  logic         [     LEN_W-1:0] bytes_4;
  logic                          mapped_4;
  logic         [     VOQ_W-1:0] voq_4;
  logic                          aged_4;
  logic                          class_refused_4;

  logic                          entry_valid;
  logic         [     VOQ_W-1:0] entry_base;
  logic         [   CLASS_W-1:0] mapped_class_1;
  logic         [     LEN_W-1:0] bytes_1;

  assign user = afa_s_tuser_t'(s_axis_tuser);

  // Accept beats only out of reset and while running, and finish a packet that has started when
  // running falls. The buffer is ready in normal operation, and a buffer that is not (its free
  // lists still being built) also stops the beats.
  logic packet_open;

  assign packet_open = accept ? !s_axis_tlast : in_packet;

  always_ff @(posedge clk) begin
    if (!rst_n) ready <= 1'b0;
    else ready <= (cfg.running || packet_open) && enq.ready;
  end

  assign s_axis_tready = ready && rst_n;
  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) in_packet <= 1'b0;
    else if (accept) in_packet <= !s_axis_tlast;
  end

  // Look up the system port at the first beat
  assign sysport = {user.adapter, user.port};
  assign lookup_valid = accept && !in_packet && !user.mcast;

  logic                  table_req;
  logic                  table_ack;
  logic [   ENTRY_W-1:0] table_rdata;
  logic                  local_req;
  logic                  local_ack;
  logic [REG_DATA_W-1:0] local_rdata;
  logic                  unknown_req;

  afa_pkt_in_sysport #(
      .SZ(SZ)
  ) u_sysport (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_index(sysport),
      .entry_valid (entry_valid),
      .entry_base  (entry_base),
      .reg_req     (table_req),
      .reg_write   (regs.write),
      .reg_index   (SYSPORT_W'(regs.addr - TABLE_BASE)),
      .reg_wdata   (regs.wdata[ENTRY_W-1:0]),
      .reg_ack     (table_ack),
      .reg_rdata   (table_rdata)
  );


  // Register the beat, zeroing the bytes that tkeep leaves out
  always_ff @(posedge clk) begin
    if (!rst_n) valid_1 <= 1'b0;
    else valid_1 <= accept;
  end

  always_ff @(posedge clk) begin
    info_1.first        <= !in_packet;
    info_1.last         <= s_axis_tlast;
    info_1.abort_packet <= user.abort_packet;
    info_1.mcast        <= user.mcast;
    info_1.mc_group     <= user.mcast ? user.mc_group : '0;
    info_1.tclass       <= user.tclass;
    info_1.dest         <= user.mcast ? '0 : user.adapter;
    info_1.port         <= user.port;
    in_range_1          <= (32'(sysport) < SZ.sysports);
    aged_1              <= !user.mcast && aged.dest[user.adapter];
    class_refused_1     <= {1'b0, user.tclass} >= cfg.class_count;
    keep_1              <= s_axis_tkeep;
    for (int byte_index = 0; byte_index < CELL_BYTES; byte_index++) begin
      data_1[8*byte_index+:8] <= s_axis_tkeep[byte_index] ? s_axis_tdata[8*byte_index+:8] : 8'h00;
    end
  end

  // Count the bytes, map the class and form the VOQ
  always_comb begin
    bytes_1 = '0;
    for (int byte_index = 0; byte_index < CELL_BYTES; byte_index++) begin
      bytes_1 += LEN_W'(keep_1[byte_index]);
    end
  end

  assign mapped_class_1 = class_map[CLASS_W*info_1.tclass+:CLASS_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    info_2 <= info_1;
    info_2.tclass <= mapped_class_1;
    data_2 <= data_1;
    bytes_2 <= bytes_1;
    mapped_2 <= info_1.mcast || (in_range_1 && entry_valid);
    aged_2 <= aged_1;
    class_refused_2 <= class_refused_1;
    voq_2 <= info_1.mcast ? VOQ_W'(mapped_class_1) : entry_base + VOQ_W'(mapped_class_1);

    info_3 <= info_2;
    data_3 <= data_2;
    bytes_3 <= bytes_2;
    mapped_3 <= mapped_2;
    voq_3 <= voq_2;
    aged_3 <= aged_2;
    class_refused_3 <= class_refused_2;

    info_4 <= info_3;
    data_4 <= data_3;
    bytes_4 <= bytes_3;
    mapped_4 <= mapped_3;
    voq_4 <= voq_3;
    aged_4 <= aged_3;
    class_refused_4 <= class_refused_3;
  end

  // Ask for admission, the answer meets the beat in stage 4
  if (ADM_LATENCY != 2) begin : g_latency_check
    $error("afa_pkt_in holds beats for an admission latency of 2 cycles");
  end

  // Refuse a class at or above the class count and an aged-out destination without a query
  logic admissible_2;
  logic admissible_4;

  assign admissible_2 = mapped_2 && !class_refused_2 && !aged_2;
  assign admissible_4 = mapped_4 && !class_refused_4 && !aged_4;

  assign adm.query_valid = valid_2 && info_2.first && admissible_2;
  assign adm.query_mcast = info_2.mcast;
  assign adm.query_voq = voq_2;

  // Segment and pack
  logic                        cell_valid;
  logic           [CELL_W-1:0] cell_data;
  afa_cell_meta_t              cell_meta;
  logic                        drop_refused;
  logic                        drop_unmapped;
  logic                        drop_aged;
  logic                        drop_class;
  logic                        drop_depth;
  logic                        drop_reserve;
  logic                        truncated;
  logic                        aborted;
  logic                        cell_started;
  logic                        free_short;

  afa_pkt_in_segment u_segment (
      .clk             (clk),
      .rst_n           (rst_n),
      .pack_hold_cycles(cfg.pack_hold_cycles),
      .beat_valid      (valid_4),
      .beat_first      (info_4.first),
      .beat_last       (info_4.last),
      .beat_abort      (info_4.abort_packet),
      .beat_data       (data_4),
      .beat_bytes      (bytes_4),
      .beat_mapped     (admissible_4),
      .beat_mcast      (info_4.mcast),
      .beat_voq        (voq_4),
      .beat_dest       (info_4.dest),
      .beat_mc_group   (info_4.mc_group),
      .beat_port       (info_4.port),
      .beat_tclass     (info_4.tclass),
      .over_limit      (adm.answer_valid && adm.answer_over_limit),
      .free_low        (free_short),
      .cell_valid      (cell_valid),
      .cell_data       (cell_data),
      .cell_meta       (cell_meta),
      .cell_started    (cell_started),
      .drop_unmapped   (drop_refused),
      .drop_depth      (drop_depth),
      .drop_reserve    (drop_reserve),
      .truncated       (truncated),
      .aborted         (aborted)
  );

  // Count a refused packet once, by class first, then mapping, then age
  assign drop_class = drop_refused && class_refused_4;
  assign drop_unmapped = drop_refused && !class_refused_4 && !mapped_4;
  assign drop_aged = drop_refused && !class_refused_4 && mapped_4;

  // Add the payload CRC and hand the cell to the buffer
  afa_pkt_in_crc u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .cell_valid(cell_valid),
      .cell_data (cell_data),
      .cell_meta (cell_meta),
      .out_valid (enq.valid),
      .out_data  (enq.data),
      .out_meta  (enq.meta)
  );

  // Count the cells of earlier packets that the free levels of the buffer leave out, from their
  // start in segmentation until the buffer counts them
  localparam int unsigned ON_WAY_W = 4;

  if (ADM_COUNT_LAG < 3) begin : g_count_lag_check
    $error("afa_pkt_in delays enqueues by at least two cycles for the free levels");
  end

  logic [ADM_COUNT_LAG-2:0] placed;
  logic [     ON_WAY_W-1:0] on_way;
  logic                     short_now;
  logic                     short_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      placed <= '0;
      on_way <= '0;
    end else begin
      placed <= {placed[ADM_COUNT_LAG-3:0], enq.valid && enq.ready};
      on_way <= on_way + ON_WAY_W'(cell_started) - ON_WAY_W'(placed[ADM_COUNT_LAG-2]);
    end
  end

  // Refuse below RESERVE with every earlier cell taken, the cell started this cycle included.
  // Both outcomes are compared ahead of cell_started to keep it off the long path.
  assign short_now   = adm.free_low || (IBUF_W'(on_way) > adm.free_spare);
  assign short_after = adm.free_low || (IBUF_W'(on_way) >= adm.free_spare);

  always_ff @(posedge clk) begin
    if (!rst_n) free_short <= 1'b1;
    else free_short <= cell_started ? short_after : short_now;
  end

  // Count packets, bytes, drops and cuts
  logic [2*REG_DATA_W-1:0] rx_packets;
  logic [2*REG_DATA_W-1:0] rx_bytes;
  logic [  REG_DATA_W-1:0] rx_packets_hi_latch;
  logic [  REG_DATA_W-1:0] rx_bytes_hi_latch;
  logic [  REG_DATA_W-1:0] unmapped_count;
  logic [  REG_DATA_W-1:0] depth_count;
  logic [  REG_DATA_W-1:0] reserve_count;
  logic [  REG_DATA_W-1:0] truncated_count;
  logic [  REG_DATA_W-1:0] aborted_count;
  logic [  REG_DATA_W-1:0] aged_drop_count;
  logic [  REG_DATA_W-1:0] class_drop_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_packets       <= '0;
      rx_bytes         <= '0;
      unmapped_count   <= '0;
      depth_count      <= '0;
      reserve_count    <= '0;
      truncated_count  <= '0;
      aborted_count    <= '0;
      aged_drop_count  <= '0;
      class_drop_count <= '0;
      events           <= '0;
    end else begin
      if (valid_4 && info_4.first) rx_packets <= rx_packets + 1'b1;
      if (valid_4) rx_bytes <= rx_bytes + (2 * REG_DATA_W)'(bytes_4);
      if (drop_unmapped) unmapped_count <= unmapped_count + 1'b1;
      if (drop_depth) depth_count <= depth_count + 1'b1;
      if (drop_reserve) reserve_count <= reserve_count + 1'b1;
      if (truncated) truncated_count <= truncated_count + 1'b1;
      if (aborted) aborted_count <= aborted_count + 1'b1;
      if (drop_aged) aged_drop_count <= aged_drop_count + 1'b1;
      if (drop_class) class_drop_count <= class_drop_count + 1'b1;
      events <= {aborted, truncated, drop_depth || drop_reserve, drop_refused};
    end
  end

  // Serve the register window
  assign table_req = regs.req && (regs.addr >= TABLE_BASE) &&
      (32'(regs.addr - TABLE_BASE) < SZ.sysports);
  assign local_req = regs.req && !local_ack && !table_ack && (regs.addr < TABLE_BASE);
  assign unknown_req = regs.req && !local_ack && !table_ack && !table_req &&
      (regs.addr >= TABLE_BASE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_ack           <= 1'b0;
      local_rdata         <= '0;
      class_map           <= CLASS_MAP_IDENTITY;
      rx_packets_hi_latch <= '0;
      rx_bytes_hi_latch   <= '0;
    end else begin
      local_ack   <= local_req || unknown_req;
      local_rdata <= '0;
      if (local_req) begin
        case (regs.addr)
          REG_CLASS_MAP: begin
            local_rdata <= REG_DATA_W'(class_map);
            if (regs.write) class_map <= regs.wdata[8*CLASS_W-1:0];
          end
          REG_RX_PACKETS_LO: begin
            local_rdata <= rx_packets[REG_DATA_W-1:0];
            if (!regs.write) rx_packets_hi_latch <= rx_packets[2*REG_DATA_W-1:REG_DATA_W];
          end
          REG_RX_PACKETS_HI: local_rdata <= rx_packets_hi_latch;
          REG_DROP_UNMAPPED: local_rdata <= unmapped_count;
          REG_DROP_DEPTH: local_rdata <= depth_count;
          REG_DROP_RESERVE: local_rdata <= reserve_count;
          REG_TRUNCATED: local_rdata <= truncated_count;
          REG_ABORTED: local_rdata <= aborted_count;
          REG_DROP_AGED: local_rdata <= aged_drop_count;
          REG_DROP_CLASS: local_rdata <= class_drop_count;
          REG_RX_BYTES_LO: begin
            local_rdata <= rx_bytes[REG_DATA_W-1:0];
            if (!regs.write) rx_bytes_hi_latch <= rx_bytes[2*REG_DATA_W-1:REG_DATA_W];
          end
          REG_RX_BYTES_HI: local_rdata <= rx_bytes_hi_latch;
          default: ;
        endcase
      end
    end
  end

  // Registers of this window are at most 24 bits wide
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wdata;
  assign unused_wdata = ^regs.wdata[REG_DATA_W-1:8*CLASS_W];
  /* verilator lint_on UNUSEDSIGNAL */

  assign regs.ack = local_ack || table_ack;
  assign regs.rdata = table_ack ? REG_DATA_W'(table_rdata) : local_rdata;

endmodule
