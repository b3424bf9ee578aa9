// Receive control queue

module afa_rxarb_queue #(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned LANES   = 2,
    localparam int unsigned SLOT_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [  LANES-1:0]            in_valid,
    input  logic [  LANES-1:0][WIDTH-1:0] in_data,
    output logic                          out_valid,
    input  logic                          out_ready,
    output logic [  WIDTH-1:0]            out_data,
    output logic [  LANES-1:0]            dropped,
    output logic [LEVEL_W-1:0]            level
);

  logic [DEPTH-1:0][ WIDTH-1:0] entries;
  logic [ SLOT_W:0]             write_pointer;
  logic [ SLOT_W:0]             read_pointer;
  logic [ SLOT_W:0]             stored;
  logic [LANES-1:0]             accept;
  logic [LANES-1:0][SLOT_W-1:0] slot;
  logic [ SLOT_W:0]             accepted;
  logic                         load;

  // Cells held, the one at the output included
  assign stored = write_pointer - read_pointer;
  assign level  = LEVEL_W'(stored) + LEVEL_W'(out_valid);

  // Take cells in lane order while room is left, and drop the rest
  always_comb begin
    accepted = '0;
    accept   = '0;
    dropped  = '0;
    slot     = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (in_valid[lane]) begin
        if ((LEVEL_W + 1)'(level) + (LEVEL_W + 1)'(accepted) < (LEVEL_W + 1)'(DEPTH)) begin
          accept[lane] = 1'b1;
          slot[lane]   = SLOT_W'(write_pointer + accepted);
          accepted     = accepted + 1'b1;
        end else begin
          dropped[lane] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (accept[lane]) entries[slot[lane]] <= in_data[lane];
    end
  end

  // Move the oldest cell to the output register
  assign load = (stored != '0) && (!out_valid || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      out_valid     <= 1'b0;
    end else begin
      write_pointer <= write_pointer + accepted;
      if (load) begin
        read_pointer <= read_pointer + 1'b1;
        out_valid    <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) out_data <= entries[read_pointer[SLOT_W-1:0]];
  end

endmodule
