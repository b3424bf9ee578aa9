// Small flop FIFO with the head always visible

module afa_ebuf_fifo #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    parameter  bit          THROUGH = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,
    output logic               valid,
    output logic [  WIDTH-1:0] rdata,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] entry;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] read_index;

  logic empty;
  logic pass;
  logic store;
  logic take;

  // An empty FIFO built with THROUGH hands the pushed entry straight to the reader
  assign empty = count == '0;
  assign pass  = THROUGH && empty && push && pop;
  assign store = push && !pass;
  assign take  = pop && !pass;
  assign valid = !empty || (THROUGH && push);
  assign rdata = (THROUGH && empty) ? wdata : entry[read_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (store) write_index <= (write_index == INDEX_W'(DEPTH - 1)) ? '0 : write_index + 1'b1;
      if (take) read_index <= (read_index == INDEX_W'(DEPTH - 1)) ? '0 : read_index + 1'b1;
      count <= count + COUNT_W'(store) - COUNT_W'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (store) entry[write_index] <= wdata;
  end

endmodule
