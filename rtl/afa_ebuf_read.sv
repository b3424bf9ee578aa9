// Egress buffer reader and staging fill

module afa_ebuf_read
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned INDEX_W = $clog2(SZ.ebufs / DATA_BANKS)
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             discard_valid,
    input  afa_ebuf_chain_t                                  discard,
    output logic                                             discard_room,
    input  logic                                             pick_fire,
    output logic                                             pop_enable,
    input  logic                                             popped_valid,
    input  afa_ebuf_packet_t                                 popped,
    output logic                                             ptr_read,
    output logic             [ EBUF_W-1:0]                   ptr_raddr,
    input  logic             [ EBUF_W-1:0]                   ptr_next,
    input  logic                                             ptr_corrected,
    input  logic                                             ptr_broken,
    input  logic             [ EBUF_W-1:0]                   ptr_skip,
    input  logic                                             skip_corrected,
    input  logic                                             skip_broken,
    output logic                                             read_request,
    output logic                                             read_second,
    output logic             [        1:0][      BANK_W-1:0] read_bank,
    input  logic                                             read_yield,
    output logic             [        1:0]                   data_read,
    output logic             [        1:0][     INDEX_W-1:0] data_read_index,
    input  logic             [        1:0][      CODE_W-1:0] data_code,
    output logic             [        1:0]                   free_push,
    output logic             [        1:0][      EBUF_W-1:0] free_buffer,
    input  logic                                             adopt,
    input  logic             [ SLOT_W-1:0]                   adopt_slot,
    input  logic                                             copy_valid,
    input  logic                                             copy_queued,
    input  logic             [ EBUF_W-1:0]                   copy_buffer,
    input  logic             [ SLOT_W-1:0]                   copy_slot,
    output logic                                             copy_take,
    output logic                                             copy_checked,
    output logic             [ SLOT_W-1:0]                   checked_slot,
    output logic             [ EBUF_W-1:0]                   walk_head_buffer,
    input  logic                                             walk_early,
    input  logic                                             commit_ready,
    input  logic                                             copies_done,
    input  logic             [ SLOT_W-1:0]                   match_slot,
    output logic                                             marker_taken,
    input  logic                                             catchup_valid,
    input  afa_ebuf_chain_t                                  catchup,
    input  logic             [ SLOT_W-1:0]                   catchup_slot,
    output logic                                             catchup_take,
    output logic                                             catchup_push,
    output logic             [ EBUF_W-1:0]                   catchup_buffer,
    output logic             [ SLOT_W-1:0]                   push_slot,
    output logic                                             catchup_busy,
    output logic                                             catchup_resume,
    output afa_ebuf_chain_t                                  resume,
    output logic             [ SLOT_W-1:0]                   busy_slot,
    input  logic                                             spent_valid,
    input  logic             [ EBUF_W-1:0]                   spent_buffer,
    output logic                                             spent_take,
    output logic             [        1:0]                   row_write,
    output logic             [        1:0][STAGE_ADDR_W-1:0] stage_waddr,
    output logic             [        1:0][      CODE_W-1:0] stage_wdata,
    output logic                                             commit_valid,
    output afa_ebuf_commit_t                                 commit,
    input  logic             [CELLS_W-1:0]                   release_rows,
    input  logic                                             packet_done,
    output logic             [        6:0]                   corrected_words
);

  localparam int unsigned DISCARD_DEPTH = 8;
  localparam int unsigned ADDRESS_DEPTH = 4;
  localparam int unsigned FLIGHT_W = $clog2(PACKETS_IN_FLIGHT + 1);
  localparam int unsigned ROWS_W = STAGE_W + 1;

  // An early entry copies one cell of the open packet into the early rows. A marker commits the
  // early packet in its place among the walked packets, carried by a data entry that commits
  // nothing or as an entry of its own. A paired entry holds two cells of a walked packet.
  typedef struct packed {
    logic [EBUF_W-1:0] buffer;
    logic              pair;
    logic [EBUF_W-1:0] second;
    logic              last;
    logic              data;
    logic              broken;
    logic              early;
    logic              marker;
    logic [SLOT_W-1:0] slot;
    logic              carry;
    logic [SLOT_W-1:0] carry_slot;
  } address_t;

  // Queues between the stages
  logic discard_pop;
  logic discard_any;
  afa_ebuf_chain_t discard_head;
  logic [$clog2(DISCARD_DEPTH+1)-1:0] discard_count;

  logic walk_any;
  afa_ebuf_packet_t walk_head;

  logic flight_push;
  logic flight_pop;
  logic [$clog2(PACKETS_IN_FLIGHT+1)-1:0] flight_count;
  afa_ebuf_packet_t flight_head;

  logic address_push;
  logic address_pop;
  address_t address_in;
  address_t address_head;
  logic [$clog2(ADDRESS_DEPTH+1)-1:0] address_count;

  // Walker
  logic walk_active;
  logic walk_data;
  logic walk_catchup;
  logic walk_pair;
  logic [SLOT_W-1:0] walk_slot;
  logic [CELLS_W-1:0] walk_remaining;
  logic can_emit;
  logic walk_want;
  logic walk_waiting;
  logic suspend;
  logic walk_normal;
  logic walk_pop_chain;
  logic check_commit;
  logic direct_commit;
  logic chain_pop;
  logic [CELLS_W-1:0] chain_cells;
  logic entry_free;
  logic marker_defer;
  logic marker_pending;
  logic [SLOT_W-1:0] marker_slot;
  logic entry_commits;
  logic marker_carry;
  logic marker_alone;
  logic carry_commit;

  // Data read pipeline
  logic read_step;
  logic head_split;
  logic head_half;
  logic [EBUF_W-1:0] read_buffer;
  logic fetch_second;
  logic check_second;
  logic [CODE_W-1:0] check_second_code;
  logic [ECC_WORDS-1:0] second_uncorrectable;
  logic [ECC_WORDS-1:0] second_corrected;
  logic [ECC_WORDS-1:0] check_second_corrected;
  logic fetch_valid;
  logic fetch_last;
  logic fetch_broken;
  logic fetch_early;
  logic fetch_marker;
  logic [SLOT_W-1:0] fetch_slot;
  logic fetch_carry;
  logic [SLOT_W-1:0] fetch_carry_slot;
  logic check_valid;
  logic check_last;
  logic check_broken;
  logic check_early;
  logic check_marker;
  logic [SLOT_W-1:0] check_slot;
  logic check_carry;
  logic [SLOT_W-1:0] check_carry_slot;
  logic check_bad;
  logic [CODE_W-1:0] check_code;
  logic [ECC_WORDS-1:0] word_uncorrectable;
  logic [ECC_WORDS-1:0] word_corrected;
  logic [ECC_WORDS-1:0] check_corrected;
  logic [STAGE_W-1:0] write_row;
  logic [STAGE_W-1:0] second_row;
  logic [CELLS_W-1:0] packet_rows;
  logic packet_bad;
  logic [CELLS_W-1:0] commit_rows;
  logic [EARLY_SLOTS-1:0][CELLS_W-1:0] early_rows;
  logic [EARLY_SLOTS-1:0] early_bad;
  logic stage_write;
  logic [CELLS_W-1:0] ring_rows;

  // Staging reservation
  logic [ROWS_W:0] rows_used;
  logic [FLIGHT_W-1:0] packets;

  /* verilator lint_off UNUSEDSIGNAL */
  // The packet credit bounds this FIFO, and the check only needs the decoder flags
  logic [$clog2(PACKETS_IN_FLIGHT+1)-1:0] walk_count;
  logic flight_any;
  logic address_any;
  logic [CELL_W-1:0] check_data;
  logic [CELL_W-1:0] second_data;
  /* verilator lint_on UNUSEDSIGNAL */

  afa_ebuf_fifo #(
      .DEPTH(DISCARD_DEPTH),
      .WIDTH($bits(afa_ebuf_chain_t))
  ) u_discard (
      .clk  (clk),
      .rst_n(rst_n),
      .push (discard_valid),
      .wdata(discard),
      .pop  (discard_pop),
      .valid(discard_any),
      .rdata(discard_head),
      .count(discard_count)
  );

  // Room for the accepted release and the one behind it
  assign discard_room = discard_count <= ($bits(discard_count))'(DISCARD_DEPTH - 3);

  afa_ebuf_fifo #(
      .DEPTH  (PACKETS_IN_FLIGHT),
      .WIDTH  ($bits(afa_ebuf_packet_t)),
      .THROUGH(1'b1)
  ) u_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .push (popped_valid),
      .wdata(popped),
      .pop  (walk_pop_chain || direct_commit),
      .valid(walk_any),
      .rdata(walk_head),
      .count(walk_count)
  );

  afa_ebuf_fifo #(
      .DEPTH(PACKETS_IN_FLIGHT),
      .WIDTH($bits(afa_ebuf_packet_t))
  ) u_flight (
      .clk  (clk),
      .rst_n(rst_n),
      .push (flight_push),
      .wdata(walk_head),
      .pop  (flight_pop),
      .valid(flight_any),
      .rdata(flight_head),
      .count(flight_count)
  );

  afa_ebuf_fifo #(
      .DEPTH(ADDRESS_DEPTH),
      .WIDTH($bits(address_t))
  ) u_address (
      .clk  (clk),
      .rst_n(rst_n),
      .push (address_push),
      .wdata(address_in),
      .pop  (address_pop),
      .valid(address_any),
      .rdata(address_head),
      .count(address_count)
  );

  // Walk buffer chains, discards first. The next pointer goes from the RAM through its decoder
  // straight to the next read address, which is the longest path of the unit but gives one cell
  // a cycle. The RAM keeps its read data while no read is issued, so a stalled walk resumes.
  // An early packet is already staged and needs no walk, only a marker that commits it.
  assign can_emit = address_count < ($bits(address_count))'(ADDRESS_DEPTH);
  assign walk_head_buffer = walk_head.head;
  assign walk_normal = walk_any && !walk_early;

  // Commit an early packet straight away when no walked packet is ahead of it, and with a marker
  // behind the walked packets otherwise. The direct commit spares the marker its read slot, and
  // so does a marker carried by the next data entry.
  assign direct_commit = walk_any && walk_early && copies_done && flight_count == '0;

  // A picked packet waits for the walker, a normal one for its reads and an early one for its
  // marker
  assign walk_waiting = can_emit && (walk_normal ||
      (walk_any && walk_early && commit_ready && flight_count != '0 && !marker_pending));

  always_comb begin
    suspend = 1'b0;
    discard_pop = 1'b0;
    walk_pop_chain = 1'b0;
    chain_pop = 1'b0;
    flight_push = 1'b0;
    marker_taken = 1'b0;
    walk_want = 1'b1;
    chain_cells = discard_head.cells;
    catchup_take = 1'b0;
    marker_defer = 1'b0;
    address_in = '{
        buffer: ptr_next,
        pair: 1'b0,
        second: ptr_skip,
        last: 1'b0,
        data: walk_data,
        broken: 1'b0,
        early: walk_catchup,
        marker: 1'b0,
        slot: walk_slot,
        carry: 1'b0,
        carry_slot: '0
    };
    ptr_raddr = ptr_next;

    if (walk_active && walk_catchup && copy_queued) begin
      // Hold the catch-up walk for a copy of a packet that is already queued, because its
      // marker waits for that copy. The pointer RAM keeps its output while no read is issued.
      walk_want = 1'b0;
    end else if (walk_active && walk_catchup && walk_waiting && !ptr_broken) begin
      // Hand the rest of a catch-up walk back to its slot, so that a picked packet never waits
      // for the cells of an open one
      suspend   = 1'b1;
      walk_want = 1'b0;
    end else if (walk_active && walk_pair && walk_remaining != CELLS_W'(1) && !skip_broken) begin
      // Take two cells a step, the next pointer and the skip pointer of one buffer name them,
      // and the skip pointer is read next
      address_in.pair   = !ptr_broken;
      address_in.last   = (walk_remaining == CELLS_W'(2)) || ptr_broken;
      address_in.broken = ptr_broken;
      ptr_raddr         = ptr_skip;
    end else if (walk_active) begin
      address_in.last   = (walk_remaining == CELLS_W'(1)) || ptr_broken;
      address_in.broken = ptr_broken;
    end else if (discard_any) begin
      chain_pop = 1'b1;
      discard_pop = can_emit;
      address_in.buffer = discard_head.head;
      address_in.last = discard_head.cells == CELLS_W'(1);
      address_in.data = 1'b0;
      address_in.early = 1'b0;
      ptr_raddr = discard_head.head;
    end else if (walk_any && walk_early && commit_ready && flight_count != '0 && !marker_pending)
    begin
      walk_pop_chain = can_emit;
      flight_push = can_emit;
      marker_taken = can_emit;
      marker_defer = can_emit;
      walk_want = 1'b0;
    end else if (walk_normal) begin
      chain_pop = 1'b1;
      walk_pop_chain = can_emit;
      flight_push = can_emit;
      chain_cells = walk_head.cells;
      address_in.buffer = walk_head.head;
      address_in.last = walk_head.cells == CELLS_W'(1);
      address_in.data = 1'b1;
      address_in.early = 1'b0;
      ptr_raddr = walk_head.head;
    end else if (catchup_valid && !copy_queued) begin
      chain_pop = 1'b1;
      catchup_take = can_emit;
      chain_cells = catchup.cells;
      address_in.buffer = catchup.head;
      address_in.last = catchup.cells == CELLS_W'(1);
      address_in.data = 1'b1;
      address_in.early = 1'b1;
      address_in.slot = catchup_slot;
      ptr_raddr = catchup.head;
    end else begin
      walk_want = 1'b0;
    end

    if (direct_commit) marker_taken = 1'b1;

    // Early copies take the slots the walker leaves
    copy_take = copy_valid && can_emit && !walk_want;
    address_push = can_emit && (walk_want || copy_valid);
    ptr_read = can_emit && walk_want && !address_in.last && !address_in.marker;
    if (copy_take) begin
      address_in = '{
          buffer: copy_buffer,
          pair: 1'b0,
          second: '0,
          last: 1'b0,
          data: 1'b1,
          broken: 1'b0,
          early: 1'b1,
          marker: 1'b0,
          slot: copy_slot,
          carry: 1'b0,
          carry_slot: '0
      };
    end

    // Place a deferred marker on the next data entry that commits nothing. Before any other
    // entry, or when nothing else goes, the marker goes alone and the other entry waits.
    entry_commits = address_in.marker || (address_in.last && !address_in.early);
    marker_carry  = marker_pending && address_push && address_in.data && !entry_commits;
    marker_alone  = marker_pending && can_emit && !marker_carry;
    if (marker_carry) begin
      address_in.carry = 1'b1;
      address_in.carry_slot = marker_slot;
    end
    if (marker_alone) begin
      suspend = 1'b0;
      discard_pop = 1'b0;
      walk_pop_chain = 1'b0;
      flight_push = 1'b0;
      catchup_take = 1'b0;
      copy_take = 1'b0;
      ptr_read = 1'b0;
      address_push = 1'b1;
      address_in = '{
          buffer: '0,
          pair: 1'b0,
          second: '0,
          last: 1'b1,
          data: 1'b1,
          broken: 1'b0,
          early: 1'b1,
          marker: 1'b1,
          slot: marker_slot,
          carry: 1'b0,
          carry_slot: '0
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_pending <= 1'b0;
      marker_slot    <= '0;
    end else if (marker_defer) begin
      marker_pending <= 1'b1;
      marker_slot    <= match_slot;
    end else if (marker_carry || marker_alone) begin
      marker_pending <= 1'b0;
    end
  end

  // Walk a packet taken by the arbiter in pairs, and drop to single steps after a broken skip
  // pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active    <= 1'b0;
      walk_data      <= 1'b0;
      walk_catchup   <= 1'b0;
      walk_pair      <= 1'b0;
      walk_slot      <= '0;
      walk_remaining <= '0;
    end else if (suspend) begin
      walk_active <= 1'b0;
    end else if (address_push && !copy_take && !marker_alone) begin
      if (walk_active) begin
        walk_remaining <= walk_remaining - (address_in.pair ? CELLS_W'(2) : CELLS_W'(1));
        if (address_in.last) walk_active <= 1'b0;
        if (skip_broken) walk_pair <= 1'b0;
      end else if (chain_pop) begin
        walk_active    <= !address_in.last;
        walk_data      <= address_in.data;
        walk_catchup   <= address_in.early;
        walk_pair      <= address_in.data && !address_in.early;
        walk_slot      <= address_in.slot;
        walk_remaining <= chain_cells - 1'b1;
      end
    end
  end

  // Tell the slots which catch-up entries went in and which walk is still going
  assign catchup_push = address_push && !copy_take && address_in.early && !address_in.marker;
  assign catchup_buffer = address_in.buffer;
  assign push_slot = address_in.slot;
  assign catchup_busy = walk_active && walk_catchup;
  assign busy_slot = walk_slot;
  assign catchup_resume = suspend;
  assign resume = '{head: ptr_next, cells: walk_remaining};

  // Read data, yielding the banks when the arriving cell needs one. A pair whose cells share a
  // bank is read in two steps.
  assign read_request = (address_count != '0) && address_head.data && !address_head.broken &&
      !address_head.marker;
  assign read_buffer = head_half ? address_head.second : address_head.buffer;
  assign head_split = address_head.pair && !head_half &&
      address_head.buffer[BANK_W-1:0] == address_head.second[BANK_W-1:0];
  assign read_second = read_request && address_head.pair && !head_half && !head_split;
  assign read_bank[0] = read_buffer[BANK_W-1:0];
  assign read_bank[1] = address_head.second[BANK_W-1:0];
  assign read_step = (address_count != '0) && !(read_request && read_yield);
  assign address_pop = read_step && !head_split;
  assign data_read[0] = read_step && read_request;
  assign data_read[1] = read_step && read_second;
  assign data_read_index[0] = read_buffer[INDEX_W+BANK_W-1:BANK_W];
  assign data_read_index[1] = address_head.second[INDEX_W+BANK_W-1:BANK_W];

  always_ff @(posedge clk) begin
    if (!rst_n) head_half <= 1'b0;
    else if (read_step) head_half <= head_split;
  end

  // Buffers of an early packet are freed in cycles that free nothing else
  assign entry_free = read_step && !address_head.broken && !address_head.early;
  assign spent_take = spent_valid && !entry_free;
  assign free_push[0] = entry_free || spent_take;
  assign free_buffer[0] = entry_free ? read_buffer : spent_buffer;
  assign free_push[1] = entry_free && read_second;
  assign free_buffer[1] = address_head.second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_second <= 1'b0;
      check_valid  <= 1'b0;
      check_second <= 1'b0;
    end else begin
      fetch_valid  <= read_step && address_head.data;
      fetch_second <= read_step && read_second;
      check_valid  <= fetch_valid;
      check_second <= fetch_second;
    end
  end

  always_ff @(posedge clk) begin
    fetch_last <= address_head.last && !head_split;
    fetch_broken <= address_head.broken;
    fetch_early <= address_head.early;
    fetch_marker <= address_head.marker;
    fetch_slot <= address_head.slot;
    fetch_carry <= address_head.carry && !head_split;
    fetch_carry_slot <= address_head.carry_slot;
    check_last <= fetch_last;
    check_broken <= fetch_broken;
    check_early <= fetch_early;
    check_marker <= fetch_marker;
    check_slot <= fetch_slot;
    check_carry <= fetch_valid && fetch_carry;
    check_carry_slot <= fetch_carry_slot;
    check_bad <= fetch_broken || (|word_uncorrectable) || (fetch_second && (|second_uncorrectable));
    check_code <= data_code[0];
    check_second_code <= data_code[1];
    check_corrected <= (fetch_valid && !fetch_broken && !fetch_marker) ? word_corrected : '0;
    check_second_corrected <= (fetch_valid && fetch_second) ? second_corrected : '0;
  end

  // Check every word, correction is left to the output side
  for (genvar w = 0; w < ECC_WORDS; w++) begin : g_check
    afa_secded_dec u_check (
        .code         (data_code[0][72*w+:72]),
        .data         (check_data[64*w+:64]),
        .corrected    (word_corrected[w]),
        .uncorrectable(word_uncorrectable[w])
    );

    afa_secded_dec u_check_second (
        .code         (data_code[1][72*w+:72]),
        .data         (second_data[64*w+:64]),
        .corrected    (second_corrected[w]),
        .uncorrectable(second_uncorrectable[w])
    );
  end

  // Fill staging rows and commit whole packets, early cells go to the rows past the ring
  assign row_write[0] = check_valid && !check_broken && !check_marker;
  assign row_write[1] = check_valid && check_second;
  assign stage_write = row_write[0] && !check_early;
  assign stage_waddr[0] = check_early ?
      STAGE_ADDR_W'(STAGE_ROWS + 32'(check_slot) * EARLY_ROWS + 32'(early_rows[check_slot])) :
      STAGE_ADDR_W'(write_row);
  assign second_row = write_row + 1'b1;
  assign stage_waddr[1] = STAGE_ADDR_W'(second_row);
  assign stage_wdata[0] = check_code;
  assign stage_wdata[1] = check_second_code;
  assign commit_rows = packet_rows + CELLS_W'(stage_write) + CELLS_W'(row_write[1]);
  // The last entry of a catch-up walk ends the walk but commits nothing
  assign check_commit = check_valid && check_last && (!check_early || check_marker);
  assign carry_commit = check_valid && check_carry;
  assign commit_valid = check_commit || direct_commit || carry_commit;
  assign ring_rows = check_marker ? '0 : commit_rows;
  assign commit = direct_commit ?
      '{
          packet: walk_head,
          rows: early_rows[match_slot],
          bad: early_bad[match_slot],
          early: 1'b1,
          slot: match_slot
      }
      : carry_commit ?
      '{
          packet: flight_head,
          rows: early_rows[check_carry_slot],
          bad: early_bad[check_carry_slot],
          early: 1'b1,
          slot: check_carry_slot
      }
      : check_marker ?
      '{
          packet: flight_head,
          rows: early_rows[check_slot],
          bad: early_bad[check_slot],
          early: 1'b1,
          slot: check_slot
      } :
      '{
          packet: flight_head,
          rows: commit_rows,
          bad: packet_bad || check_bad,
          early: 1'b0,
          slot: '0
      };
  assign flight_pop = check_commit || carry_commit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_row   <= '0;
      packet_rows <= '0;
      packet_bad  <= 1'b0;
      early_rows  <= '0;
      early_bad   <= '0;
    end else begin
      write_row <= write_row + STAGE_W'(stage_write) + STAGE_W'(row_write[1]);
      if (check_commit && !check_early) begin
        packet_rows <= '0;
        packet_bad  <= 1'b0;
      end else if (check_valid && !check_early) begin
        packet_rows <= commit_rows;
        packet_bad  <= packet_bad || check_bad;
      end
      if (copy_checked) begin
        early_rows[check_slot] <= early_rows[check_slot] + 1'b1;
        early_bad[check_slot]  <= early_bad[check_slot] || check_bad;
      end
      if (adopt) begin
        early_rows[adopt_slot] <= '0;
        early_bad[adopt_slot]  <= 1'b0;
      end
    end
  end

  assign copy_checked = check_valid && check_early && !check_marker;
  assign checked_slot = check_slot;

  // Reserve a maximum packet at each pick and return the difference when its size is known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_used <= '0;
      packets   <= '0;
    end else begin
      rows_used <= rows_used
          + (pick_fire ? (ROWS_W + 1)'(MAX_PKT_CELLS) : '0)
          - (popped_valid ? (ROWS_W + 1)'(MAX_PKT_CELLS - 32'(popped.cells)) : '0)
          - (check_commit ? (ROWS_W + 1)'(flight_head.cells - ring_rows) : '0)
          - (direct_commit ? (ROWS_W + 1)'(walk_head.cells) : '0)
          - (carry_commit ? (ROWS_W + 1)'(flight_head.cells) : '0)
          - (ROWS_W + 1)'(release_rows);
      packets <= packets + FLIGHT_W'(pick_fire) - FLIGHT_W'(packet_done);
    end
  end

  assign pop_enable = (rows_used <= (ROWS_W + 1)'(STAGE_ROWS - MAX_PKT_CELLS)) &&
      (packets < FLIGHT_W'(PACKETS_IN_FLIGHT));

  // Count corrected words, a pointer repaired from its second copy counts as one
  always_ff @(posedge clk) begin
    if (!rst_n) corrected_words <= '0;
    else
      corrected_words <= 7'($countones(
          check_corrected
      )) + 7'($countones(
          check_second_corrected
      )) + 7'(((walk_active && address_push && !copy_take && !marker_alone) || suspend) &&
              ptr_corrected) +
          7'(address_push && address_in.pair && !copy_take && !marker_alone && skip_corrected);
  end

endmodule
