// Testbench packet sink

module afa_tb_packet_sink
  import afa_pkg::*;
  import afa_tb_pattern_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packet egress of the adapter
    input logic                  tvalid,
    input logic                  tready,
    input logic [    CELL_W-1:0] tdata,
    input logic [CELL_BYTES-1:0] tkeep,
    input logic                  tlast,
    input logic [          31:0] tuser,

    // One record a packet, {flags, last tuser, first tuser, bytes, ident, valid}
    output logic [RECORD_W-1:0] record,
    output logic [        63:0] bytes_delivered,
    output logic [        31:0] packets_delivered
);

  logic        in_packet;
  logic [31:0] ident;
  logic [15:0] length;
  logic [31:0] first_user;
  logic [15:0] count;
  logic [ 5:0] beat;
  logic        mismatch;
  logic        keep_error;

  always_ff @(posedge clk) begin
    logic [CELL_W-1:0] expected;
    logic [CELL_W-1:0] mask;
    logic [31:0] cur_ident;
    logic [15:0] cur_length;
    logic [31:0] cur_user;
    logic [15:0] cur_count;
    logic [5:0] cur_beat;
    logic cur_mismatch;
    logic cur_keep_error;
    if (!rst_n) begin
      in_packet <= 1'b0;
      record <= '0;
      bytes_delivered <= '0;
      packets_delivered <= '0;
    end else begin
      record <= '0;
      if (tvalid && tready) begin
        // Take the ident and length from the first beat
        if (in_packet) begin
          cur_ident = ident;
          cur_length = length;
          cur_user = first_user;
          cur_count = count;
          cur_beat = beat;
          cur_mismatch = mismatch;
          cur_keep_error = keep_error;
        end else begin
          cur_ident = tdata[31:0];
          cur_length = tdata[47:32];
          cur_user = tuser;
          cur_count = '0;
          cur_beat = '0;
          cur_mismatch = tdata[63:48] != MARK;
          cur_keep_error = 1'b0;
        end

        // Compare the bytes kept, which must run contiguously from byte 0
        expected = pattern_beat(cur_ident, cur_length, cur_beat);
        for (int b = 0; b < CELL_BYTES; b++) mask[b*8+:8] = {8{tkeep[b]}};
        if ((tdata & mask) != (expected & mask)) cur_mismatch = 1'b1;
        if ((tkeep & (tkeep + 1'b1)) != '0 || (!tlast && !(&tkeep))) cur_keep_error = 1'b1;
        cur_count = cur_count + 16'($countones(tkeep));
        bytes_delivered <= bytes_delivered + 64'($countones(tkeep));

        if (tlast) begin
          in_packet <= 1'b0;
          packets_delivered <= packets_delivered + 32'd1;
          record <= {cur_keep_error, cur_mismatch, tuser, cur_user, cur_count, cur_ident, 1'b1};
        end else begin
          in_packet <= 1'b1;
          ident <= cur_ident;
          length <= cur_length;
          first_user <= cur_user;
          count <= cur_count;
          beat <= cur_beat + 6'd1;
          mismatch <= cur_mismatch;
          keep_error <= cur_keep_error;
        end
      end
    end
  end

endmodule
