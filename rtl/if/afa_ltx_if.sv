// Transmit handshake between afa_spray and one link

interface afa_ltx_if;
  // Cell of the shared buses for this link, slot reserved beforehand
  logic data_valid;
  logic ctrl_valid;

  // Transmit state
  logic slot_release;  // a queued cell has left, one slot is free again
  logic up;
  logic ctrl_ready;  // control cell buffer free

  modport spray(
      output data_valid,
      output ctrl_valid,
      input slot_release,
      input up,
      input ctrl_ready
  );
  modport link(
      input data_valid,
      input ctrl_valid,
      output slot_release,
      output up,
      output ctrl_ready
  );
  modport monitor(input up);
endinterface
