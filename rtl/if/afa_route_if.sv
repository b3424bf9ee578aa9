// Destinations reached over one link, from afa_reach

interface afa_route_if;
  logic [255:0] dests;  // the link's reachability row

  modport keeper(output dests);
  modport user(input dests);
endinterface
