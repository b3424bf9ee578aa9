// Reachability from afa_reach

interface afa_reach_if;
  logic [255:0] reachable;  // a reaching link is up and active

  modport keeper(output reachable);
  modport user(input reachable);
endinterface
