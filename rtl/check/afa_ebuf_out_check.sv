// Egress output checker

module afa_ebuf_out_check
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [        1:0]                   row_write,
    input logic [        1:0][STAGE_ADDR_W-1:0] stage_waddr,
    input logic [        1:0][      CODE_W-1:0] stage_wdata,
    input logic                                 commit_valid,
    input logic                                 commit_early,
    input logic                                 commit_bad,
    input logic [CELLS_W-1:0]                   commit_cells,
    input logic                                 issue,
    input logic                                 packet_done
);

  localparam int unsigned DEPTH = PACKETS_IN_FLIGHT;
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [1:0][ECC_WORDS-1:0] word_uncorrectable;
  logic [1:0] ring_write;
  logic ring_write_bad;
  logic [CELLS_W:0] ring_rows;
  logic ring_bad;
  logic [CELLS_W:0] rows_now;
  logic bad_now;
  logic ring_commit;
  logic expected_bad;
  logic [DEPTH-1:0] queued_bad;
  logic [INDEX_W-1:0] queue_write;
  logic [INDEX_W-1:0] queue_read;
  logic [INDEX_W:0] queued;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][CELL_W-1:0] word_data;
  logic [1:0][ECC_WORDS-1:0] word_corrected;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode every staged word of both write ports
  for (genvar p = 0; p < 2; p++) begin : g_port
    for (genvar w = 0; w < ECC_WORDS; w++) begin : g_decode
      afa_secded_dec u_decode (
          .code         (stage_wdata[p][72*w+:72]),
          .data         (word_data[p][64*w+:64]),
          .corrected    (word_corrected[p][w]),
          .uncorrectable(word_uncorrectable[p][w])
      );
    end

    assign ring_write[p] = row_write[p] && (32'(stage_waddr[p]) < STAGE_ROWS);
  end

  // Collect the ring rows of the packet being staged, and whether one came back uncorrectable
  assign ring_write_bad = (ring_write[0] && (|word_uncorrectable[0])) ||
      (ring_write[1] && (|word_uncorrectable[1]));
  assign rows_now = ring_rows + (CELLS_W + 1)'(ring_write[0]) + (CELLS_W + 1)'(ring_write[1]);
  assign bad_now = ring_bad || ring_write_bad;
  assign ring_commit = commit_valid && !commit_early;

  always_ff @(posedge clk) begin
    if (!rst_n || ring_commit) begin
      ring_rows <= '0;
      ring_bad  <= 1'b0;
    end else begin
      ring_rows <= rows_now;
      ring_bad  <= bad_now;
    end
  end

  // A packet is bad when a staged word is uncorrectable or a cell never reached the ring. Early
  // packets are staged elsewhere and keep their own mark.
  assign expected_bad = commit_early ? commit_bad :
      (bad_now || (rows_now != (CELLS_W + 1)'(commit_cells)));

  // Queue the expected marks in commit order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queued      <= '0;
    end else begin
      if (commit_valid) queue_write <= queue_write + 1'b1;
      if (packet_done) queue_read <= queue_read + 1'b1;
      queued <= queued + (INDEX_W + 1)'(commit_valid) - (INDEX_W + 1)'(packet_done);
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) queued_bad[queue_write] <= expected_bad;
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ring_commit) assert (commit_bad == expected_bad);
      if (issue) assert (queued != '0 && !queued_bad[queue_read]);
      assert (32'(queued) <= DEPTH);
    end
  end
`else
  a_commit_marked :
  assert property (@(posedge clk) disable iff (!rst_n) ring_commit |-> commit_bad == expected_bad)
  else
    $error(
        "packet of %0d cells committed with %0d rows, bad %0b, expected %0b",
        commit_cells,
        rows_now,
        commit_bad,
        expected_bad
    );

  a_bad_never_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> queued != '0 && !queued_bad[queue_read])
  else $error("beat read for a packet with an uncorrectable word or a missing cell");

  a_commits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queued) <= DEPTH)
  else $error("%0d packets committed to the output", queued);
`endif

endmodule

bind afa_ebuf_out afa_ebuf_out_check u_out_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .row_write   (row_write),
    .stage_waddr (stage_waddr),
    .stage_wdata (stage_wdata),
    .commit_valid(commit_valid),
    .commit_early(commit.early),
    .commit_bad  (commit.bad),
    .commit_cells(commit.packet.cells),
    .issue       (issue),
    .packet_done (packet_done)
);
