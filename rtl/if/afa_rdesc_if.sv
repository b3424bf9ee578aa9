// Stored cell descriptors from afa_ebuf to afa_reorder

interface afa_rdesc_if;
  import afa_pkg::*;

  logic                      valid;
  logic                      ready;
  logic         [EBUF_W-1:0] buffer;
  afa_rx_meta_t              meta;

  modport source(output valid, output buffer, output meta, input ready);
  modport sink(input valid, input buffer, input meta, output ready);
endinterface
