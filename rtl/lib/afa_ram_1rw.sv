// Single-port RAM wrapper

module afa_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned SPLIT_DEPTH = 2048;

`ifdef SYNTHESIS
  // Arrays above the flow's memory limit go to macros. So do arrays of at least 64 words and
  // 1,024 bits, because a macro then takes far less area than the flops and their read mux.
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned SMALL_MACRO_DEPTH = 64;
  localparam int unsigned SMALL_MACRO_BITS = 1024;
  localparam bit USE_MACRO = ((DEPTH * WIDTH) > MACRO_MIN_BITS)
      || ((DEPTH >= SMALL_MACRO_DEPTH) && ((DEPTH * WIDTH) >= SMALL_MACRO_BITS));

  // Split a wide array past 2,048 rows that is not a multiple of 2,048. The multiple goes on
  // 2048 x 39 tiles and the rest on 256 x 256, so the read mux has few macro rows to select from.
  localparam bit SPLIT = USE_MACRO && (WIDTH > 64) && (DEPTH > SPLIT_DEPTH)
      && ((DEPTH % SPLIT_DEPTH) != 0);
`else
  localparam bit USE_MACRO = 1'b0;
  localparam bit SPLIT = 1'b0;
`endif

  if (SPLIT) begin : g_split
    localparam int unsigned LOW_DEPTH = (DEPTH / SPLIT_DEPTH) * SPLIT_DEPTH;
    localparam int unsigned HIGH_DEPTH = DEPTH - LOW_DEPTH;
    localparam int unsigned LOW_ADDR_W = $clog2(LOW_DEPTH);
    localparam int unsigned HIGH_ADDR_W = (HIGH_DEPTH > 1) ? $clog2(HIGH_DEPTH) : 1;

    logic high;
    logic read_high;
    logic [ADDR_W-1:0] high_addr;
    logic [WIDTH-1:0] low_rdata;
    logic [WIDTH-1:0] high_rdata;

    assign high = addr >= ADDR_W'(LOW_DEPTH);
    assign high_addr = addr - ADDR_W'(LOW_DEPTH);

    // Remember which part answers the read
    always_ff @(posedge clk) begin
      if (enable && !write) read_high <= high;
    end

    assign rdata = read_high ? high_rdata : low_rdata;

    afa_ram_1rw #(
        .DEPTH(LOW_DEPTH),
        .WIDTH(WIDTH)
    ) u_low (
        .clk   (clk),
        .enable(enable && !high),
        .write (write),
        .addr  (LOW_ADDR_W'(addr)),
        .wdata (wdata),
        .rdata (low_rdata)
    );

    afa_ram_1rw #(
        .DEPTH(HIGH_DEPTH),
        .WIDTH(WIDTH)
    ) u_high (
        .clk   (clk),
        .enable(enable && high),
        .write (write),
        .addr  (HIGH_ADDR_W'(high_addr)),
        .wdata (wdata),
        .rdata (high_rdata)
    );
  end else if (USE_MACRO) begin : g_macro
    // Pick the macro shape that wastes least for this aspect ratio. A wide array whose depth is a
    // multiple of 2,048 also goes on 2048 x 39 tiles, which store as many bits per area as
    // 256 x 256 and leave an eighth of the macro rows for the read mux to select from.
    localparam bit WIDE = WIDTH > 64;
    localparam bit DEEP = (DEPTH >= 2048) && (!WIDE || ((DEPTH % 2048) == 0));
    localparam int unsigned MACRO_DEPTH = DEEP ? 2048 : 256;
    localparam int unsigned MACRO_WIDTH = DEEP ? 39 : (WIDE ? 256 : 32);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_padded;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic read_done;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] held_word;

    assign wdata_padded = (COLUMNS * MACRO_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_row
      assign row = '0;
    end

    assign macro_addr = MACRO_ADDR_W'(addr);

    // Remember which row answers the read
    always_ff @(posedge clk) begin
      read_done <= enable && !write;
      if (enable && !write) read_row <= row;
    end

    // Hold the last word read. The macro output changes on a write and is undefined after an idle
    // cycle, and callers rely on rdata staying put as the behavioural model keeps it.
    assign read_word = WIDTH'(row_data[read_row]);

    always_ff @(posedge clk) begin
      if (read_done) held_word <= read_word;
    end

    assign rdata = read_done ? read_word : held_word;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic select;

        assign select = enable && (row == ROW_W'(r));

        if (WIDE && !DEEP) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (DEEP) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (write),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_model
    // Model the macro: one access a cycle, read data registered
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
