// SECDED encoder

module afa_secded_enc #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned HAMMING_W = hamming_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  // Smallest r with 2^r >= data bits + r + 1
  function automatic int unsigned hamming_bits(input int unsigned width);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits;
  endfunction

  // Codeword position of data bit i, skipping the powers of two
  function automatic int unsigned data_position(input int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    while (count <= index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  // Data bits covered by check bit k
  function automatic logic [DATA_W-1:0] check_mask(input int unsigned k);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) mask[i] = ((data_position(i) >> k) & 1) != 0;
    return mask;
  endfunction

  logic [HAMMING_W-1:0] hamming;

  // Compute the Hamming bits
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(k);
    assign hamming[k] = ^(data & MASK);
  end

  // Append the overall parity bit
  assign code = {^{data, hamming}, hamming, data};

endmodule
