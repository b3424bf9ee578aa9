// Grants of the credit scheduler, by source

interface afa_grant_if;
  import afa_pkg::*;

  logic                 valid;
  logic [ADAPTER_W-1:0] adapter;
  logic [          5:0] amount;

  modport source(output valid, output adapter, output amount);
  modport sink(input valid, input adapter, input amount);
endinterface
