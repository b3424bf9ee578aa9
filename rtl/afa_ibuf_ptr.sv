// Ingress next-pointer RAM, two copies

module afa_ibuf_ptr
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter  int unsigned BUFFERS = 512,
    localparam int unsigned ADDR_W  = $clog2(BUFFERS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  afa_inject_t                 inject,
    input  logic                        write,
    input  logic           [ADDR_W-1:0] waddr,
    input  afa_ibuf_link_t              wdata,
    input  logic                        read,
    input  logic           [ADDR_W-1:0] raddr,
    output afa_ibuf_link_t              rdata,
    output logic                        corrected,
    output logic                        repaired,
    output logic                        lost
);

  logic [ENTRY_CODE_W-1:0] write_code;
  logic [1:0][ENTRY_CODE_W-1:0] stored_code;
  logic [1:0][ENTRY_CODE_W-1:0] read_code;
  afa_ibuf_link_t [1:0] read_entry;
  logic [1:0] copy_corrected;
  logic [1:0] copy_uncorrectable;
  logic [1:0] inject_pending;
  logic inject_double;

  afa_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_encode (
      .data(wdata),
      .code(write_code)
  );

  // Hold an injection for the armed copy until the next write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pending <= '0;
      inject_double  <= 1'b0;
    end else if (inject.arm && inject.target == INJECT_IBUF_PTR_A) begin
      inject_pending <= 2'b01;
      inject_double  <= inject.double_bit;
    end else if (inject.arm && inject.target == INJECT_IBUF_PTR_B) begin
      inject_pending <= 2'b10;
      inject_double  <= inject.double_bit;
    end else if (write) begin
      inject_pending <= '0;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    // Flip buffer bit 0, and bit 1 for a double error
    always_comb begin
      stored_code[c] = write_code;
      if (inject_pending[c]) begin
        stored_code[c][0] = ~write_code[0];
        if (inject_double) stored_code[c][1] = ~write_code[1];
      end
    end

    afa_ram_1r1w #(
        .DEPTH(BUFFERS),
        .WIDTH(ENTRY_CODE_W)
    ) u_copy (
        .clk  (clk),
        .read (read),
        .raddr(raddr),
        .rdata(read_code[c]),
        .write(write),
        .waddr(waddr),
        .wdata(stored_code[c])
    );

    afa_secded_dec #(
        .DATA_W(ENTRY_W)
    ) u_decode (
        .code         (read_code[c]),
        .data         (read_entry[c]),
        .corrected    (copy_corrected[c]),
        .uncorrectable(copy_uncorrectable[c])
    );
  end

  // Take copy A unless it is uncorrectable
  assign rdata = copy_uncorrectable[0] ? read_entry[1] : read_entry[0];
  assign corrected = |copy_corrected;
  assign repaired = copy_uncorrectable[0] ^ copy_uncorrectable[1];
  assign lost = &copy_uncorrectable;

endmodule
