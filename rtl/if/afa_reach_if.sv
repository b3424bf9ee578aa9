// Reachability from afa_reach

interface afa_reach_if;
  import afa_pkg::*;

  logic [255:0][MAX_LINKS-1:0] link_mask;  // links that reach each destination
  logic [255:0]                reachable;  // a reaching link is up and active

  modport keeper(output link_mask, output reachable);
  modport user(input link_mask, input reachable);
endinterface
