// Received whole cells from the links to the receive arbiter

interface afa_lrx_if;
  import afa_pkg::*;

  logic        [MAX_LINKS-1:0]                     valid;
  logic        [MAX_LINKS-1:0]                     ready;
  afa_header_t [MAX_LINKS-1:0]                     header;
  logic        [MAX_LINKS-1:0][        CELL_W-1:0] payload;

  // Control cells, beside the data cells
  logic        [MAX_LINKS-1:0]                     ctrl_valid;
  logic        [MAX_LINKS-1:0]                     ctrl_ready;
  afa_header_t [MAX_LINKS-1:0]                     ctrl_header;
  logic        [MAX_LINKS-1:0][CTRL_PAYLOAD_W-1:0] ctrl_payload;

  // Force XOFF on every link, for a full reorder stash or egress buffer
  logic                                            hold;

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
