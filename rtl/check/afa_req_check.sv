// Status request checker

module afa_req_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned GROUPS = SZ.voqs / 8,
    localparam int unsigned GROUP_IW = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned STEP_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic status_valid,
    input logic status_ready,
    input afa_header_t status_header,
    input logic [CTRL_PAYLOAD_W-1:0] status_payload,
    input logic [2:0] priority_count,
    input logic [GROUP_IW:0] visits_owed,
    input logic [2:0] fifo_count,
    input logic build_valid,
    input logic build_room,
    input logic [GROUP_IW-1:0] build_group,
    input logic early_push,
    input logic [GROUPS-1:0][STEP_W-1:0] growth,
    input logic [7:0] idle_forfeit,
    input logic forfeit_request,
    input logic visit_valid,
    input logic [7:0][7:0] dormant_new
);

  // Hold and format status cells
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid
      && $stable(
      {status_header, status_payload}
  ))
  else $error("status cell changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> status_header.cell_type == CELL_STATUS && status_header.length == LEN_W'(64))
  else $error("status cell with a wrong type or length");

  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid |-> status_header.crc32
      == ~crc32_update(
      crc32_update(
          crc32_update(
              crc32_update(32'hFFFF_FFFF, status_payload[127:0]), status_payload[255:128]
          ),
          status_payload[383:256]
      ),
      status_payload[511:384]
  ))
  else $error("status cell CRC-32 does not match its payload");

  // Offer a new status cell only while running
  assert property (@(posedge clk) disable iff (!rst_n) $rose(status_valid) |-> $past(running))
  else $error("status cell offered while the adapter was not running");

  // Keep queues within their depth
  assert property (@(posedge clk) disable iff (!rst_n) priority_count <= 3'd4)
  else $error("priority queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd4)
  else $error("status FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) visits_owed <= (GROUP_IW + 1)'(GROUPS))
  else $error("scanner owes more than one sweep");

  assert property (@(posedge clk) disable iff (!rst_n) build_valid |-> build_room)
  else $error("status build started without room for the cell");

  // Leave the last queue place to idle starts, and restart growth at every build
  assert property (@(posedge clk) disable iff (!rst_n) early_push |-> priority_count < 3'd3)
  else $error("early status took the last place of the priority queue");

  assert property (@(posedge clk) disable iff (!rst_n) build_valid |=> growth[$past(
      build_group
  )] == '0)
  else $error("growth of a group not cleared by its status build");

  // Forfeit only when enabled, and keep each count within IDLE_FORFEIT
  assert property (@(posedge clk) disable iff (!rst_n) forfeit_request |-> $past(
      idle_forfeit
  ) != '0)
  else $error("forfeit requested with IDLE_FORFEIT at 0");

  always_ff @(posedge clk) begin
    if (rst_n && visit_valid) begin
      for (int i = 0; i < 8; i++) begin
        assert (dormant_new[i] <= idle_forfeit)
        else $error("dormancy count %0d above IDLE_FORFEIT", dormant_new[i]);
      end
    end
  end

  // Status triggers and forfeits
  c_status_sent :
  cover property (@(posedge clk) disable iff (!rst_n) status_valid && status_ready);

  c_early_status :
  cover property (@(posedge clk) disable iff (!rst_n) early_push);

  c_forfeit_request :
  cover property (@(posedge clk) disable iff (!rst_n) forfeit_request);

endmodule

bind afa_req afa_req_check #(
    .SZ(SZ)
) u_req_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .running        (cfg.running),
    .status_valid   (status_tx.valid),
    .status_ready   (status_tx.ready),
    .status_header  (status_tx.header),
    .status_payload (status_tx.payload),
    .priority_count (priority_count),
    .visits_owed    (visits_owed),
    .fifo_count     (u_build.fifo_count),
    .build_valid    (build_valid),
    .build_room     (build_room),
    .build_group    (build_group),
    .early_push     (early_push),
    .growth         (growth),
    .idle_forfeit   (cfg.idle_forfeit),
    .forfeit_request(forfeit_request),
    .visit_valid    (decide_valid),
    .dormant_new    (dormant_new)
);
