// Ingress cell CRC-32

module afa_pkt_in_crc
  import afa_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cell_valid,
    input  logic           [CELL_W-1:0] cell_data,
    input  afa_cell_meta_t              cell_meta,
    output logic                        out_valid,
    output logic           [CELL_W-1:0] out_data,
    output afa_cell_meta_t              out_meta
);

  localparam int unsigned MAX_SHIFT_WORDS = CELL_WORDS - MIN_CELL_WORDS;

  typedef logic [MAX_SHIFT_WORDS:0][31:0][31:0] shift_table_t;
  typedef logic [CELL_WORDS:0][31:0] init_table_t;

  // Advance the CRC register by one zero bit
  function automatic logic [31:0] zero_step(input logic [31:0] state);
    return state[0] ? ((state >> 1) ^ CRC32_POLY) : (state >> 1);
  endfunction

  // Undo one zero-bit step, bit 31 of the result of a step is the bit shifted out
  function automatic logic [31:0] zero_unstep(input logic [31:0] state);
    logic [30:0] unfolded;
    unfolded = state[31] ? (state[30:0] ^ CRC32_POLY[30:0]) : state[30:0];
    return {unfolded, state[31]};
  endfunction

  // Build the mask of cell bits that feed one CRC bit over a whole 256-byte cell, initial value 0
  function automatic logic [CELL_W-1:0] cell_mask(input logic [4:0] crc_bit);
    logic [CELL_W-1:0] mask;
    logic [      31:0] column;
    column = CRC32_POLY;
    for (int position = CELL_W - 1; position >= 0; position--) begin
      mask[position] = column[crc_bit];
      column = zero_step(column);
    end
    return mask;
  endfunction

  // Build the matrices that remove k trailing zero words, one column per input bit
  function automatic shift_table_t shift_table();
    shift_table_t table_out;
    logic [31:0] column;
    for (int input_bit = 0; input_bit < 32; input_bit++) begin
      column = 32'd1 << input_bit;
      for (int words = 0; words <= MAX_SHIFT_WORDS; words++) begin
        table_out[words][input_bit] = column;
        for (int step = 0; step < WORD_W; step++) column = zero_unstep(column);
      end
    end
    return table_out;
  endfunction

  // Build the contribution of the all-ones initial value after n words
  function automatic init_table_t init_table();
    init_table_t table_out;
    logic [31:0] state;
    state = '1;
    for (int words = 0; words <= CELL_WORDS; words++) begin
      table_out[words] = state;
      for (int step = 0; step < WORD_W; step++) state = zero_step(state);
    end
    return table_out;
  endfunction

  localparam shift_table_t SHIFT_TABLE = shift_table();
  localparam init_table_t INIT_TABLE = init_table();

  // Take the raw CRC of the whole zero-padded cell, initial value 0
  logic           [      31:0] cell_crc;
  logic                        stage_valid;
  logic           [      31:0] stage_crc;
  logic           [       4:0] stage_words;
  logic           [CELL_W-1:0] stage_data;
  afa_cell_meta_t              stage_meta;

  for (genvar crc_bit = 0; crc_bit < 32; crc_bit++) begin : g_cell_crc
    localparam logic [CELL_W-1:0] MASK = cell_mask(5'(crc_bit));
    assign cell_crc[crc_bit] = ^(cell_data & MASK);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= 1'b0;
    else stage_valid <= cell_valid;
  end

  always_ff @(posedge clk) begin
    stage_crc   <= cell_crc;
    stage_words <= payload_words(cell_meta.length);
    stage_data  <= cell_data;
    stage_meta  <= cell_meta;
  end

  // Remove the zero words past the payload, add the initial value and invert
  logic [ 3:0] shift_words;
  logic [31:0] payload_crc;

  assign shift_words = 4'(5'(CELL_WORDS) - stage_words);

  always_comb begin
    payload_crc = INIT_TABLE[stage_words];
    for (int input_bit = 0; input_bit < 32; input_bit++) begin
      if (stage_crc[input_bit]) payload_crc ^= SHIFT_TABLE[shift_words][input_bit];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= stage_valid;
  end

  always_ff @(posedge clk) begin
    out_data       <= stage_data;
    out_meta       <= stage_meta;
    out_meta.crc32 <= ~payload_crc;
  end

endmodule
