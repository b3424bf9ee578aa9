// Egress next and skip pointer RAMs, two copies each

module afa_ebuf_ptr
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL,
    localparam int unsigned ADDR_W = $clog2(SZ.ebufs)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  afa_inject_t              inject,
    input  logic                     write,
    input  logic        [EBUF_W-1:0] waddr,
    input  logic        [EBUF_W-1:0] wdata,
    input  logic                     skip_write,
    input  logic        [EBUF_W-1:0] skip_waddr,
    input  logic                     read,
    input  logic        [EBUF_W-1:0] raddr,
    output logic        [EBUF_W-1:0] next,
    output logic                     corrected,
    output logic                     broken,
    output logic        [EBUF_W-1:0] skip,
    output logic                     skip_corrected,
    output logic                     skip_broken
);

  logic [POINTER_CODE_W-1:0] write_code;
  logic [1:0][POINTER_CODE_W-1:0] stored_code;
  logic [1:0][POINTER_CODE_W-1:0] read_code;
  logic [1:0][EBUF_W-1:0] read_word;
  logic [1:0][POINTER_CODE_W-1:0] skip_code;
  logic [1:0][EBUF_W-1:0] skip_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // A correction in copy B matters only when copy A failed, which is counted already
  logic [1:0] copy_corrected;
  logic [1:0] skip_copy_corrected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] copy_uncorrectable;
  logic [1:0] skip_copy_uncorrectable;
  logic [1:0] inject_pending;
  logic inject_double;

  afa_secded_enc #(
      .DATA_W(EBUF_W)
  ) u_encode (
      .data(wdata),
      .code(write_code)
  );

  // Corrupt the next write of the armed copy, and the skip pointer written beside it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pending <= '0;
      inject_double  <= 1'b0;
    end else if (inject.arm && inject.target == INJECT_EBUF_PTR_A) begin
      inject_pending <= 2'b01;
      inject_double  <= inject.double_bit;
    end else if (inject.arm && inject.target == INJECT_EBUF_PTR_B) begin
      inject_pending <= 2'b10;
      inject_double  <= inject.double_bit;
    end else if (write) begin
      inject_pending <= '0;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    always_comb begin
      stored_code[c] = write_code;
      if (inject_pending[c]) begin
        stored_code[c][0] = ~write_code[0];
        if (inject_double) stored_code[c][1] = ~write_code[1];
      end
    end

    afa_ram_1r1w #(
        .DEPTH(SZ.ebufs),
        .WIDTH(POINTER_CODE_W)
    ) u_copy (
        .clk  (clk),
        .read (read),
        .raddr(raddr[ADDR_W-1:0]),
        .rdata(read_code[c]),
        .write(write),
        .waddr(waddr[ADDR_W-1:0]),
        .wdata(stored_code[c])
    );

    afa_secded_dec #(
        .DATA_W(EBUF_W)
    ) u_decode (
        .code         (read_code[c]),
        .data         (read_word[c]),
        .corrected    (copy_corrected[c]),
        .uncorrectable(copy_uncorrectable[c])
    );

    // Skip pointers name the buffer two places ahead and share the encoder, because the
    // release writes the same buffer number to both
    afa_ram_1r1w #(
        .DEPTH(SZ.ebufs),
        .WIDTH(POINTER_CODE_W)
    ) u_skip_copy (
        .clk  (clk),
        .read (read),
        .raddr(raddr[ADDR_W-1:0]),
        .rdata(skip_code[c]),
        .write(skip_write),
        .waddr(skip_waddr[ADDR_W-1:0]),
        .wdata(stored_code[c])
    );

    afa_secded_dec #(
        .DATA_W(EBUF_W)
    ) u_skip_decode (
        .code         (skip_code[c]),
        .data         (skip_word[c]),
        .corrected    (skip_copy_corrected[c]),
        .uncorrectable(skip_copy_uncorrectable[c])
    );
  end

  // Take copy A unless it is uncorrectable, then repair from copy B
  assign next = copy_uncorrectable[0] ? read_word[1] : read_word[0];
  assign corrected = copy_corrected[0] || copy_uncorrectable[0];
  assign broken = copy_uncorrectable[0] && copy_uncorrectable[1];

  assign skip = skip_copy_uncorrectable[0] ? skip_word[1] : skip_word[0];
  assign skip_corrected = skip_copy_corrected[0] || skip_copy_uncorrectable[0];
  assign skip_broken = skip_copy_uncorrectable[0] && skip_copy_uncorrectable[1];

endmodule
