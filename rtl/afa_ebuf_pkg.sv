// Egress buffer types

package afa_ebuf_pkg;
  import afa_pkg::*;

  localparam int unsigned CELLS_W = 6;
  localparam int unsigned ECC_WORDS = CELL_W / 64;
  localparam int unsigned CODE_W = ECC_WORDS * 72;
  localparam int unsigned STAGE_ROWS = 128;
  localparam int unsigned STAGE_W = $clog2(STAGE_ROWS);
  localparam int unsigned PACKETS_IN_FLIGHT = 8;
  localparam int unsigned POINTER_CODE_W = EBUF_W + 6;

  // Multicast releases name their reassembly entry in the low bits of context_id
  localparam int unsigned MC_CONTEXTS = 32;

  // Complete packet as queued for output
  typedef struct packed {
    logic [EBUF_W-1:0]     head;
    logic [CELLS_W-1:0]    cells;
    logic [LEN_W-1:0]      last_length;
    logic [OFFSET_W-1:0]   offset2;
    logic [OFFSET_W-1:0]   offset3;
    logic [ADAPTER_W-1:0]  source;
    logic [CLASS_W-1:0]    tclass;
    logic                  mcast;
    logic [MC_GROUP_W-1:0] mc_group;
    logic [PORT_W-1:0]     port;
  } afa_ebuf_packet_t;

  // Buffer chain to be freed without output
  typedef struct packed {
    logic [EBUF_W-1:0]  head;
    logic [CELLS_W-1:0] cells;
  } afa_ebuf_chain_t;

  // Packet whose cells sit in the staging buffer
  typedef struct packed {
    afa_ebuf_packet_t   packet;
    logic [CELLS_W-1:0] rows;
    logic               bad;
  } afa_ebuf_commit_t;

endpackage
