// Egress admission by source credit

module afa_ebuf_police
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic             clk,
    input  logic             rst_n,
           afa_rel_if.sink   upstream,
           afa_rel_if.source downstream,
           afa_grant_if.sink grant,
    input  afa_allowance_t   allowance,
    output logic             police_drop
);

  localparam int unsigned SOURCES = SZ.adapters;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned CONTEXTS = SZ.contexts;
  localparam int unsigned CONTEXT_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned BALANCE_W = ALLOWANCE_W + 2;
  localparam int unsigned SUM_W = BALANCE_W + 1;
  localparam int unsigned UNITS_W = 6;

  // Credit not yet used is kept up to the whole buffer, debt down to twice the widest allowance
  localparam logic signed [BALANCE_W-1:0] CEILING = BALANCE_W'(SZ.ebufs * CELL_BYTES / UNIT_BYTES);
  localparam logic signed [BALANCE_W-1:0] FLOOR = -(BALANCE_W'(2) << ALLOWANCE_W);

  logic signed [BALANCE_W-1:0] balance[SOURCES];
  logic [SOURCES-1:0] over;
  logic [CONTEXTS-1:0] refused;

  logic accept;
  logic policed;
  logic [SOURCE_W-1:0] source;
  logic [CONTEXT_INDEX_W-1:0] context_index;
  logic refuse;
  logic debit;

  logic debit_valid;
  logic [SOURCE_W-1:0] debit_source;
  logic [UNITS_W-1:0] debit_units;
  logic credit_valid;
  logic [SOURCE_W-1:0] credit_source;
  logic [UNITS_W-1:0] credit_units;

  // Classify the release
  assign accept = upstream.valid && downstream.ready;
  assign source = SOURCE_W'(upstream.meta.source);
  assign context_index = CONTEXT_INDEX_W'(upstream.context_id);
  assign policed = upstream.op == REL_DELIVER && !upstream.meta.mcast &&
      32'(upstream.meta.source) < SOURCES && 32'(upstream.context_id) < CONTEXTS;
  assign refuse = policed && upstream.meta.sop && over[source];
  assign debit = policed && !refuse && (upstream.meta.sop || !refused[context_index]);

  // Turn a refused start into an abort, which frees the cell and any packet left open
  assign downstream.valid = upstream.valid;
  assign downstream.op = refuse ? REL_ABORT : upstream.op;
  assign downstream.has_buffer = upstream.has_buffer || refuse;
  assign downstream.buffer = upstream.buffer;
  assign downstream.context_id = upstream.context_id;
  assign downstream.meta = upstream.meta;
  assign upstream.ready = downstream.ready;

  // Mark the contexts whose packet was refused, so that its later cells cost nothing
  always_ff @(posedge clk) begin
    if (!rst_n) refused <= '0;
    else if (accept && policed && upstream.meta.sop) refused[context_index] <= refuse;
  end

  // Register both events ahead of the table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debit_valid  <= 1'b0;
      credit_valid <= 1'b0;
      police_drop  <= 1'b0;
    end else begin
      debit_valid  <= accept && debit;
      credit_valid <= grant.valid && 32'(grant.adapter) < SOURCES;
      police_drop  <= accept && refuse;
    end
  end

  always_ff @(posedge clk) begin
    debit_source <= source;
    debit_units <= UNITS_W'((10'(upstream.meta.length) + 10'(UNIT_BYTES - 1)) >> $clog2(
        UNIT_BYTES
    ));
    credit_source <= SOURCE_W'(grant.adapter);
    credit_units <= grant.amount;
  end

  // Update each source in its own adder and clamp to the table's range
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    logic signed [SUM_W-1:0] sum;

    always_comb begin
      sum = SUM_W'(balance[s]);
      if (credit_valid && credit_source == SOURCE_W'(s)) sum = sum + SUM_W'(credit_units);
      if (debit_valid && debit_source == SOURCE_W'(s)) sum = sum - SUM_W'(debit_units);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        balance[s] <= '0;
        over[s]    <= 1'b0;
      end else begin
        if (sum > $signed(SUM_W'(CEILING))) balance[s] <= CEILING;
        else if (sum < $signed(SUM_W'(FLOOR))) balance[s] <= FLOOR;
        else balance[s] <= BALANCE_W'(sum);
        over[s] <= balance[s] < -$signed(BALANCE_W'(allowance));
      end
    end
  end

endmodule
