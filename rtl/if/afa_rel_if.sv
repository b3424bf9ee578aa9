// Release decisions from afa_reorder to afa_ebuf

interface afa_rel_if;
  import afa_pkg::*;


  logic                         valid;
  logic                         ready;
  afa_rel_op_e                  op;
  logic                         has_buffer;
  logic         [   EBUF_W-1:0] buffer;
  logic         [CONTEXT_W-1:0] context_id;
  afa_rx_meta_t                 meta;

  modport source(
      output valid,
      output op,
      output has_buffer,
      output buffer,
      output context_id,
      output meta,
      input ready
  );
  modport sink(
      input valid,
      input op,
      input has_buffer,
      input buffer,
      input context_id,
      input meta,
      output ready
  );
endinterface
