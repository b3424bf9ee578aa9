// Egress buffer reader and staging fill

module afa_ebuf_read
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned INDEX_W = $clog2(SZ.ebufs / 2)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           discard_valid,
    input  afa_ebuf_chain_t                discard,
    output logic                           discard_room,
    input  logic                           pick_fire,
    output logic                           pop_enable,
    input  logic                           popped_valid,
    input  afa_ebuf_packet_t               popped,
    output logic                           ptr_read,
    output logic             [ EBUF_W-1:0] ptr_raddr,
    input  logic             [ EBUF_W-1:0] ptr_next,
    input  logic                           ptr_corrected,
    input  logic                           ptr_broken,
    output logic                           read_request,
    output logic                           read_bank,
    input  logic                           read_yield,
    output logic                           data_read,
    output logic             [INDEX_W-1:0] data_read_index,
    input  logic             [ CODE_W-1:0] data_code,
    output logic                           free_push,
    output logic             [ EBUF_W-1:0] free_buffer,
    output logic                           stage_write,
    output logic             [STAGE_W-1:0] stage_waddr,
    output logic             [ CODE_W-1:0] stage_wdata,
    output logic                           commit_valid,
    output afa_ebuf_commit_t               commit,
    input  logic             [CELLS_W-1:0] release_rows,
    input  logic                           packet_done,
    output logic             [        6:0] corrected_words
);

  localparam int unsigned DISCARD_DEPTH = 8;
  localparam int unsigned ADDRESS_DEPTH = 4;
  localparam int unsigned FLIGHT_W = $clog2(PACKETS_IN_FLIGHT + 1);
  localparam int unsigned ROWS_W = STAGE_W + 1;

  typedef struct packed {
    logic [EBUF_W-1:0] buffer;
    logic              last;
    logic              data;
    logic              broken;
  } address_t;

  // Queues between the stages
  logic discard_pop;
  logic discard_any;
  afa_ebuf_chain_t discard_head;
  logic [$clog2(DISCARD_DEPTH+1)-1:0] discard_count;

  logic walk_pop;
  logic walk_any;
  afa_ebuf_packet_t walk_head;

  logic flight_push;
  logic flight_pop;
  afa_ebuf_packet_t flight_head;

  logic address_push;
  logic address_pop;
  address_t address_in;
  address_t address_head;
  logic [$clog2(ADDRESS_DEPTH+1)-1:0] address_count;

  // Walker
  logic walk_active;
  logic walk_data;
  logic [CELLS_W-1:0] walk_remaining;
  logic can_emit;

  // Data read pipeline
  logic fetch_valid;
  logic fetch_last;
  logic fetch_broken;
  logic check_valid;
  logic check_last;
  logic check_broken;
  logic check_bad;
  logic [CODE_W-1:0] check_code;
  logic [ECC_WORDS-1:0] word_uncorrectable;
  logic [ECC_WORDS-1:0] word_corrected;
  logic [ECC_WORDS-1:0] check_corrected;
  logic [STAGE_W-1:0] write_row;
  logic [CELLS_W-1:0] packet_rows;
  logic packet_bad;
  logic [CELLS_W-1:0] commit_rows;

  // Staging reservation
  logic [ROWS_W:0] rows_used;
  logic [FLIGHT_W-1:0] packets;

  /* verilator lint_off UNUSEDSIGNAL */
  // The packet credit bounds these FIFOs, and the check only needs the decoder flags
  logic [$clog2(PACKETS_IN_FLIGHT+1)-1:0] walk_count;
  logic [$clog2(PACKETS_IN_FLIGHT+1)-1:0] flight_count;
  logic flight_any;
  logic address_any;
  logic [CELL_W-1:0] check_data;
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
      .pop  (walk_pop),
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
  assign can_emit = address_count < ($bits(address_count))'(ADDRESS_DEPTH);

  always_comb begin
    discard_pop  = 1'b0;
    walk_pop     = 1'b0;
    flight_push  = 1'b0;
    address_push = 1'b0;
    address_in   = '{buffer: ptr_next, last: 1'b0, data: walk_data, broken: 1'b0};
    ptr_read     = 1'b0;
    ptr_raddr    = ptr_next;

    if (walk_active) begin
      address_push = can_emit;
      address_in.last = (walk_remaining == CELLS_W'(1)) || ptr_broken;
      address_in.broken = ptr_broken;
      ptr_read = can_emit && !address_in.last;
    end else if (discard_any) begin
      address_push = can_emit;
      discard_pop = can_emit;
      address_in = '{
          buffer: discard_head.head,
          last: discard_head.cells == CELLS_W'(1),
          data: 1'b0,
          broken: 1'b0
      };
      ptr_read = can_emit && !address_in.last;
      ptr_raddr = discard_head.head;
    end else if (walk_any) begin
      address_push = can_emit;
      walk_pop = can_emit;
      flight_push = can_emit;
      address_in = '{
          buffer: walk_head.head,
          last: walk_head.cells == CELLS_W'(1),
          data: 1'b1,
          broken: 1'b0
      };
      ptr_read = can_emit && !address_in.last;
      ptr_raddr = walk_head.head;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active    <= 1'b0;
      walk_data      <= 1'b0;
      walk_remaining <= '0;
    end else if (address_push) begin
      if (walk_active) begin
        walk_remaining <= walk_remaining - 1'b1;
        if (address_in.last) walk_active <= 1'b0;
      end else begin
        walk_active    <= !address_in.last;
        walk_data      <= address_in.data;
        walk_remaining <= (address_in.data ? walk_head.cells : discard_head.cells) - 1'b1;
      end
    end
  end

  // Read data, yielding the bank when the arriving cell needs it
  assign read_request = (address_count != '0) && address_head.data && !address_head.broken;
  assign read_bank = address_head.buffer[0];
  assign address_pop = (address_count != '0) && !(read_request && read_yield);
  assign data_read = address_pop && read_request;
  assign data_read_index = address_head.buffer[INDEX_W:1];
  assign free_push = address_pop && !address_head.broken;
  assign free_buffer = address_head.buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
      check_valid <= 1'b0;
    end else begin
      fetch_valid <= address_pop && address_head.data;
      check_valid <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    fetch_last      <= address_head.last;
    fetch_broken    <= address_head.broken;
    check_last      <= fetch_last;
    check_broken    <= fetch_broken;
    check_bad       <= fetch_broken || (|word_uncorrectable);
    check_code      <= data_code;
    check_corrected <= (fetch_valid && !fetch_broken) ? word_corrected : '0;
  end

  // Check every word, correction is left to the output side
  for (genvar w = 0; w < ECC_WORDS; w++) begin : g_check
    afa_secded_dec u_check (
        .code         (data_code[72*w+:72]),
        .data         (check_data[64*w+:64]),
        .corrected    (word_corrected[w]),
        .uncorrectable(word_uncorrectable[w])
    );
  end

  // Fill staging rows and commit whole packets
  assign stage_write = check_valid && !check_broken;
  assign stage_waddr = write_row;
  assign stage_wdata = check_code;
  assign commit_rows = packet_rows + CELLS_W'(stage_write);
  assign commit_valid = check_valid && check_last;
  assign commit = '{packet: flight_head, rows: commit_rows, bad: packet_bad || check_bad};
  assign flight_pop = commit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_row   <= '0;
      packet_rows <= '0;
      packet_bad  <= 1'b0;
    end else begin
      if (stage_write) write_row <= write_row + 1'b1;
      if (commit_valid) begin
        packet_rows <= '0;
        packet_bad  <= 1'b0;
      end else if (check_valid) begin
        packet_rows <= commit_rows;
        packet_bad  <= packet_bad || check_bad;
      end
    end
  end

  // Reserve a maximum packet at each pick and return the difference when its size is known
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_used <= '0;
      packets   <= '0;
    end else begin
      rows_used <= rows_used
          + (pick_fire ? (ROWS_W + 1)'(MAX_PKT_CELLS) : '0)
          - (popped_valid ? (ROWS_W + 1)'(MAX_PKT_CELLS - 32'(popped.cells)) : '0)
          - (commit_valid ? (ROWS_W + 1)'(flight_head.cells - commit_rows) : '0)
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
      )) + 7'(walk_active && address_push && ptr_corrected);
  end

endmodule
