// SECDED decoder

module afa_secded_dec #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned HAMMING_W = hamming_bits(DATA_W),
    localparam int unsigned CODE_W = DATA_W + HAMMING_W + 1
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              corrected,
    output logic              uncorrectable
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

  logic [   DATA_W-1:0] received;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity_error;

  assign received = code[DATA_W-1:0];
  assign parity_error = ^code;

  // Recompute the Hamming bits and compare
  for (genvar k = 0; k < HAMMING_W; k++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(k);
    assign syndrome[k] = ^(received & MASK) ^ code[DATA_W+k];
  end

  // Flip the data bit the syndrome points at
  for (genvar i = 0; i < DATA_W; i++) begin : g_correct
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(data_position(i));
    assign data[i] = received[i] ^ (parity_error && syndrome == POSITION);
  end

  // An odd error count is a single error, an even nonzero syndrome is a double error
  assign corrected = parity_error;
  assign uncorrectable = !parity_error && syndrome != '0;

endmodule
