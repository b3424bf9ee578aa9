// Egress credit scheduler checker

module afa_esched_check
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned ROWS = SZ.flows / BANKS,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       running,
    input logic                                                       credit_valid,
    input logic                                                       credit_ready,
    input logic            [                    WORD_W-1:0]           credit_header,
    input logic            [            CTRL_PAYLOAD_W-1:0]           credit_payload,
    input logic                                                       apply_valid,
    input logic                                                       grant_valid,
    input logic            [                    FLOW_W-1:0]           grant_flow,
    input logic            [                     BANKS-1:0][ROWS-1:0] in_list,
    input logic                                                       pick_valid,
    input logic                                                       status_accept,
    input logic            [                 ADAPTER_W-1:0]           status_source,
    input logic                                                       sample_valid,
    input logic            [                 ADAPTER_W-1:0]           sample_source,
    input logic                                                       update_valid,
    input logic            [                 ADAPTER_W-1:0]           update_source,
    input logic                                                       write_valid,
    input logic            [                 ADAPTER_W-1:0]           write_source,
    input logic            [                     BANKS-1:0]           state_write,
    input afa_flow_state_t [                     BANKS-1:0]           state_wdata,
    input logic                                                       sweep_done,
    input logic            [                     BANKS-1:0]           resend_valid,
    input logic                                                       queue_push,
    input logic                                                       queue_pop,
    input logic            [$clog2(CELL_QUEUE_DEPTH+1)-1:0]           queue_count,
    input logic                                                       cut_grant,
    input logic            [                    PORT_W-1:0]           cut_port,
    input logic            [                  SZ.ports-1:0][     1:0] cut_tokens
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

  // A status update and a grant update never share the flow banks
  a_bank_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(apply_valid && grant_valid));

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_valid && status_accept));

  // A status never reads the round trip of its source while an update of it is in flight
  a_trip_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(status_accept && ((sample_valid && sample_source == status_source) ||
        (update_valid && update_source == status_source) ||
        (write_valid && write_source == status_source))));

  // A granted flow is still marked as listed. A mark lost early would let a status list the flow
  // a second time.
  a_grant_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> in_list[grant_flow[2:0]][ROW_W'(grant_flow >> 3)]);

  // A resend and a grant never reach the cell builder together
  a_bundle_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_valid && (|resend_valid)));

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
    .apply_valid   (u_flow.apply_valid),
    .grant_valid   (u_flow.grant_valid),
    .grant_flow    (u_flow.grant_flow),
    .in_list       (u_flow.in_list),
    .pick_valid    (pick_valid),
    .status_accept (status_valid && status_ready),
    .status_source (status_rx.header.source),
    .sample_valid  (u_flow.u_trip.sample_valid),
    .sample_source (u_flow.u_trip.sample_source),
    .update_valid  (u_flow.u_trip.update_valid),
    .update_source (u_flow.u_trip.update_source),
    .write_valid   (u_flow.u_trip.write_valid),
    .write_source  (u_flow.u_trip.write_source),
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
