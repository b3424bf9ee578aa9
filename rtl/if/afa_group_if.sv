// VOQ group attributes from afa_req

interface afa_group_if;
  import afa_pkg::*;

  logic [255:0]                valid;
  logic [255:0][ADAPTER_W-1:0] dest;

  modport keeper(output valid, output dest);
  modport user(input valid, input dest);
endinterface
