// Egress data banks

module afa_ebuf_data
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned BANK_DEPTH = SZ.ebufs / DATA_BANKS,
    localparam int unsigned INDEX_W = $clog2(BANK_DEPTH)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  afa_inject_t                            inject,
    input  logic                                   write,
    input  logic        [ BANK_W-1:0]              write_bank,
    input  logic        [INDEX_W-1:0]              write_index,
    input  logic        [ CELL_W-1:0]              write_data,
    input  logic        [        1:0]              read,
    input  logic        [        1:0][ BANK_W-1:0] read_bank,
    input  logic        [        1:0][INDEX_W-1:0] read_index,
    output logic        [        1:0][ CODE_W-1:0] read_code
);

  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] stored_code;
  logic [DATA_BANKS-1:0][CODE_W-1:0] bank_rdata;
  logic [1:0][BANK_W-1:0] last_read_bank;
  logic inject_pending;
  logic inject_double;

  // Encode each 64-bit word
  for (genvar w = 0; w < ECC_WORDS; w++) begin : g_encode
    afa_secded_enc u_encode (
        .data(write_data[64*w+:64]),
        .code(write_code[72*w+:72])
    );
  end

  // Corrupt the next write after an arm pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pending <= 1'b0;
      inject_double  <= 1'b0;
    end else if (inject.arm && inject.target == INJECT_EBUF_DATA) begin
      inject_pending <= 1'b1;
      inject_double  <= inject.double_bit;
    end else if (write) begin
      inject_pending <= 1'b0;
    end
  end

  always_comb begin
    stored_code = write_code;
    if (inject_pending) begin
      stored_code[0] = ~write_code[0];
      if (inject_double) stored_code[1] = ~write_code[1];
    end
  end

  // Banks, the write and the two reads of a cycle always take different banks
  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_bank
    logic bank_write;
    logic bank_read_second;
    logic [INDEX_W-1:0] bank_addr;

    assign bank_write = write && write_bank == BANK_W'(b);
    assign bank_read_second = read[1] && read_bank[1] == BANK_W'(b);
    assign bank_addr = bank_write ? write_index : bank_read_second ? read_index[1] : read_index[0];

    afa_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_W)
    ) u_bank (
        .clk   (clk),
        .enable(bank_write || bank_read_second || (read[0] && read_bank[0] == BANK_W'(b))),
        .write (bank_write),
        .addr  (bank_addr),
        .wdata (stored_code),
        .rdata (bank_rdata[b])
    );
  end

  for (genvar r = 0; r < 2; r++) begin : g_port
    always_ff @(posedge clk) begin
      if (read[r]) last_read_bank[r] <= read_bank[r];
    end

    assign read_code[r] = bank_rdata[last_read_bank[r]];
  end

endmodule
