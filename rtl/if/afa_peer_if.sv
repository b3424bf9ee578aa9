// Source and epoch of every good received cell, and the per-peer state

interface afa_peer_if;
  import afa_pkg::*;

  logic                                   seen_valid;
  logic [ADAPTER_W-1:0]                   seen_source;
  logic                                   seen_epoch;

  logic [        255:0][GENERATION_W-1:0] generation;
  logic [        255:0]                   epoch;

  modport observer(output seen_valid, output seen_source, output seen_epoch);
  modport keeper(
      input seen_valid,
      input seen_source,
      input seen_epoch,
      output generation,
      output epoch
  );
  modport user(input generation, input epoch);
endinterface
