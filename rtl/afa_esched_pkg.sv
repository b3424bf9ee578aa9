// Egress credit scheduler types

package afa_esched_pkg;
  import afa_pkg::*;

  localparam int unsigned STAMP_W = 16;
  localparam int unsigned TRIP_W = 8;
  localparam int unsigned BANKS = 8;
  localparam int unsigned IDLE_W = 32;
  localparam int unsigned CELL_QUEUE_DEPTH = 8;
  localparam int unsigned STATUS_QUEUE_DEPTH = 8;
  localparam int unsigned RESEND_QUEUE_DEPTH = 4;

  // A port earns four cut tokens a credit and holds at most eight
  localparam int unsigned CUT_TOKEN_SHIFT = 2;
  localparam int unsigned CUT_TOKENS_MAX = 8;
  localparam int unsigned TOKEN_W = $clog2(CUT_TOKENS_MAX + 1);

  // A status charge is clamped to 65,535 units, which is exact because any charge above 32,768
  // units takes a balance of at most two credits to its floor of -1,024 credits
  localparam int unsigned CHARGE_W = 16;

  // Time is counted in eighths of a refresh period
  localparam int unsigned STEPS_PER_REFRESH = 8;
  localparam logic [STAMP_W-1:0] RESEND_FLOOR = STAMP_W'(STEPS_PER_REFRESH);
  localparam logic [STAMP_W-1:0] RESEND_WAIT_DEFAULT = STAMP_W'(9 * STEPS_PER_REFRESH);

  // Flow table entry in the layout of the FLOW register above its valid bit
  typedef struct packed {
    logic [CLASS_W-1:0]   tclass;
    logic [PORT_W-1:0]    port;
    logic [VOQ_W-1:0]     voq;
    logic [ADAPTER_W-1:0] source;
  } afa_flow_config_t;

  // Flow state, with the oldest credit not yet shown by a status (the probe)
  typedef struct packed {
    logic [COUNT_W-1:0]   requested;
    logic [COUNT_W-1:0]   granted;
    logic [SESSION_W-1:0] session;
    logic                 armed;
    logic [COUNT_W-1:0]   probe;
    logic [STAMP_W-1:0]   probe_time;
    logic [STAMP_W-1:0]   grant_time;
  } afa_flow_state_t;

  // Status cell as the intake queue holds it
  typedef struct packed {
    logic [ADAPTER_W-1:0]          source;
    logic [SESSION_W-1:0]          session;
    logic [FLOW_W-1:0]             first_flow;
    afa_status_entry_t [BANKS-1:0] entry;
  } afa_status_cell_t;

  // Credit entries for one source
  typedef struct packed {
    logic [ADAPTER_W-1:0]          source;
    logic [SESSION_W-1:0]          session;
    logic [BANKS-1:0]              valid;
    logic [BANKS-1:0][VOQ_W-1:0]   voq;
    logic [BANKS-1:0][COUNT_W-1:0] granted;
  } afa_credit_bundle_t;

  // Idle credit held by a flow: G - R + one maximum packet while G is ahead of R
  function automatic logic [IDLE_W-1:0] idle_of(input logic [COUNT_W-1:0] requested,
                                                input logic [COUNT_W-1:0] granted);
    if (count_newer(granted, requested)) begin
      return IDLE_W'(granted - requested) + IDLE_W'(MAX_PKT_UNITS);
    end
    return '0;
  endfunction

endpackage
