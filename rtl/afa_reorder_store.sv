// Reorder descriptor store

module afa_reorder_store
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Lookup of four consecutive sequence numbers, two cycles ahead of the decision
    input logic                 read_valid,
    input logic [CONTEXT_W-1:0] read_context,
    input logic [    SEQ_W-1:0] read_pos,

    // Arrival that carries a scan at read_pos, looked up in its own bank
    input logic             read_carry,
    input logic [SEQ_W-1:0] read_arrival,

    // Key compare, the tag is only known once the context is read
    input logic [TAG_W-1:0] lookup_tag,

    // Gap timer of the held cells, tested a cycle ahead
    input logic [TIME_W-1:0] now_next,
    input logic [      15:0] gap_timeout_next,

    // Results and changes in the decision cycle
    input  logic      [       TAG_W-1:0] decide_tag,
    output afa_hit_t  [LOOKUP_WIDTH-1:0] hit,
    output logic      [LOOKUP_WIDTH-1:0] hit_old,
    input  logic      [LOOKUP_WIDTH-1:0] remove,
    input  logic                         insert,
    input  afa_held_t                    insert_entry,

    output logic [SLOT_W:0] stash_used
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned HALVES = 2;
  localparam int unsigned WAYS = SZ.reorder_ways;
  localparam int unsigned ROWS = SZ.reorder_sets / (BANKS * HALVES);
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned STASH = SZ.stash_entries;
  localparam int unsigned ENTRY_W = $bits(afa_held_t);

  typedef afa_held_t [WAYS-1:0] row_t;

  // Row index of each half
  function automatic logic [ROW_W-1:0] row_hash(input logic half, input logic [CONTEXT_W-1:0] ctx,
                                                input logic [SEQ_HI_W-1:0] seq_hi);
    logic [ROW_W-1:0] index;
    index = '0;
    for (int j = 0; j < ROW_W; j++) index[j] = half ? seq_hi[ROW_W-1-j] : seq_hi[j];
    for (int k = ROW_W; k < SEQ_HI_W; k++) begin
      index[(k+(half?2 : 0))%ROW_W] ^= seq_hi[k];
    end
    for (int k = 0; k < CONTEXT_W; k++) begin
      index[(half?(3*k+1) : k)%ROW_W] ^= ctx[k];
    end
    return index;
  endfunction

  // Sequence number each bank holds in a lookup
  function automatic logic [SEQ_W-1:0] bank_seq(input logic [SEQ_W-1:0] pos,
                                                input logic [1:0] bank);
    logic [1:0] step;
    step = bank - pos[1:0];
    return pos + SEQ_W'(step);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Compare only the key fields of a held entry
  function automatic logic key_match(input afa_held_t entry, input logic [CONTEXT_W-1:0] context_id,
                                     input logic [SEQ_HI_W-1:0] seq_hi,
                                     input logic [TAG_W-1:0] tag);
    return entry.valid && (entry.context_id == context_id) && (entry.seq_hi == seq_hi)
        && (entry.tag == tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Initial clearing sweep
  logic [ROW_W:0] sweep_row;
  logic sweep_active;

  assign sweep_active = !sweep_row[ROW_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_row <= '0;
      init_done <= 1'b0;
    end else begin
      if (sweep_active) sweep_row <= sweep_row + 1'b1;
      init_done <= !sweep_active;
    end
  end

  // Read addresses
  logic [BANKS-1:0][HALVES-1:0][ROW_W-1:0] read_row;
  logic [BANKS-1:0][SEQ_W-1:0] read_seq;
  logic [1:0] read_first;

  assign read_first = read_carry ? read_arrival[1:0] : read_pos[1:0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      read_seq[b] = bank_seq(read_pos, 2'(b));
      if (read_carry && (read_arrival[1:0] == 2'(b))) read_seq[b] = read_arrival;
      for (int h = 0; h < HALVES; h++) begin
        read_row[b][h] = row_hash(h[0], read_context, read_seq[b][SEQ_W-1:2]);
      end
    end
  end

  // Compare stage registers
  logic s1_valid;
  logic [CONTEXT_W-1:0] s1_context;
  logic [1:0] s1_pos;
  logic [1:0] s1_first;
  logic s1_carry;
  logic [BANKS-1:0][HALVES-1:0][ROW_W-1:0] s1_row;
  logic [BANKS-1:0][SEQ_W-1:0] s1_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    s1_context <= read_context;
    s1_pos <= read_pos[1:0];
    s1_first <= read_first;
    s1_carry <= read_carry;
    s1_row <= read_row;
    s1_seq <= read_seq;
  end

  // Row RAMs and write registers. A read of the row being written returns the new row, because the
  // carried scans of one context read the rows its previous decision is writing.
  logic [BANKS-1:0][HALVES-1:0][ENTRY_W*WAYS-1:0] ram_rdata;
  logic [BANKS-1:0][HALVES-1:0] wr_valid;
  logic [BANKS-1:0][HALVES-1:0][ROW_W-1:0] wr_row;
  row_t [BANKS-1:0][HALVES-1:0] wr_data;
  logic [BANKS-1:0][HALVES-1:0] next_wr_valid;
  row_t [BANKS-1:0][HALVES-1:0] next_wr_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      afa_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(ENTRY_W * WAYS),
          .COLLISION("WRITE_FIRST")
      ) u_rows (
          .clk  (clk),
          .read (read_valid),
          .raddr(read_row[b][h]),
          .rdata(ram_rdata[b][h]),
          .write(sweep_active || wr_valid[b][h]),
          .waddr(sweep_active ? sweep_row[ROW_W-1:0] : wr_row[b][h]),
          .wdata(sweep_active ? '0 : wr_data[b][h])
      );
    end
  end

  // Merge the write of the decision the RAM read missed
  row_t [BANKS-1:0][HALVES-1:0] row_now;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        row_now[b][h] = row_t'(ram_rdata[b][h]);
        if (wr_valid[b][h] && (wr_row[b][h] == s1_row[b][h])) row_now[b][h] = wr_data[b][h];
      end
    end
  end

  // Stash
  afa_held_t [STASH-1:0] stash;
  logic [STASH-1:0][1:0] stash_bank;

  // Test the stamp of every entry against the gap timeout of the decision cycle, beside the keys
  logic [STASH-1:0] stash_old;
  logic [BANKS-1:0][HALVES-1:0][WAYS-1:0] row_old;

  always_comb begin
    for (int s = 0; s < STASH; s++) begin
      stash_old[s] = elapsed(stash[s].stamp, now_next, TIME_W'(gap_timeout_next));
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        for (int w = 0; w < WAYS; w++) begin
          row_old[b][h][w] = elapsed(row_now[b][h][w].stamp, now_next, TIME_W'(gap_timeout_next));
        end
      end
    end
  end

  // Compare keys per bank
  afa_hit_t [BANKS-1:0] bank_hit;
  logic [BANKS-1:0] bank_old;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_hit[b] = '0;
      bank_old[b] = 1'b0;
      for (int s = STASH - 1; s >= 0; s--) begin
        if (key_match(
                stash[s], s1_context, s1_seq[b][SEQ_W-1:2], lookup_tag
            ) && (stash_bank[s] == 2'(b))) begin
          bank_hit[b].found = 1'b1;
          bank_hit[b].in_stash = 1'b1;
          bank_hit[b].stash_slot = SLOT_W'(s);
          bank_hit[b].entry = stash[s];
          bank_old[b] = stash_old[s];
        end
      end
      for (int h = HALVES - 1; h >= 0; h--) begin
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (key_match(row_now[b][h][w], s1_context, s1_seq[b][SEQ_W-1:2], lookup_tag)) begin
            bank_hit[b].found = 1'b1;
            bank_hit[b].in_stash = 1'b0;
            bank_hit[b].half = h[0];
            bank_hit[b].way = WAY_W'(w);
            bank_hit[b].entry = row_now[b][h][w];
            bank_old[b] = row_old[b][h][w];
          end
        end
      end
    end
  end

  // Decision stage registers
  logic s2_valid;
  logic [CONTEXT_W-1:0] s2_context;
  logic [1:0] s2_pos;
  logic [1:0] s2_first;
  logic s2_carry;
  logic [TAG_W-1:0] s2_tag;
  logic [BANKS-1:0][HALVES-1:0][ROW_W-1:0] s2_row;
  logic [BANKS-1:0][SEQ_W-1:0] s2_seq;
  row_t [BANKS-1:0][HALVES-1:0] s2_rows;
  afa_hit_t [BANKS-1:0] s2_hit;
  logic [BANKS-1:0] s2_old;
  logic [BANKS-1:0] s2_same_key;

  // Keys equal to the descriptor the decision stage may insert, compared a cycle early
  logic [BANKS-1:0] same_key;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      same_key[b] = s2_valid && (2'(b) == s2_first) && (s2_context == s1_context)
          && (s2_seq[b][SEQ_W-1:2] == s1_seq[b][SEQ_W-1:2]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_context <= s1_context;
    s2_pos <= s1_pos;
    s2_first <= s1_first;
    s2_carry <= s1_carry;
    s2_tag <= lookup_tag;
    s2_row <= s1_row;
    s2_seq <= s1_seq;
    s2_rows <= row_now;
    s2_hit <= bank_hit;
    s2_old <= bank_old;
    s2_same_key <= same_key;
  end

  // Rows as left by the decision one cycle earlier
  row_t [BANKS-1:0][HALVES-1:0] base_row;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        base_row[b][h] = s2_rows[b][h];
        if (wr_valid[b][h] && (wr_row[b][h] == s2_row[b][h])) base_row[b][h] = wr_data[b][h];
      end
    end
  end

  // Last insert, for a lookup that compared keys before it was made
  logic last_insert_valid;
  afa_hit_t last_insert_hit;
  logic last_insert_old;

  // Correct the hits for the decision one cycle earlier
  afa_hit_t [BANKS-1:0] bank_hit_now;
  logic [BANKS-1:0] bank_old_now;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_hit_now[b] = s2_hit[b];
      bank_old_now[b] = s2_old[b];
      if (s2_hit[b].in_stash) begin
        bank_hit_now[b].found = s2_hit[b].found && stash[s2_hit[b].stash_slot].valid;
      end else begin
        bank_hit_now[b].found = s2_hit[b].found && base_row[b][s2_hit[b].half][s2_hit[b].way].valid;
      end
      if (s2_tag != decide_tag) bank_hit_now[b].found = 1'b0;
      if (last_insert_valid && s2_same_key[b] && (last_insert_hit.entry.tag == decide_tag)) begin
        bank_hit_now[b] = last_insert_hit;
        bank_old_now[b] = last_insert_old;
      end
    end
  end

  // Order hits by lane. Lane 0 is the arrival or the first position, and with a carried scan
  // lane i from 1 holds position read_pos + i - 1.
  logic [LOOKUP_WIDTH-1:0][1:0] lane_bank;
  logic [LOOKUP_WIDTH-1:0] remove_bank;

  always_comb begin
    lane_bank[0] = s2_first;
    for (int i = 1; i < LOOKUP_WIDTH; i++) lane_bank[i] = s2_pos + 2'(i) - 2'(s2_carry);
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      hit[i] = bank_hit_now[lane_bank[i]];
      hit_old[i] = bank_old_now[lane_bank[i]];
    end
  end

  always_comb begin
    remove_bank = '0;
    for (int i = 0; i < LOOKUP_WIDTH; i++) begin
      if (remove[i]) remove_bank[lane_bank[i]] = 1'b1;
    end
  end

  // Placement of an insert at position 0, the emptier of the two rows
  logic [1:0] insert_bank;
  logic [HALVES-1:0][WAY_W:0] occupancy;
  logic [HALVES-1:0] row_has_room;
  logic [HALVES-1:0][WAY_W-1:0] free_way;
  logic insert_half;
  logic stash_has_room;
  logic [SLOT_W-1:0] free_slot;

  assign insert_bank = s2_first;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      occupancy[h] = '0;
      free_way[h]  = '0;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (base_row[insert_bank][h][w].valid) occupancy[h] = occupancy[h] + 1'b1;
        else free_way[h] = WAY_W'(w);
      end
      row_has_room[h] = (occupancy[h] != (WAY_W + 1)'(WAYS));
    end
    insert_half = (occupancy[1] < occupancy[0]);

    stash_has_room = 1'b0;
    free_slot = '0;
    for (int s = STASH - 1; s >= 0; s--) begin
      if (!stash[s].valid) begin
        stash_has_room = 1'b1;
        free_slot = SLOT_W'(s);
      end
    end
  end

  logic insert_room;
  logic insert_to_stash;

  assign insert_room = (|row_has_room) || stash_has_room;
  assign insert_to_stash = insert && !row_has_room[insert_half] && insert_room;

  // New row contents
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        next_wr_data[b][h]  = base_row[b][h];
        next_wr_valid[b][h] = 1'b0;
        if (remove_bank[b] && !bank_hit_now[b].in_stash && (bank_hit_now[b].half == h[0])) begin
          next_wr_data[b][h][bank_hit_now[b].way].valid = 1'b0;
          next_wr_valid[b][h] = 1'b1;
        end
        if (insert && (insert_bank == 2'(b)) && (insert_half == h[0]) && row_has_room[h]) begin
          next_wr_data[b][h][free_way[h]] = insert_entry;
          next_wr_valid[b][h] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= '0;
      last_insert_valid <= 1'b0;
    end else begin
      wr_valid <= s2_valid ? next_wr_valid : '0;
      last_insert_valid <= s2_valid && insert && insert_room;
    end
  end

  always_ff @(posedge clk) begin
    wr_row <= s2_row;
    wr_data <= next_wr_data;
    last_insert_hit.found <= 1'b1;
    last_insert_hit.in_stash <= insert_to_stash;
    last_insert_hit.half <= insert_half;
    last_insert_hit.way <= free_way[insert_half];
    last_insert_hit.stash_slot <= free_slot;
    last_insert_hit.entry <= insert_entry;
    last_insert_old <= elapsed(insert_entry.stamp, now_next, TIME_W'(gap_timeout_next));
  end

  // Stash updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STASH; s++) stash[s].valid <= 1'b0;
    end else if (s2_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        if (remove_bank[b] && bank_hit_now[b].in_stash) begin
          stash[bank_hit_now[b].stash_slot].valid <= 1'b0;
        end
      end
      if (insert_to_stash) begin
        stash[free_slot] <= insert_entry;
        stash_bank[free_slot] <= insert_bank;
      end
    end
  end

  always_comb begin
    stash_used = '0;
    for (int s = 0; s < STASH; s++) stash_used = stash_used + (SLOT_W + 1)'(stash[s].valid);
  end

endmodule
