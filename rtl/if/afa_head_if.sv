// Head packet announcements from afa_ibuf

interface afa_head_if;
  import afa_pkg::*;

  // A complete packet is within the lookahead of its queue head
  logic                   valid;
  logic                   mcast;
  logic [      VOQ_W-1:0] voq;
  logic [PKT_UNITS_W-1:0] pkt_units;
  logic [ MC_GROUP_W-1:0] mc_group;
  // Complete packets of the queue before this one, counted from reset
  logic [PKT_COUNT_W-1:0] number;

  modport source(
      output valid,
      output mcast,
      output voq,
      output pkt_units,
      output mc_group,
      output number
  );
  modport sink(input valid, input mcast, input voq, input pkt_units, input mc_group, input number);
endinterface
