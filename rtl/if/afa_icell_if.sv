// Dequeued cells from afa_ibuf to afa_spray

interface afa_icell_if;
  import afa_pkg::*;

  // No ready: the link slot was reserved at pick time
  logic                        valid;
  logic           [CELL_W-1:0] data;
  afa_cell_meta_t              meta;
  logic           [LINK_W-1:0] link;

  modport source(output valid, output data, output meta, output link);
  modport sink(input valid, input data, input meta, input link);
endinterface
