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

  // A multicast walk pops the head cell and reports its buffer rather than sending it. A command
  // with by_buffer sends or frees the given buffer and leaves the queue alone unless it also walks.
  logic                     walk;
  logic                     by_buffer;
  logic        [IBUF_W-1:0] buffer;
  logic                     walked;
  logic        [IBUF_W-1:0] walked_buffer;
  logic                     walked_eop;

  modport source(
      output valid,
      output op,
      output mcast,
      output voq,
      output link,
      output walk,
      output by_buffer,
      output buffer,
      input ready,
      input flushed,
      input walked,
      input walked_buffer,
      input walked_eop
  );
  modport sink(
      input valid,
      input op,
      input mcast,
      input voq,
      input link,
      input walk,
      input by_buffer,
      input buffer,
      output ready,
      output flushed,
      output walked,
      output walked_buffer,
      output walked_eop
  );
endinterface
