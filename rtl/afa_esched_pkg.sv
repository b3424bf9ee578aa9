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

  // Flow state, with the last two credit checkpoints for the resend rule
  typedef struct packed {
    logic [COUNT_W-1:0]   requested;
    logic [COUNT_W-1:0]   granted;
    logic [SESSION_W-1:0] session;
    logic [COUNT_W-1:0]   older_granted;
    logic [TIME_W-1:0]    older_time;
    logic [COUNT_W-1:0]   newer_granted;
    logic [TIME_W-1:0]    newer_time;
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

  // Record the G just sent, and keep the previous one once it is a refresh period old
  function automatic afa_flow_state_t record_send(
      input afa_flow_state_t state, input logic [TIME_W-1:0] now, input logic promote);
    afa_flow_state_t next;
    next = state;
    if (promote) begin
      next.older_granted = state.newer_granted;
      next.older_time    = state.newer_time;
    end
    next.newer_granted = state.granted;
    next.newer_time    = now;
    return next;
  endfunction

endpackage
