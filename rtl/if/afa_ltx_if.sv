// Cell hand-off from afa_spray to the link transmitters

interface afa_ltx_if;
  import afa_pkg::*;

  // Data lane, one link a cycle, slot reserved beforehand
  logic        [     MAX_LINKS-1:0] data_valid;
  afa_header_t                      data_header;
  logic        [        CELL_W-1:0] data_payload;

  // Control lane, never the data lane's link in the same cycle
  logic        [     MAX_LINKS-1:0] ctrl_valid;
  afa_header_t                      ctrl_header;
  logic        [CTRL_PAYLOAD_W-1:0] ctrl_payload;

  // Transmit state per link
  logic        [     MAX_LINKS-1:0] slot_release;  // a queued cell has left, one slot is free again
  logic        [     MAX_LINKS-1:0] up;
  logic        [     MAX_LINKS-1:0] ctrl_ready;  // control cell buffer free

  modport spray(
      output data_valid,
      output data_header,
      output data_payload,
      output ctrl_valid,
      output ctrl_header,
      output ctrl_payload,
      input slot_release,
      input up,
      input ctrl_ready
  );
  modport link(
      input data_valid,
      input data_header,
      input data_payload,
      input ctrl_valid,
      input ctrl_header,
      input ctrl_payload,
      output slot_release,
      output up,
      output ctrl_ready
  );
  modport monitor(input up);
endinterface
