// Two-port RAM wrapper, one read and one write port

module afa_ram_1r1w #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 64,
    // What a read returns when it meets a write of the same address (NONE, WRITE_FIRST, DISCARD)
    parameter  string       COLLISION = "NONE",
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              read,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              write,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  localparam bit WRITE_FIRST = COLLISION == "WRITE_FIRST";

  logic collide;

  assign collide = read && write && (raddr == waddr);

`ifdef SYNTHESIS
  // Arrays above the flow's memory limit go to macros. So do arrays of at least 64 words and
  // 1,024 bits, because a macro then takes far less area than the flops and their read mux.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned SMALL_MACRO_DEPTH = 64;
  localparam int unsigned SMALL_MACRO_BITS = 1024;
  localparam bit USE_MACRO = ((DEPTH * WIDTH) > MACRO_MIN_BITS)
      || ((DEPTH >= SMALL_MACRO_DEPTH) && ((DEPTH * WIDTH) >= SMALL_MACRO_BITS));
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Tile onto 128x64 register files
    localparam int unsigned MACRO_DEPTH = 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 7;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W-1:0] read_row_now;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic read_done;
    logic forwarded;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] held_word;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_padded;

    assign wdata_padded = (COLUMNS * MACRO_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign read_row_now = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row    = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_row
      assign read_row_now = '0;
      assign write_row    = '0;
    end

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      read_done <= read;
      forwarded <= WRITE_FIRST && collide;
      if (read) read_row <= read_row_now;
    end

    // Hold the last word read. The macro output is undefined after a cycle without a read, and
    // callers rely on rdata staying put as the behavioural model keeps it. A forwarded write takes
    // the place of the word read, because the macro output is undefined after a collision.
    assign read_word = WIDTH'(row_data[read_row]);

    always_ff @(posedge clk) begin
      if (WRITE_FIRST && collide) held_word <= wdata;
      else if (read_done && !forwarded) held_word <= read_word;
    end

    assign rdata = (read_done && !forwarded) ? read_word : held_word;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (read && (read_row_now == ROW_W'(r))),
            .raddr_in (MACRO_ADDR_W'(raddr)),
            .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (write && (write_row == ROW_W'(r))),
            .waddr_in (MACRO_ADDR_W'(waddr)),
            .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_word;

    // Return a word the caller cannot mistake for the stored one after a discarded collision, so
    // a test fails if it uses that word. Synthesized flops return the old word.
`ifdef SYNTHESIS
    assign read_word = mem[raddr];
`else
    assign read_word = (COLLISION == "DISCARD" && collide) ? ~mem[raddr] : mem[raddr];
`endif

    // Read data is registered
    always_ff @(posedge clk) begin
      if (write) mem[waddr] <= wdata;
      if (read) rdata <= (WRITE_FIRST && collide) ? wdata : read_word;
    end
  end

endmodule
