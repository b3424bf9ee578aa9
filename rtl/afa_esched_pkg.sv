// Egress credit scheduler types

package afa_esched_pkg;
  import afa_pkg::*;

  localparam int unsigned TIME_W = COUNT_W;
  localparam int unsigned BANKS = 8;
  localparam int unsigned IDLE_W = 32;

  // Flow table entry in the layout of the FLOW register above its valid bit
  typedef struct packed {
    logic [CLASS_W-1:0]   tclass;
    logic [PORT_W-1:0]    port;
    logic [VOQ_W-1:0]     voq;
    logic [ADAPTER_W-1:0] source;
  } afa_flow_config_t;

  // Flow state, with G as it stood at the start of the last three ticks for the resend rule
  typedef struct packed {
    logic [COUNT_W-1:0]   requested;
    logic [COUNT_W-1:0]   granted;
    logic [SESSION_W-1:0] session;
    logic [TIME_W-1:0]    tick;
    logic [COUNT_W-1:0]   granted_at_tick;
    logic [COUNT_W-1:0]   granted_at_previous;
    logic [COUNT_W-1:0]   granted_at_earlier;
  } afa_flow_state_t;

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

  // Move the tick checkpoints to the current tick, G has not changed since the stored tick
  function automatic afa_flow_state_t roll_ticks(input afa_flow_state_t state,
                                                 input logic [TIME_W-1:0] tick);
    afa_flow_state_t next;
    logic [TIME_W-1:0] elapsed;
    next = state;
    elapsed = tick - state.tick;
    if (elapsed >= TIME_W'(3)) begin
      next.granted_at_tick     = state.granted;
      next.granted_at_previous = state.granted;
      next.granted_at_earlier  = state.granted;
    end else if (elapsed == TIME_W'(2)) begin
      next.granted_at_tick     = state.granted;
      next.granted_at_previous = state.granted;
      next.granted_at_earlier  = state.granted_at_tick;
    end else if (elapsed == TIME_W'(1)) begin
      next.granted_at_tick     = state.granted;
      next.granted_at_previous = state.granted_at_tick;
      next.granted_at_earlier  = state.granted_at_previous;
    end
    next.tick = tick;
    return next;
  endfunction

endpackage
