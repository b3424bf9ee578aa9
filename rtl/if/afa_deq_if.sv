// Dequeue commands to afa_ibuf

interface afa_deq_if;
  import afa_pkg::*;


  logic                     valid;
  logic                     ready;
  afa_deq_op_e              op;
  logic                     mcast;
  logic        [ VOQ_W-1:0] voq;
  logic        [LINK_W-1:0] link;
  // Flush done, in the cycle after the enqueue event of its last cell
  logic                     flushed;

  modport source(
      output valid,
      output op,
      output mcast,
      output voq,
      output link,
      input ready,
      input flushed
  );
  modport sink(
      input valid,
      input op,
      input mcast,
      input voq,
      input link,
      output ready,
      output flushed
  );
endinterface
