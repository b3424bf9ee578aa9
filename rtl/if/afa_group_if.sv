// VOQ group attributes and forfeit requests from afa_req

interface afa_group_if;
  import afa_pkg::*;

  logic [      255:0]                valid;
  logic [      255:0][ADAPTER_W-1:0] dest;
  logic                              forfeit_valid;  // give back the credit of forfeit_voq beyond E
  logic [  VOQ_W-1:0]                forfeit_voq;
  logic [COUNT_W-1:0]                forfeit_enqueued;  // E read for the dormant visit

  modport keeper(
      output valid,
      output dest,
      output forfeit_valid,
      output forfeit_voq,
      output forfeit_enqueued
  );
  modport user(
      input valid,
      input dest,
      input forfeit_valid,
      input forfeit_voq,
      input forfeit_enqueued
  );
endinterface
