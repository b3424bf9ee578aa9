// Spray data lane checker

module afa_spray_data_check
  import afa_pkg::*;
#(
    parameter int unsigned CLASSES = 8,
    parameter int unsigned LINKS   = 24
) (
    input logic               clk,
    input logic               rst_n,
    input logic               cell_valid,
    input logic               cell_mcast,
    input logic               cell_sop,
    input logic               cell_eop,
    input logic [CLASS_W-1:0] cell_class,
    input logic [ LINK_W-1:0] cell_link
);

  localparam int unsigned CLASS_IW = $clog2(CLASSES);
  localparam int unsigned LINK_IW = $clog2(LINKS);

  logic [CLASSES-1:0][LINKS-1:0] packet_open;
  logic counted;
  logic [CLASS_IW-1:0] class_index;
  logic [LINK_IW-1:0] link_index;

  assign counted = cell_valid && cell_mcast && 32'(cell_link) < LINKS;
  assign class_index = CLASS_IW'(cell_class);
  assign link_index = LINK_IW'(cell_link);

  // Track the open multicast packet of each (class, link)
  always_ff @(posedge clk) begin
    if (!rst_n) packet_open <= '0;
    else if (counted) packet_open[class_index][link_index] <= !cell_eop;
  end

  // A cell that continues a packet must follow an open one. Otherwise two packets of one class
  // were interleaved on the link, and the first has lost its tag.
  a_mc_continues_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted && !cell_sop |-> packet_open[class_index][link_index])
  else
    $error(
        "multicast cell of class %0d on link %0d continues a packet that has ended",
        class_index,
        link_index
    );

endmodule

bind afa_spray_data afa_spray_data_check #(
    .CLASSES(SZ.classes),
    .LINKS  (SZ.links)
) u_spray_data_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .cell_valid(cell_valid),
    .cell_mcast(cell_meta.mcast),
    .cell_sop  (cell_meta.sop),
    .cell_eop  (cell_meta.eop),
    .cell_class(cell_meta.tclass),
    .cell_link (cell_link)
);
