// Ingress scheduler multicast lane

module afa_isched_mcast
  import afa_pkg::*;
#(
    localparam int unsigned CELLS_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Announcements, multicast ones carry the class in the VOQ field
    input logic                   head_valid,
    input logic                   head_mcast,
    input logic [            2:0] head_class,
    input logic [PKT_UNITS_W-1:0] head_units,
    input logic [ MC_GROUP_W-1:0] head_group,

    input logic [         63:0][LINK_W-1:0] bucket_link,
    input logic [MAX_LINKS-1:0]             link_ok,

    output logic              send_ok,
    output logic [       2:0] send_class,
    output logic [LINK_W-1:0] send_link,
    input  logic              sent
);

  logic [7:0] known;
  logic [7:0][PKT_UNITS_W-1:0] packet_units;
  logic [7:0][MC_GROUP_W-1:0] group;
  logic active;
  logic [CELLS_W-1:0] total;
  logic [CELLS_W-1:0] sent_cells;
  logic [5:0] bucket;
  logic [2:0] pointer;
  logic start;
  logic [2:0] start_class;
  logic [31:0] link_ok_padded;

  function automatic logic [CELLS_W-1:0] packet_cells(input logic [PKT_UNITS_W-1:0] unit_count);
    return CELLS_W'((unit_count + PKT_UNITS_W'(3)) >> 2);
  endfunction

  // Hash (group, class) into the 64 buckets
  function automatic logic [5:0] flow_hash(input logic [MC_GROUP_W-1:0] group_id,
                                           input logic [2:0] class_id);
    return group_id[5:0] ^ group_id[11:6] ^ {group_id[12], class_id, 2'b00};
  endfunction

  // Send on the pinned link while it has a free slot
  assign send_link = bucket_link[bucket];
  assign link_ok_padded = 32'(link_ok);
  assign send_ok = active && link_ok_padded[send_link];

  // Start only complete packets, so every cell is queued
  always_comb begin
    start = 1'b0;
    start_class = pointer;
    for (int step = 7; step >= 0; step--) begin
      logic [2:0] candidate;
      candidate = pointer + 3'(step);
      if (known[candidate]) begin
        start = !active;
        start_class = candidate;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known   <= '0;
      active  <= 1'b0;
      pointer <= '0;
    end else begin
      if (sent && sent_cells + CELLS_W'(1) == total) begin
        active <= 1'b0;
        known[send_class] <= 1'b0;
      end
      if (start) begin
        active  <= 1'b1;
        pointer <= start_class + 3'd1;
      end
      if (head_valid && head_mcast) known[head_class] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid && head_mcast) begin
      packet_units[head_class] <= head_units;
      group[head_class] <= head_group;
    end
    if (start) begin
      send_class <= start_class;
      total <= packet_cells(packet_units[start_class]);
      sent_cells <= '0;
      bucket <= flow_hash(group[start_class], start_class);
    end else if (sent) begin
      sent_cells <= sent_cells + CELLS_W'(1);
    end
  end

endmodule
