// Egress data banks

module afa_ebuf_data
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned BANK_DEPTH = SZ.ebufs / 2,
    localparam int unsigned INDEX_W = $clog2(BANK_DEPTH)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  afa_inject_t               inject,
    input  logic                      write,
    input  logic                      write_bank,
    input  logic        [INDEX_W-1:0] write_index,
    input  logic        [ CELL_W-1:0] write_data,
    input  logic                      read,
    input  logic                      read_bank,
    input  logic        [INDEX_W-1:0] read_index,
    output logic        [ CODE_W-1:0] read_code
);

  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] stored_code;
  logic [1:0][CODE_W-1:0] bank_rdata;
  logic last_read_bank;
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

  // Banks, a write never meets a read in the same bank
  for (genvar b = 0; b < 2; b++) begin : g_bank
    afa_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODE_W)
    ) u_bank (
        .clk   (clk),
        .enable((write && write_bank == 1'(b)) || (read && read_bank == 1'(b))),
        .write (write && write_bank == 1'(b)),
        .addr  ((write && write_bank == 1'(b)) ? write_index : read_index),
        .wdata (stored_code),
        .rdata (bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    if (read) last_read_bank <= read_bank;
  end

  assign read_code = bank_rdata[last_read_bank];

endmodule
