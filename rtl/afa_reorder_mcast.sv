// Multicast reassembly table

module afa_reorder_mcast
  import afa_pkg::*;
  import afa_reorder_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [TIME_W-1:0] now,
    input logic [      15:0] timeout,

    // Operation in the decision cycle
    input  logic                            op_valid,
    input  afa_op_kind_e                    op_kind,
    input  logic         [  MC_INDEX_W-1:0] op_index,
    input  logic         [      EBUF_W-1:0] op_buffer,
    input  afa_rx_meta_t                    op_meta,
    output afa_release_t [LOOKUP_WIDTH-1:0] release_entry,
    output logic         [LOOKUP_WIDTH-1:0] release_valid,
    output logic                            table_full_drop,

    // Entry past its timeout
    output logic                  expired_valid,
    output logic [MC_INDEX_W-1:0] expired_index
);

  typedef struct packed {
    logic                 valid;
    logic [ADAPTER_W-1:0] source;
    logic [CLASS_W-1:0]   tclass;
    logic [MC_TAG_W-1:0]  packet_tag;
    logic [MC_CELL_W-1:0] next_cell;
    logic [TIME_W-1:0]    stamp;
  } mc_entry_t;

  mc_entry_t [MC_ENTRIES-1:0] table_entry;

  // Abort the packet open in an entry
  function automatic afa_release_t abort_release(input logic [MC_INDEX_W-1:0] index,
                                                 input logic [ADAPTER_W-1:0] source,
                                                 input logic [CLASS_W-1:0] tclass);
    afa_release_t entry;
    entry = '0;
    entry.op = REL_ABORT;
    entry.context_id = CONTEXT_W'(index);
    entry.meta.mcast = 1'b1;
    entry.meta.source = source;
    entry.meta.tclass = tclass;
    return entry;
  endfunction

  // Find the lowest flagged entry
  function automatic logic [MC_INDEX_W-1:0] lowest_entry(input logic [MC_ENTRIES-1:0] flags);
    logic [MC_INDEX_W-1:0] index;
    index = '0;
    for (int e = MC_ENTRIES - 1; e >= 0; e--) begin
      if (flags[e]) index = MC_INDEX_W'(e);
    end
    return index;
  endfunction

  // Match and free entry
  logic [MC_TAG_W-1:0] packet_tag;
  logic [MC_CELL_W-1:0] cell_index;
  logic [MC_ENTRIES-1:0] entry_match;
  logic [MC_ENTRIES-1:0] entry_free;
  logic match;
  logic [MC_INDEX_W-1:0] match_index;
  logic free;
  logic [MC_INDEX_W-1:0] free_index;

  assign packet_tag = op_meta.seq[SEQ_W-1-:MC_TAG_W];
  assign cell_index = op_meta.seq[MC_CELL_W-1:0];

  always_comb begin
    for (int e = 0; e < MC_ENTRIES; e++) begin
      entry_match[e] = table_entry[e].valid && (table_entry[e].source == op_meta.source)
          && (table_entry[e].tclass == op_meta.tclass)
          && (table_entry[e].packet_tag == packet_tag);
      entry_free[e] = !table_entry[e].valid;
    end
  end

  assign match = |entry_match;
  assign match_index = lowest_entry(entry_match);
  assign free = |entry_free;
  assign free_index = lowest_entry(entry_free);

  // Timeout scan over flags a cycle old, the timer operation checks the entry again
  logic [MC_ENTRIES-1:0] entry_expired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_expired <= '0;
    end else begin
      for (int e = 0; e < MC_ENTRIES; e++) begin
        entry_expired[e] <= table_entry[e].valid &&
            elapsed(table_entry[e].stamp, now, TIME_W'(timeout));
      end
    end
  end

  assign expired_valid = |entry_expired;
  assign expired_index = lowest_entry(entry_expired);

  // Decision
  mc_entry_t [MC_ENTRIES-1:0] table_next;
  logic [MC_INDEX_W-1:0] timer_index;
  logic timer_expired;

  assign timer_index = op_index;
  assign timer_expired = table_entry[timer_index].valid && elapsed(
      table_entry[timer_index].stamp, now, TIME_W'(timeout)
  );

  always_comb begin
    table_next = table_entry;
    release_entry = '0;
    release_valid = '0;
    table_full_drop = 1'b0;

    if (op_valid && (op_kind == OP_MCAST)) begin
      release_entry[1].op = REL_DROP;
      release_entry[1].has_buffer = 1'b1;
      release_entry[1].buffer = op_buffer;
      release_entry[1].meta = op_meta;
      release_valid[1] = 1'b1;

      if (op_meta.sop) begin
        // A new start ends an earlier packet with the same tag
        if (match) begin
          release_entry[0] = abort_release(match_index, op_meta.source, op_meta.tclass);
          release_valid[0] = 1'b1;
        end
        if (match || free) begin
          release_entry[1].op = REL_DELIVER;
          release_entry[1].context_id = CONTEXT_W'(match ? match_index : free_index);
          table_next[match?match_index : free_index] = '{
              valid: !op_meta.eop,
              source: op_meta.source,
              tclass: op_meta.tclass,
              packet_tag: packet_tag,
              next_cell: cell_index + 1'b1,
              stamp: now
          };
        end else begin
          table_full_drop = 1'b1;
        end
      end else if (match && (table_entry[match_index].next_cell == cell_index)) begin
        release_entry[1].op = REL_DELIVER;
        release_entry[1].context_id = CONTEXT_W'(match_index);
        table_next[match_index].next_cell = cell_index + 1'b1;
        table_next[match_index].stamp = now;
        if (op_meta.eop) table_next[match_index].valid = 1'b0;
      end else if (match) begin
        // Missing cell index, the packet is discarded
        release_entry[0] = abort_release(match_index, op_meta.source, op_meta.tclass);
        release_valid[0] = 1'b1;
        table_next[match_index].valid = 1'b0;
      end
    end

    if (op_valid && (op_kind == OP_MC_TIMER) && timer_expired) begin
      release_entry[0] = abort_release(timer_index, table_entry[timer_index].source,
                                       table_entry[timer_index].tclass);
      release_valid[0] = 1'b1;
      table_next[timer_index].valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < MC_ENTRIES; e++) table_entry[e].valid <= 1'b0;
    end else begin
      table_entry <= table_next;
    end
  end

endmodule
