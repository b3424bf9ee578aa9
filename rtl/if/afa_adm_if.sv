// Ingress admission query

interface afa_adm_if;
  import afa_pkg::*;

  // Query issued at a packet's first beat, answered ADM_LATENCY cycles later
  logic              query_valid;
  logic              query_mcast;
  logic [ VOQ_W-1:0] query_voq;
  logic              answer_valid;
  logic              answer_over_limit;

  // Free buffers against RESERVE, as levels
  logic              free_low;
  logic [IBUF_W-1:0] free_spare;

  modport requester(
      output query_valid,
      output query_mcast,
      output query_voq,
      input answer_valid,
      input answer_over_limit,
      input free_low,
      input free_spare
  );
  modport responder(
      input query_valid,
      input query_mcast,
      input query_voq,
      output answer_valid,
      output answer_over_limit,
      output free_low,
      output free_spare
  );
endinterface
