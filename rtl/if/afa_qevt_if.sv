// Enqueue events from afa_ibuf

interface afa_qevt_if;
  import afa_pkg::*;

  logic                   valid;
  logic                   mcast;
  logic [      VOQ_W-1:0] voq;
  logic                   sop;
  logic                   eop;
  logic [            2:0] cell_units;  // ceil(cell bytes / 64)
  logic [PKT_UNITS_W-1:0] pkt_units;  // eop only
  logic [    COUNT_W-1:0] enqueued;  // new cumulative E, unicast only
  // Unicast eop only, the packet is within the lookahead of its head and is never announced
  logic                   ahead;

  modport source(
      output valid,
      output mcast,
      output voq,
      output sop,
      output eop,
      output cell_units,
      output pkt_units,
      output enqueued,
      output ahead
  );
  modport sink(
      input valid,
      input mcast,
      input voq,
      input sop,
      input eop,
      input cell_units,
      input pkt_units,
      input enqueued,
      input ahead
  );
endinterface
