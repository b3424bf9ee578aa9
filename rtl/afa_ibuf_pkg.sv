// Ingress buffer types

package afa_ibuf_pkg;
  import afa_pkg::*;

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned MC_QUEUES = 8;
  localparam int unsigned QUEUE_W = VOQ_W + 1;
  localparam int unsigned TOTAL_W = IBUF_W + 2;
  localparam int unsigned WORD_DATA_W = 64;
  localparam int unsigned WORD_CODE_W = 72;
  localparam int unsigned DATA_WORDS = CELL_W / WORD_DATA_W;
  localparam int unsigned META_WORDS = 2;
  localparam int unsigned ROW_WORDS = DATA_WORDS + META_WORDS;
  localparam int unsigned ROW_W = ROW_WORDS * WORD_CODE_W;

  // Least admission reserve
  localparam int unsigned READY_MARGIN = 8;
  // Admission counts every cell of the earlier packets as taken, so a maximum packet admitted
  // at the reserve places its 35 cells before the last and still finds READY_MARGIN free.
  localparam int unsigned RESERVE_MIN = MAX_PKT_CELLS - 1 + READY_MARGIN;

  // One cell of a lane, as held in head, tail and next-pointer entries
  typedef struct packed {
    logic              eop;
    logic [IBUF_W-1:0] buffer;
  } afa_ibuf_link_t;

  localparam int unsigned ENTRY_W = $bits(afa_ibuf_link_t);
  localparam int unsigned ENTRY_CODE_W = ENTRY_W + 6;

  // Cumulative cell and packet counts of one queue
  typedef struct packed {
    logic [TOTAL_W-1:0] cells;
    logic [TOTAL_W-1:0] packets;
  } afa_ibuf_count_t;

  // Last-cell buffers of the latest packets, by packet count modulo the lookahead
  typedef struct packed {
    afa_ibuf_count_t                       count;
    logic [COUNT_W-1:0]                    enqueued;
    logic [HEAD_LOOKAHEAD-1:0][IBUF_W-1:0] ends;
  } afa_ibuf_enq_state_t;

  typedef struct packed {
    logic           valid;
    afa_ibuf_link_t entry;
  } afa_ibuf_head_t;

  // Packet announced when it comes within the lookahead of the head
  typedef struct packed {
    logic [PKT_UNITS_W-1:0] pkt_units;
    logic [MC_GROUP_W-1:0]  mc_group;
  } afa_ibuf_packet_t;

  // Enqueue commit as seen by the dequeue pipeline
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue_id;
    logic [TOTAL_W-1:0] index;
    logic [TOTAL_W-1:0] packets;
    logic [LANE_W-1:0]  lane;
    logic               to_empty;
    afa_ibuf_link_t     entry;
  } afa_ibuf_enq_commit_t;

  // Dequeue commit as seen by the enqueue pipeline
  typedef struct packed {
    logic               valid;
    logic [QUEUE_W-1:0] queue_id;
    afa_ibuf_count_t    count;
  } afa_ibuf_deq_commit_t;

  // Head table write from the end of the dequeue pipeline
  typedef struct packed {
    logic               valid;
    logic               flush;
    logic [QUEUE_W-1:0] queue_id;
    logic [LANE_W-1:0]  lane;
    afa_ibuf_head_t     head;
  } afa_ibuf_head_write_t;

  // Lanes of a flushed queue for the free path
  typedef struct packed {
    afa_ibuf_link_t [LANES-1:0]    head;
    logic [LANES-1:0][TOTAL_W-1:0] cells;
  } afa_ibuf_flush_t;

endpackage
