// Egress buffer types

package afa_ebuf_pkg;
  import afa_pkg::*;

  localparam int unsigned CELLS_W = 6;
  localparam int unsigned DATA_BANKS = 4;
  localparam int unsigned BANK_W = $clog2(DATA_BANKS);
  localparam int unsigned ECC_WORDS = CELL_W / 64;
  localparam int unsigned CODE_W = ECC_WORDS * 72;
  localparam int unsigned STAGE_ROWS = 128;
  localparam int unsigned STAGE_W = $clog2(STAGE_ROWS);
  localparam int unsigned EARLY_ROWS = MAX_PKT_CELLS;
  localparam int unsigned EARLY_SLOTS = 3;
  localparam int unsigned SLOT_W = $clog2(EARLY_SLOTS);
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_ROWS + EARLY_SLOTS * EARLY_ROWS);
  localparam int unsigned OPEN_W = CONTEXT_W + 1;
  localparam int unsigned PACKETS_IN_FLIGHT = 8;
  localparam int unsigned POINTER_CODE_W = EBUF_W + 6;

  // Admission by flow credit, in units
  localparam int unsigned POLICE_W = 16;
  localparam int unsigned POLICE_START_DEFAULT = 2 * MAX_PKT_UNITS;
  typedef logic [POLICE_W-1:0] afa_police_units_t;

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

  // Packet whose cells sit in the staging buffer, early ones in the early rows
  typedef struct packed {
    afa_ebuf_packet_t   packet;
    logic [CELLS_W-1:0] rows;
    logic               bad;
    logic               early;
    logic [SLOT_W-1:0]  slot;
  } afa_ebuf_commit_t;

  // What a release did to the open packet of its context
  typedef struct packed {
    logic [OPEN_W-1:0]  open_index;
    logic [EBUF_W-1:0]  buffer;
    logic [EBUF_W-1:0]  head;
    logic [CELLS_W-1:0] index;
    logic               last;
    logic               drop;
  } afa_ebuf_link_t;

endpackage
