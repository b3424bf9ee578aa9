// Backlogged flow list testbench wrapper

module afa_esched_list_tb
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter  bit          FULL_SIZE  = 1'b0,
    localparam int unsigned LIST_MAX_W = 8,
    localparam int unsigned PORT_MAX_W = 5
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [     BANKS-1:0]                 lane_push,
    input  logic [     BANKS-1:0][    FLOW_W-1:0] lane_flow,
    input  logic [     BANKS-1:0][LIST_MAX_W-1:0] lane_list,
    output logic                                  lane_room,
    input  logic                                  reappend,
    input  logic [    FLOW_W-1:0]                 reappend_flow,
    input  logic [LIST_MAX_W-1:0]                 reappend_list,
    input  logic [          31:0]                 credit,
    input  logic [          31:0]                 class_weight,
    input  logic                                  fire_enable,
    output logic                                  consume,
    output logic [PORT_MAX_W-1:0]                 consume_port,
    output logic                                  pick_valid,
    output logic [    FLOW_W-1:0]                 pick_flow,
    output logic [LIST_MAX_W-1:0]                 pick_list
);

  localparam afa_size_t SZ = FULL_SIZE ? SIZE_FULL : SIZE_SMALL;
  localparam int unsigned PORT_INDEX_W = (SZ.ports > 1) ? $clog2(SZ.ports) : 1;
  localparam int unsigned LIST_W = $clog2(SZ.ports * SZ.classes);

  logic [BANKS-1:0][LIST_W-1:0] lane_list_narrow;
  logic [PORT_INDEX_W-1:0] consume_port_narrow;
  logic [LIST_W-1:0] pick_list_narrow;

  for (genvar b = 0; b < BANKS; b++) begin : g_lane
    assign lane_list_narrow[b] = LIST_W'(lane_list[b]);
  end

  afa_esched_list #(
      .SZ(SZ)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_push    (lane_push),
      .lane_flow    (lane_flow),
      .lane_list    (lane_list_narrow),
      .lane_room    (lane_room),
      .reappend     (reappend),
      .reappend_flow(reappend_flow),
      .reappend_list(LIST_W'(reappend_list)),
      .credit       (credit[SZ.ports-1:0]),
      .class_weight (class_weight),
      .fire_enable  (fire_enable),
      .consume      (consume),
      .consume_port (consume_port_narrow),
      .pick_valid   (pick_valid),
      .pick_flow    (pick_flow),
      .pick_list    (pick_list_narrow)
  );

  assign consume_port = PORT_MAX_W'(consume_port_narrow);
  assign pick_list = LIST_MAX_W'(pick_list_narrow);

endmodule
