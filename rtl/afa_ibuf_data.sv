// Ingress buffer data banks

module afa_ibuf_data
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter  int unsigned ROWS   = 256,
    localparam int unsigned ROW_AW = $clog2(ROWS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  afa_inject_t                 inject,
    input  logic                        write,
    input  logic                        write_bank,
    input  logic           [ROW_AW-1:0] write_row,
    input  logic           [CELL_W-1:0] write_data,
    input  afa_cell_meta_t              write_meta,
    input  logic                        read,
    input  logic                        read_bank,
    input  logic           [ROW_AW-1:0] read_row,
    output logic           [CELL_W-1:0] read_data,
    output afa_cell_meta_t              read_meta,
    output logic                        read_corrected,
    output logic                        read_uncorrectable
);

  localparam int unsigned META_W = $bits(afa_cell_meta_t);

  logic [ROW_WORDS*WORD_DATA_W-1:0]            write_words;
  // The spare bits of the metadata words are stored and checked but carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_WORDS*WORD_DATA_W-1:0]            read_words;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [                ROW_W-1:0]            write_code;
  logic [                ROW_W-1:0]            stored_code;
  logic [                      1:0][ROW_W-1:0] bank_code;
  logic [                ROW_W-1:0]            read_code;
  logic [            ROW_WORDS-1:0]            word_corrected;
  logic [            ROW_WORDS-1:0]            word_uncorrectable;
  logic                                        last_read_bank;
  logic                                        inject_pending;
  logic                                        inject_double;

  assign write_words = {(META_WORDS * WORD_DATA_W)'(write_meta), write_data};

  // Encode every word of the row
  for (genvar w = 0; w < ROW_WORDS; w++) begin : g_encode
    afa_secded_enc u_encode (
        .data(write_words[WORD_DATA_W*w+:WORD_DATA_W]),
        .code(write_code[WORD_CODE_W*w+:WORD_CODE_W])
    );
  end

  // Hold an injection until the next write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pending <= 1'b0;
      inject_double  <= 1'b0;
    end else if (inject.arm && inject.target == INJECT_IBUF_DATA) begin
      inject_pending <= 1'b1;
      inject_double  <= inject.double_bit;
    end else if (write) begin
      inject_pending <= 1'b0;
    end
  end

  // Flip data bit 0, and bit 1 for a double error, of the first word
  always_comb begin
    stored_code = write_code;
    if (inject_pending) begin
      stored_code[0] = ~write_code[0];
      if (inject_double) stored_code[1] = ~write_code[1];
    end
  end

  // Banks, the write is steered away from the bank being read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    afa_ram_1rw #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_bank (
        .clk(clk),
        .enable((write && write_bank == 1'(b)) || (read && read_bank == 1'(b))),
        .write(write && write_bank == 1'(b)),
        .addr((write && write_bank == 1'(b)) ? write_row : read_row),
        .wdata(stored_code),
        .rdata(bank_code[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read) last_read_bank <= read_bank;
  end

  assign read_code = bank_code[last_read_bank];

  // Correct every word of the row read
  for (genvar w = 0; w < ROW_WORDS; w++) begin : g_decode
    afa_secded_dec u_decode (
        .code         (read_code[WORD_CODE_W*w+:WORD_CODE_W]),
        .data         (read_words[WORD_DATA_W*w+:WORD_DATA_W]),
        .corrected    (word_corrected[w]),
        .uncorrectable(word_uncorrectable[w])
    );
  end

  assign read_data = read_words[CELL_W-1:0];
  assign read_meta = read_words[CELL_W+:META_W];
  assign read_corrected = |word_corrected;
  assign read_uncorrectable = |word_uncorrectable;

endmodule
