// Cells from afa_spray to every link transmitter

interface afa_txcell_if;
  import afa_pkg::*;

  // Data lane, one link a cycle
  afa_header_t                      data_header;
  logic        [        CELL_W-1:0] data_payload;

  // Control lane, never the data lane's link in the same cycle
  afa_header_t                      ctrl_header;
  logic        [CTRL_PAYLOAD_W-1:0] ctrl_payload;

  modport source(output data_header, output data_payload, output ctrl_header, output ctrl_payload);
  modport sink(input data_header, input data_payload, input ctrl_header, input ctrl_payload);
endinterface
