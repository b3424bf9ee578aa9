// afa_csr assertions

module afa_csr_check
  import afa_pkg::*;
#(
    parameter int unsigned UNIT_WINDOWS = 10
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pclk,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pready,
    input logic                  pslverr,
    input logic [           9:0] unit_req,
    input logic                  bridge_req,
    input logic                  bridge_ack,
    input logic [REG_DATA_W-1:0] bridge_rdata,
    input logic                  bridge_error,
    input logic                  ack_seen,
    input logic                  req_seen,
    input logic                  cfg_enable,
    input logic                  cfg_running,
    input logic                  inject_arm,

    input logic [UNIT_WINDOWS-1:0][EVENT_W-1:0] events,
    input logic mesh_mode,
    input logic [2:0] plane_count,
    input logic [3:0] class_count,
    input logic [ADAPTER_W:0] system_size
);

  // APB slave rules
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable)
  else $error("pready outside an access phase");

  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else $error("pslverr without pready");

  assert property (@(posedge pclk) disable iff (!presetn)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ))
  else $error("APB master changed an access in its wait states");

  // Four-phase bridge, the APB side raises a request only while the core side is idle
  assert property (@(posedge pclk) disable iff (!presetn) $rose(bridge_req) |-> !ack_seen)
  else $error("bridge request raised before the previous acknowledge fell");

  // Check the request the core sampled when it decided. An APB reset can withdraw it in that
  // same cycle, and the APB side then drops the answer.
  assert property (@(posedge clk) disable iff (!rst_n) $rose(bridge_ack) |-> $past(req_seen))
  else $error("bridge acknowledge raised without a request");

  c_ack_to_withdrawn_request :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(bridge_ack) && !req_seen);

  // Hold the answer under a raised acknowledge, also through a core reset. The APB side samples
  // it on pclk a few cycles later, so the check is not disabled by rst_n. It starts once the
  // acknowledge has been low, because the flops power up with random values in simulation.
  logic [REG_DATA_W:0] answer;
  logic                ack_last;
  logic                ack_low_seen;

  assign answer = {bridge_error, bridge_rdata};

  // Use a plain always block, because the flag also has an initial value
  initial ack_low_seen = 1'b0;

  always @(posedge clk) begin
    ack_last <= bridge_ack;
    if (!bridge_ack) ack_low_seen <= 1'b1;
  end

  assert property (@(posedge clk) ack_low_seen && ack_last && bridge_ack |-> $stable(answer))
  else $error("bridge answer changed while the acknowledge was raised");

  // One unit window at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_req))
  else $error("two unit windows requested at once");

  // Configuration
  assert property (@(posedge clk) disable iff (!rst_n) inject_arm |=> !inject_arm)
  else $error("inject arm longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_running |-> $past(cfg_enable))
  else $error("running without enable");

  // Interrupt sources that a unit drives, one mask of EVENT_W bits per window from pkt_in up
  localparam logic [UNIT_WINDOWS-1:0][EVENT_W-1:0] SOURCES = {
    4'hF, 4'hF, 4'hF, 4'h7, 4'hF, 4'h7, 4'h7, 4'h1, 4'hF, 4'hF
  };

  for (genvar window = 0; window < UNIT_WINDOWS; window++) begin : g_window_cover
    for (genvar bit_index = 0; bit_index < EVENT_W; bit_index++) begin : g_source_cover
      if (SOURCES[window][bit_index]) begin : g_source
        c_interrupt_source :
        cover property (@(posedge clk) disable iff (!rst_n) events[window][bit_index]);
      end
    end
  end

  // Run-time modes while running
  c_mode_fabric :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_running && !mesh_mode);

  c_mode_mesh :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_running && mesh_mode);

  for (genvar planes = 1; planes <= 4; planes *= 2) begin : g_plane_cover
    c_planes :
    cover property (@(posedge clk) disable iff (!rst_n) cfg_running && plane_count == 3'(planes));
  end

  for (genvar classes = 1; classes <= 8; classes *= 2) begin : g_class_cover
    c_classes :
    cover property (@(posedge clk) disable iff (!rst_n) cfg_running && class_count == 4'(classes));
  end

  c_system_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_running && system_size == (ADAPTER_W + 1)'(2));

  c_system_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      cfg_running && system_size == (ADAPTER_W + 1)'(256));

endmodule

bind afa_csr afa_csr_check #(
    .UNIT_WINDOWS(UNIT_WINDOWS)
) u_csr_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .pclk        (pclk),
    .presetn     (presetn),
    .psel        (psel),
    .penable     (penable),
    .paddr       (paddr),
    .pready      (pready),
    .pslverr     (pslverr),
    .unit_req    (unit_req),
    .bridge_req  (bridge_req),
    .bridge_ack  (bridge_ack),
    .bridge_rdata(bridge_rdata),
    .bridge_error(bridge_error),
    .ack_seen    (u_apb.ack_sync),
    .req_seen    (u_core.req_sync),
    .cfg_enable  (cfg.enable),
    .cfg_running (cfg.running),
    .inject_arm  (inject.arm),
    .events      (u_core.unit_events),
    .mesh_mode   (cfg.mesh_mode),
    .plane_count (cfg.plane_count),
    .class_count (cfg.class_count),
    .system_size (cfg.system_size)
);
