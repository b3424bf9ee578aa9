// Control cell stream (status, credit, reachability)

interface afa_ctl_if;
  import afa_pkg::*;

  logic valid;
  logic ready;
  afa_header_t header;
  logic [CTRL_PAYLOAD_W-1:0] payload;
  logic [LINK_W-1:0] link;  // arrival link, or the link a reachability cell must take

  modport source(output valid, output header, output payload, output link, input ready);
  modport sink(input valid, input header, input payload, input link, output ready);
endinterface
