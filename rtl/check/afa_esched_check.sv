// Egress credit scheduler checker

module afa_esched_check
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned ROWS = SZ.flows / BANKS,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            running,
    input logic                                                            credit_valid,
    input logic                                                            credit_ready,
    input logic            [                      WORD_W-1:0]              credit_header,
    input logic            [              CTRL_PAYLOAD_W-1:0]              credit_payload,
    input logic                                                            grant_valid,
    input logic            [                      FLOW_W-1:0]              grant_flow,
    input logic            [                       BANKS-1:0][   ROWS-1:0] in_list,
    input logic                                                            pick_valid,
    input logic                                                            status_accept,
    input logic                                                            intake_push,
    input logic            [$clog2(STATUS_QUEUE_DEPTH+1)-1:0]              intake_count,
    input logic                                                            decide_valid,
    input logic                                                            decide_hit,
    input logic            [                       BANKS-1:0]              grant_forward,
    input logic            [                       BANKS-1:0]              grant_write,
    input logic            [                       ROW_W-1:0]              grant_row,
    input logic            [                       BANKS-1:0][  ROW_W-1:0] write_row,
    input logic                                                            resend_push,
    input logic                                                            resend_pop,
    input logic            [$clog2(RESEND_QUEUE_DEPTH+1)-1:0]              resend_count,
    input logic            [                       BANKS-1:0]              state_write,
    input afa_flow_state_t [                       BANKS-1:0]              state_wdata,
    input logic                                                            sweep_done,
    input logic            [                       BANKS-1:0]              resend_valid,
    input logic                                                            queue_push,
    input logic                                                            queue_pop,
    input logic            [  $clog2(CELL_QUEUE_DEPTH+1)-1:0]              queue_count,
    input logic                                                            cut_grant,
    input logic            [                      PORT_W-1:0]              cut_port,
    input logic            [                    SZ.ports-1:0][TOKEN_W-1:0] cut_tokens
);

  // Credit cells hold still under backpressure
  a_credit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid && !credit_ready |=> credit_valid && $stable(
      credit_header
  ) && $stable(
      credit_payload
  ));

  // No credit cell starts while the adapter is not running
  a_credit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !running && !credit_valid |=> !credit_valid);

  // Status load for the load runs: cells taken, the most taken in one window of 64 cycles and
  // the highest fill of the intake queue, printed at the end of the simulation
  localparam int unsigned LOAD_WINDOW = 64;

  logic [$clog2(STATUS_QUEUE_DEPTH+1)-1:0] intake_peak;
  logic [63:0] intake_cells;
  logic [63:0] intake_cycles;
  logic [$clog2(LOAD_WINDOW+1)-1:0] window_cells;
  logic [$clog2(LOAD_WINDOW+1)-1:0] window_peak;
  logic [$clog2(LOAD_WINDOW)-1:0] window_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_peak   <= '0;
      intake_cells  <= '0;
      intake_cycles <= '0;
      window_cells  <= '0;
      window_peak   <= '0;
      window_phase  <= '0;
    end else begin
      if (intake_count > intake_peak) intake_peak <= intake_count;
      intake_cells  <= intake_cells + 64'(intake_push);
      intake_cycles <= intake_cycles + 1'b1;
      window_phase  <= window_phase + 1'b1;
      if (window_phase == '1) begin
        window_cells <= '0;
        if (window_cells + ($bits(window_cells))'(intake_push) > window_peak) begin
          window_peak <= window_cells + ($bits(window_cells))'(intake_push);
        end
      end else begin
        window_cells <= window_cells + ($bits(window_cells))'(intake_push);
      end
    end
  end

  final begin
    $display(
        "afa_esched %m: %0d status cells in %0d cycles, at most %0d in %0d cycles, intake queue high-water %0d of %0d",
        intake_cells, intake_cycles, window_peak, LOAD_WINDOW, intake_peak, STATUS_QUEUE_DEPTH);
  end

  // The intake and resend queues are never pushed when full
  a_intake_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_push |-> 32'(intake_count) < STATUS_QUEUE_DEPTH);

  a_resend_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_push && !resend_pop |-> 32'(resend_count) < RESEND_QUEUE_DEPTH);

  // A status written beside a grant of the same row was applied on the granted word, because
  // the bank keeps the status copy of that row
  for (genvar b = 0; b < BANKS; b++) begin : g_forward
    a_status_carries_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_done && state_write[b] && grant_write[b] && write_row[b] == grant_row |->
        grant_forward[b]);
  end

  // A granted flow is still marked as listed. A mark lost early would let a status list the flow
  // a second time.
  a_grant_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> in_list[grant_flow[2:0]][ROW_W'(grant_flow >> 3)]);

  // A queued resend never leaves beside a grant
  a_bundle_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && resend_pop));

  // The credit cell queue is never pushed when full
  a_cell_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> 32'(queue_count) < CELL_QUEUE_DEPTH);

  // The awaited credit is never newer than the flow's G
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_probe_within_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_done && state_write[b] && state_wdata[b].armed |->
        !count_newer(
        state_wdata[b].probe, state_wdata[b].granted
    ));
  end

  // A cut grant always finds the token it was decided on
  a_cut_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_grant |-> 32'(cut_port) < SZ.ports && cut_tokens[cut_port] != '0);

  // Grants and resends
  c_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid);

  c_resend :
  cover property (@(posedge clk) disable iff (!rst_n) |resend_valid);

  c_status_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) status_accept);

  // A status beside a pick, at the grant decision of its flow and after the grant's write
  c_status_beside_pick :
  cover property (@(posedge clk) disable iff (!rst_n) status_accept && pick_valid);

  c_status_at_decision :
  cover property (@(posedge clk) disable iff (!rst_n) decide_valid && decide_hit);

  c_status_after_grant :
  cover property (@(posedge clk) disable iff (!rst_n) |grant_forward);

  c_intake_queued :
  cover property (@(posedge clk) disable iff (!rst_n) intake_count > 1);

  c_credit_cell :
  cover property (@(posedge clk) disable iff (!rst_n) credit_valid && credit_ready);

  c_cut_grant :
  cover property (@(posedge clk) disable iff (!rst_n) cut_grant);

