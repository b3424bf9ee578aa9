// Received data cells into afa_ebuf, and the mesh loopback lane

interface afa_rxcell_if;
  import afa_pkg::*;

  logic                     valid;
  logic                     ready;
  afa_header_t              header;
  logic        [CELL_W-1:0] payload;

  modport source(output valid, output header, output payload, input ready);
  modport sink(input valid, input header, input payload, output ready);
endinterface
