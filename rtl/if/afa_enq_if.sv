// Ingress cell enqueue

interface afa_enq_if;
  import afa_pkg::*;

  logic                        valid;
  logic                        ready;
  logic           [CELL_W-1:0] data;
  afa_cell_meta_t              meta;

  modport source(output valid, output data, output meta, input ready);
  modport sink(input valid, input data, input meta, output ready);
endinterface
