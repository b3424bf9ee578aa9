// Received whole cells from one link to the receive arbiter

interface afa_lrx_if;
  import afa_pkg::*;

  logic                             valid;
  logic                             ready;
  afa_header_t                      header;
  logic        [        CELL_W-1:0] payload;

  // Control cells, beside the data cells
  logic                             ctrl_valid;
  logic                             ctrl_ready;
  afa_header_t                      ctrl_header;
  logic        [CTRL_PAYLOAD_W-1:0] ctrl_payload;

  // Force XOFF, for a full reorder stash or egress buffer
  logic                             hold;

  modport link(
      output valid,
      output header,
      output payload,
      input ready,
      output ctrl_valid,
      output ctrl_header,
      output ctrl_payload,
      input ctrl_ready,
      input hold
  );
  modport arbiter(
      input valid,
      input header,
      input payload,
      output ready,
      input ctrl_valid,
      input ctrl_header,
      input ctrl_payload,
      output ctrl_ready,
      output hold
  );
endinterface