endmodule

bind afa_esched afa_esched_check #(
    .SZ(SZ)
) u_esched_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .running       (cfg.running),
    .credit_valid  (credit_tx.valid),
    .credit_ready  (credit_tx.ready),
    .credit_header (credit_tx.header),
    .credit_payload(credit_tx.payload),
    .grant_valid   (u_flow.grant_valid),
    .grant_flow    (u_flow.grant_flow),
    .in_list       (u_flow.in_list),
    .pick_valid    (pick_valid),
    .status_accept (status_valid && status_ready),
    .intake_push   (intake_push),
    .intake_count  (intake_count),
    .decide_valid  (u_flow.decide_valid),
    .decide_hit    (u_flow.decide_hit),
    .grant_forward (u_flow.grant_forward),
    .grant_write   (u_flow.grant_write),
    .grant_row     (u_flow.grant_row),
    .write_row     (u_flow.write_row),
    .resend_push   (|u_flow.resend_valid),
    .resend_pop    (u_flow.resend_pop),
    .resend_count  (u_flow.resend_count),
    .state_write   (u_flow.state_write),
    .state_wdata   (u_flow.state_wdata),
    .sweep_done    (u_flow.sweep_done),
    .resend_valid  (u_flow.resend_valid),
    .queue_push    (u_cell.emit),
    .queue_pop     (u_cell.load || u_cell.drop),
    .queue_count   (u_cell.queue_count),
    .cut_grant     (cut_grant),
    .cut_port      (PORT_W'(grant_port)),
    .cut_tokens    (cut_tokens)
);
