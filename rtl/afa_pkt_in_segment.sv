// Ingress segmentation and packing

module afa_pkt_in_segment
  import afa_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic           [           3:0] pack_hold_cycles,
    input  logic                            beat_valid,
    input  logic                            beat_first,
    input  logic                            beat_last,
    input  logic                            beat_abort,
    input  logic           [    CELL_W-1:0] beat_data,
    input  logic           [     LEN_W-1:0] beat_bytes,
    input  logic                            beat_mapped,
    input  logic                            beat_mcast,
    input  logic           [     VOQ_W-1:0] beat_voq,
    input  logic           [ ADAPTER_W-1:0] beat_dest,
    input  logic           [MC_GROUP_W-1:0] beat_mc_group,
    input  logic           [    PORT_W-1:0] beat_port,
    input  logic           [   CLASS_W-1:0] beat_tclass,
    input  logic                            over_limit,
    input  logic                            free_low,
    output logic                            cell_valid,
    output logic           [    CELL_W-1:0] cell_data,
    output afa_cell_meta_t                  cell_meta,
    output logic                            cell_started,
    output logic                            drop_unmapped,
    output logic                            drop_depth,
    output logic                            drop_reserve,
    output logic                            truncated,
    output logic                            aborted
);

  localparam int unsigned CELL_INDEX_W = $clog2(MAX_PKT_CELLS + 1);
  localparam int unsigned PACK_DATA_W = PACK_MAX_BYTES * 8;
  localparam int unsigned PACK_LIMIT = 3;

  typedef enum logic [1:0] {
    HOLD_EMPTY,
    HOLD_OPEN,
    HOLD_READY
  } hold_state_e;

  // Packet state, kept from the first beat
  logic                              packet_drop;
  logic                              packet_cut;
  logic           [CELL_INDEX_W-1:0] packet_cells;
  logic           [ PKT_UNITS_W-1:0] packet_units;
  logic                              packet_mcast;
  logic           [       VOQ_W-1:0] packet_voq;
  logic           [   ADAPTER_W-1:0] packet_dest;
  logic           [  MC_GROUP_W-1:0] packet_mc_group;
  logic           [      PORT_W-1:0] packet_port;
  logic           [     CLASS_W-1:0] packet_tclass;

  // Cell held open for packing, or waiting one cycle for the output
  hold_state_e                       hold_state;
  logic           [      CELL_W-1:0] hold_data;
  afa_cell_meta_t                    hold_meta;
  logic           [             1:0] hold_packets;
  logic           [             3:0] hold_idle;

  // Decide the beat
  logic                              admit_first;
  logic                              drop;
  logic                              keep;
  logic           [CELL_INDEX_W-1:0] cell_index;
  logic                              cut;
  logic           [             2:0] cell_units;
  logic           [ PKT_UNITS_W-1:0] units_total;
  logic                              candidate;
  afa_cell_meta_t                    beat_meta;

  assign admit_first = beat_mapped && !over_limit && !free_low;
  assign drop = beat_first ? !admit_first : packet_drop;
  assign keep = beat_valid && !drop && (beat_first || !packet_cut);
  assign cell_index = beat_first ? '0 : packet_cells;
  assign cut = keep && !beat_last && (cell_index == CELL_INDEX_W'(MAX_PKT_CELLS - 1));
  assign cell_units = 3'((beat_bytes + LEN_W'(UNIT_BYTES - 1)) >> $clog2(UNIT_BYTES));
  assign units_total = (beat_first ? '0 : packet_units) + PKT_UNITS_W'(cell_units);
  assign candidate = keep && beat_first && beat_last && !beat_mcast && !beat_abort &&
      (beat_bytes <= LEN_W'(PACK_MAX_BYTES)) && (pack_hold_cycles != '0);

  always_comb begin
    beat_meta           = '0;
    beat_meta.mcast     = beat_first ? beat_mcast : packet_mcast;
    beat_meta.voq       = beat_first ? beat_voq : packet_voq;
    beat_meta.dest      = beat_first ? beat_dest : packet_dest;
    beat_meta.mc_group  = beat_first ? beat_mc_group : packet_mc_group;
    beat_meta.port      = beat_first ? beat_port : packet_port;
    beat_meta.tclass    = beat_first ? beat_tclass : packet_tclass;
    beat_meta.sop       = beat_first;
    beat_meta.eop       = beat_last || cut;
    beat_meta.poison    = cut || (beat_last && beat_abort);
    beat_meta.length    = beat_bytes;
    beat_meta.pkt_units = (beat_last || cut) ? units_total : '0;
  end

  // Count drops and cut packets
  assign drop_unmapped = beat_valid && beat_first && !beat_mapped;
  assign drop_depth = beat_valid && beat_first && beat_mapped && over_limit;
  assign drop_reserve = beat_valid && beat_first && beat_mapped && !over_limit && free_low;
  assign truncated = cut;
  assign aborted = keep && beat_last && beat_abort;

  // Track the packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_drop  <= 1'b0;
      packet_cut   <= 1'b0;
      packet_cells <= '0;
      packet_units <= '0;
    end else if (beat_valid) begin
      if (beat_first) packet_drop <= !admit_first;
      if (beat_first) packet_cut <= cut;
      else if (cut) packet_cut <= 1'b1;
      if (keep) begin
        packet_cells <= cell_index + 1'b1;
        packet_units <= units_total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_first) begin
      packet_mcast    <= beat_mcast;
      packet_voq      <= beat_voq;
      packet_dest     <= beat_dest;
      packet_mc_group <= beat_mc_group;
      packet_port     <= beat_port;
      packet_tclass   <= beat_tclass;
    end
  end

  // Pack whole small packets to one VOQ
  logic [   LEN_W:0] joined_bytes;
  logic              join_pack;
  logic              hold_expire;
  logic              hold_leave;
  logic              bypass;
  logic [CELL_W-1:0] shifted_data;
  logic [       4:0] idle_next;

  assign joined_bytes = {1'b0, hold_meta.length} + {1'b0, beat_bytes};
  assign join_pack = (hold_state == HOLD_OPEN) && candidate &&
      (hold_meta.voq == beat_voq) && (hold_meta.dest == beat_dest) &&
      (hold_meta.port == beat_port) && (hold_meta.tclass == beat_tclass) &&
      (joined_bytes <= (LEN_W + 1)'(CELL_BYTES));
  assign idle_next = {1'b0, hold_idle} + 5'd1;
  assign hold_expire = (hold_state == HOLD_OPEN) && !beat_valid &&
      (idle_next >= {1'b0, pack_hold_cycles});
  assign hold_leave = (hold_state == HOLD_READY) ||
      ((hold_state == HOLD_OPEN) && ((beat_valid && !join_pack) || hold_expire));
  assign bypass = keep && !candidate && (hold_state == HOLD_EMPTY);
  assign cell_started = keep && !join_pack;
  assign shifted_data = CELL_W'(beat_data[PACK_DATA_W-1:0]) << {hold_meta.length, 3'b000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_state   <= HOLD_EMPTY;
      hold_packets <= '0;
      hold_idle    <= '0;
    end else if (hold_leave || (hold_state == HOLD_EMPTY)) begin
      hold_idle    <= '0;
      hold_packets <= 2'd1;
      if (keep && candidate) hold_state <= HOLD_OPEN;
      else if (keep && !bypass) hold_state <= HOLD_READY;
      else hold_state <= HOLD_EMPTY;
    end else if (join_pack) begin
      hold_idle    <= '0;
      hold_packets <= hold_packets + 1'b1;
      if ((hold_packets == 2'(PACK_LIMIT - 1)) || (joined_bytes == (LEN_W + 1)'(CELL_BYTES))) begin
        hold_state <= HOLD_READY;
      end
    end else if (hold_state == HOLD_OPEN && !beat_valid) begin
      hold_idle <= idle_next[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if ((hold_leave || (hold_state == HOLD_EMPTY)) && keep && !bypass) begin
      hold_data <= beat_data;
      hold_meta <= beat_meta;
    end else if (join_pack) begin
      hold_data <= hold_data | shifted_data;
      hold_meta.length <= joined_bytes[LEN_W-1:0];
      hold_meta.pkt_units <= PKT_UNITS_W'((joined_bytes + (LEN_W + 1)'(UNIT_BYTES - 1)) >> $clog2(
          UNIT_BYTES
      ));
      if (hold_packets == 2'd1) hold_meta.offset2 <= hold_meta.length[OFFSET_W-1:0];
      else hold_meta.offset3 <= hold_meta.length[OFFSET_W-1:0];
    end
  end

  // Send the held cell first, a beat goes straight out only when nothing is held
  always_ff @(posedge clk) begin
    if (!rst_n) cell_valid <= 1'b0;
    else cell_valid <= hold_leave || bypass;
  end

  always_ff @(posedge clk) begin
    if (hold_leave) begin
      cell_data <= hold_data;
      cell_meta <= hold_meta;
    end else begin
      cell_data <= beat_data;
      cell_meta <= beat_meta;
    end
  end

endmodule
