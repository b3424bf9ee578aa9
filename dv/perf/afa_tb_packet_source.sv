// Testbench packet source

module afa_tb_packet_source
  import afa_pkg::*;
  import afa_tb_pattern_pkg::*;
#(
    parameter int unsigned SLOTS = 4,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Descriptors, {length, tuser, ident, valid}
    input  logic [SLOTS-1:0][DESC_W-1:0] desc,
    output logic [      7:0]             desc_level,

    // Packet ingress of the adapter
    output logic                  tvalid,
    input  logic                  tready,
    output logic [    CELL_W-1:0] tdata,
    output logic [CELL_BYTES-1:0] tkeep,
    output logic                  tlast,
    output logic [          31:0] tuser,

    // Accepted traffic
    output logic [63:0] bytes_accepted,
    output logic [31:0] packets_accepted
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [ DESC_W-1:1] fifo   [DEPTH];
  logic [  INDEX_W:0] count;
  logic [INDEX_W-1:0] head;
  logic               active;
  logic [       31:0] ident;
  logic [       15:0] length;
  logic [       31:0] user;
  logic [        5:0] beat;
  logic [       15:0] left;

  always_ff @(posedge clk) begin
    logic [INDEX_W:0] level;
    logic [INDEX_W-1:0] tail;
    logic [31:0] next_ident;
    logic [15:0] next_length;
    logic [31:0] next_user;
    if (!rst_n) begin
      count <= '0;
      head <= '0;
      active <= 1'b0;
      tvalid <= 1'b0;
      tlast <= 1'b0;
      bytes_accepted <= '0;
      packets_accepted <= '0;
    end else begin
      level = count;

      // Count the beat just taken
      if (tvalid && tready) begin
        bytes_accepted <= bytes_accepted + 64'($countones(tkeep));
        if (tlast) packets_accepted <= packets_accepted + 32'd1;
      end

      // Advance the packet in flight, starting the next one without a gap
      if (!tvalid || tready) begin
        if (active && left != '0) begin
          tvalid <= 1'b1;
          tdata  <= pattern_beat(ident, length, beat);
          tkeep  <= left >= 16'(CELL_BYTES) ? '1 : (CELL_BYTES'(1) << left) - 1'b1;
          tlast  <= left <= 16'(CELL_BYTES);
          tuser  <= user;
          beat   <= beat + 6'd1;
          left   <= left > 16'(CELL_BYTES) ? left - 16'(CELL_BYTES) : '0;
          if (left <= 16'(CELL_BYTES)) active <= 1'b0;
        end else if (level != '0) begin
          {next_length, next_user, next_ident} = fifo[head];
          head <= head + 1'b1;
          level = level - 1'b1;
          ident  <= next_ident;
          length <= next_length;
          user   <= next_user;
          tvalid <= 1'b1;
          tdata  <= pattern_beat(next_ident, next_length, 6'd0);
          tkeep  <= next_length >= 16'(CELL_BYTES) ? '1 : (CELL_BYTES'(1) << next_length) - 1'b1;
          tlast  <= next_length <= 16'(CELL_BYTES);
          tuser  <= next_user;
          beat   <= 6'd1;
          left   <= next_length > 16'(CELL_BYTES) ? next_length - 16'(CELL_BYTES) : '0;
          active <= next_length > 16'(CELL_BYTES);
        end else begin
          tvalid <= 1'b0;
          tlast  <= 1'b0;
        end
      end

      // Queue new descriptors behind the ones waiting
      tail = head + INDEX_W'(count);
      for (int s = 0; s < SLOTS; s++) begin
        if (desc[s][0]) begin
          fifo[tail] <= desc[s][DESC_W-1:1];
          tail  = tail + 1'b1;
          level = level + 1'b1;
        end
      end
      count <= level;
    end
  end

  assign desc_level = 8'(count);

endmodule
