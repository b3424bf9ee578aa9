// afa_csr assertions

module afa_csr_check
  import afa_pkg::*;
(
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
    input logic                  ack_seen,
    input logic                  req_seen,
    input logic                  cfg_enable,
    input logic                  cfg_running,
    input logic                  inject_arm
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

  assert property (@(posedge clk) disable iff (!rst_n) $rose(bridge_ack) |-> req_seen)
  else $error("bridge acknowledge raised without a request");

  // One unit window at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_req))
  else $error("two unit windows requested at once");

  // Configuration
  assert property (@(posedge clk) disable iff (!rst_n) inject_arm |=> !inject_arm)
  else $error("inject arm longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_running |-> $past(cfg_enable))
  else $error("running without enable");

endmodule

bind afa_csr afa_csr_check u_csr_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .pclk       (pclk),
    .presetn    (presetn),
    .psel       (psel),
    .penable    (penable),
    .paddr      (paddr),
    .pready     (pready),
    .pslverr    (pslverr),
    .unit_req   (unit_req),
    .bridge_req (bridge_req),
    .bridge_ack (bridge_ack),
    .ack_seen   (u_apb.ack_sync),
    .req_seen   (u_core.req_sync),
    .cfg_enable (cfg.enable),
    .cfg_running(cfg.running),
    .inject_arm (inject.arm)
);
