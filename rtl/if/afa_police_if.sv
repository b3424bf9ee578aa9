// Credit events of the flow table for the egress admission

interface afa_police_if;
  import afa_pkg::*;

  localparam int unsigned BANKS = 8;

  logic                             grant;
  logic [   FLOW_W-1:0]             grant_flow;
  logic [          5:0]             grant_units;
  logic [    BANKS-1:0]             adopt;
  logic [    BANKS-1:0][FLOW_W-1:0] adopt_flow;
  logic                             config_write;
  logic [   FLOW_W-1:0]             config_flow;
  logic                             config_valid;
  logic [ADAPTER_W-1:0]             config_source;
  logic [   PORT_W-1:0]             config_port;
  logic [  CLASS_W-1:0]             config_class;

  modport source(
      output grant,
      output grant_flow,
      output grant_units,
      output adopt,
      output adopt_flow,
      output config_write,
      output config_flow,
      output config_valid,
      output config_source,
      output config_port,
      output config_class
  );
  modport sink(
      input grant,
      input grant_flow,
      input grant_units,
      input adopt,
      input adopt_flow,
      input config_write,
      input config_flow,
      input config_valid,
      input config_source,
      input config_port,
      input config_class
  );
endinterface
