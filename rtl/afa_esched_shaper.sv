// Port credit shapers

module afa_esched_shaper
  import afa_esched_pkg::CHARGE_W;
  import afa_esched_pkg::CUT_TOKEN_SHIFT;
  import afa_esched_pkg::CUT_TOKENS_MAX;
  import afa_esched_pkg::TOKEN_W;
#(
    parameter  int unsigned PORTS  = 32,
    parameter  int unsigned LANES  = 8,
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            running,
    input  logic [ PORTS-1:0][        15:0] rate,
    input  logic [ PORTS-1:0]               port_full,
    input  logic                            consume,
    input  logic [PORT_W-1:0]               consume_port,
    input  logic                            refund_valid,
    input  logic [PORT_W-1:0]               refund_port,
    input  logic [       5:0]               refund_units,
    input  logic [ LANES-1:0]               charge_valid,
    input  logic [ LANES-1:0][  PORT_W-1:0] charge_port,
    input  logic [ LANES-1:0][CHARGE_W-1:0] charge_units,
    input  logic                            return_valid,
    input  logic [PORT_W-1:0]               return_port,
    input  logic [       5:0]               return_bytes,
    input  logic                            cut_take,
    input  logic [PORT_W-1:0]               cut_port,
    input  logic                            hold,
    output logic [ PORTS-1:0]               credit,
    output logic [ PORTS-1:0][ TOKEN_W-1:0] cut_tokens
);

  // The balance counts 1/65,536 of a credit, 2,048 steps a unit and 32 a byte
  localparam int unsigned LEVEL_W = 32;
  localparam int unsigned SUM_W = $clog2(((1 << CHARGE_W) - 1) * LANES + 1);
  localparam logic signed [LEVEL_W-1:0] ONE_CREDIT = LEVEL_W'(65536);
  localparam logic signed [LEVEL_W-1:0] NONE = '0;

  // Two credits at most, so a port whose flows are idle builds no burst. The floor only stops a
  // wrap after an adoption has restored far more idle credit than any budget allows, and it
  // leaves room below for one cycle's changes.
  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = LEVEL_W'(2 * 65536);
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = -LEVEL_W'(1 << 26);
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned EARN_W = PHASE_W + CUT_TOKEN_SHIFT + 1;
  localparam int unsigned TOKEN_SUM_W = TOKEN_W + CUT_TOKEN_SHIFT + 2;

  function automatic logic signed [LEVEL_W-1:0] clamp(input logic signed [LEVEL_W-1:0] value);
    if (value > LEVEL_MAX) return LEVEL_MAX;
    if (value < LEVEL_MIN) return LEVEL_MIN;
    return value;
  endfunction

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [SUM_W-1:0] lane_sum;
    logic [SUM_W-1:0] charge_sum;
    logic signed [LEVEL_W-1:0] refund_steps;
    logic signed [LEVEL_W-1:0] return_steps;
    logic signed [LEVEL_W-1:0] adjust;
    logic signed [LEVEL_W-1:0] level;
    logic signed [LEVEL_W-1:0] rate_steps;
    logic signed [LEVEL_W-1:0] base;
    logic [1:0][1:0][LEVEL_W-1:0] outcome;
    logic earn;
    logic spend;
    logic [PHASE_W-1:0] phase;
    logic [EARN_W-1:0] phase_sum;
    logic [EARN_W-PHASE_W-1:0] token_gain;
    logic token_earn;
    logic token_take;
    logic [TOKEN_SUM_W-1:0] token_sum;
    logic waiting;

    // Add up the status charges of the port
    always_comb begin
      lane_sum = '0;
      for (int l = 0; l < LANES; l++) begin
        if (charge_valid[l] && charge_port[l] == PORT_W'(p)) lane_sum += SUM_W'(charge_units[l]);
      end
    end

    assign refund_steps = (refund_valid && refund_port == PORT_W'(p)) ? $signed(
        LEVEL_W'({refund_units, 11'd0})
    ) : NONE;
    // A full port takes no returns, so its balance never grows while it is held back
    assign return_steps = (return_valid && return_port == PORT_W'(p) && !port_full[p]) ? $signed(
        LEVEL_W'({return_bytes, 5'd0})
    ) : NONE;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        charge_sum <= '0;
        adjust <= '0;
      end else begin
        charge_sum <= lane_sum;
        adjust <= refund_steps + return_steps - $signed(LEVEL_W'({charge_sum, 11'd0}));
      end
    end

    // Earn, spend and adjust the balance
    assign earn = running && !port_full[p];
    assign spend = consume && consume_port == PORT_W'(p);
    // Keep every term signed, so the balance is sign-extended below zero
    assign rate_steps = $signed(LEVEL_W'({1'b0, rate[p]}));
    assign base = level + adjust;

    // Work out the clamped balance for every choice of earn and spend, and let those two only
    // select one. port_full is an input and the spend comes late from the 32-port pick, so
    // neither can also pass through the adder and the clamp.
    for (genvar e = 0; e < 2; e++) begin : g_earn
      for (genvar s = 0; s < 2; s++) begin : g_spend
        assign outcome[e][s] = clamp(
            base + (e != 0 ? rate_steps : NONE) - (s != 0 ? ONE_CREDIT : NONE)
        );
      end
    end

    // A port that held a cut grant makes no pick until it holds a token again, a token earned
    // while the hold was in flight included. Picking at a full balance instead would bounce the
    // held flows every few cycles and take the pick from other ports.
    assign credit[p] = level >= ONE_CREDIT && (!waiting || cut_tokens[p] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n || !running) level <= '0;
      else level <= outcome[earn][spend];
    end

    // Earn cut tokens at four times the credit rate
    assign phase_sum = EARN_W'(phase) + (EARN_W'(rate[p]) << CUT_TOKEN_SHIFT);
    assign token_gain = earn ? phase_sum[EARN_W-1:PHASE_W] : '0;
    assign token_earn = token_gain != '0;
    assign token_take = cut_take && cut_port == PORT_W'(p);
    assign token_sum = TOKEN_SUM_W'(cut_tokens[p]) + TOKEN_SUM_W'(token_gain) -
        TOKEN_SUM_W'(token_take && cut_tokens[p] != '0);

    always_ff @(posedge clk) begin
      if (!rst_n || !running) phase <= '0;
      else if (earn) phase <= phase_sum[PHASE_W-1:0];
    end

    // Keep the tokens while the port is stopped, so a cut grant decided as it stops still finds
    // its token
    always_ff @(posedge clk) begin
      if (!rst_n) cut_tokens[p] <= '0;
      else if (token_sum > TOKEN_SUM_W'(CUT_TOKENS_MAX)) cut_tokens[p] <= TOKEN_W'(CUT_TOKENS_MAX);
      else cut_tokens[p] <= TOKEN_W'(token_sum);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !running) waiting <= 1'b0;
      else if (token_earn) waiting <= 1'b0;
      else if (hold && cut_port == PORT_W'(p)) waiting <= 1'b1;
    end
  end

endmodule
