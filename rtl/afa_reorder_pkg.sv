// Reorder engine types

package afa_reorder_pkg;
  import afa_pkg::*;

  localparam int unsigned LOOKUP_WIDTH = 4;
  localparam int unsigned REORDER_SLICES = 2;
  localparam int unsigned SEQ_HI_W = SEQ_W - 2;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned TIME_W = 21;
  localparam int unsigned HELD_W = 13;
  // Multicast packets of one source leave on many links at once, so many can be open here. The
  // egress buffer keeps one open packet per entry and must match (afa_ebuf_pkg::MC_CONTEXTS).
  localparam int unsigned MC_ENTRIES = 32;
  localparam int unsigned MC_INDEX_W = 5;
  localparam int unsigned MC_TAG_W = 10;
  localparam int unsigned MC_CELL_W = 6;
  localparam int unsigned OOW_W = 3;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned SLOT_W = 5;

  // Held-cell maps of a context, one bit per block of 16 sequence numbers of the window. The
  // proofs take blocks of 256, which keeps the state of the maps small for the solver.
`ifdef FORMAL
  localparam int unsigned BLOCK_W = 8;
`else
  localparam int unsigned BLOCK_W = 4;
`endif
  localparam int unsigned MAP_BITS = REORDER_WINDOW >> BLOCK_W;
  localparam int unsigned MAP_INDEX_W = $clog2(MAP_BITS);

  // Held descriptor, unicast only, so source and class come from the context
  typedef struct packed {
    logic                 valid;
    logic [CONTEXT_W-1:0] context_id;
    logic [SEQ_HI_W-1:0]  seq_hi;
    logic [TAG_W-1:0]     tag;
    logic [EBUF_W-1:0]    buffer;
    logic [PORT_W-1:0]    port;
    logic                 epoch;
    logic                 sop;
    logic                 eop;
    logic                 poison;
    logic                 start;       // held past every other held cell, not next to the highest
    logic [LEN_W-1:0]     length;
    logic [OFFSET_W-1:0]  offset2;
    logic [OFFSET_W-1:0]  offset3;
    logic [TIME_W-1:0]    stamp;
  } afa_held_t;

  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_GATHER = 2'd1,
    MODE_RUN    = 2'd2
  } afa_ctx_mode_e;

  typedef enum logic [1:0] {
    TIMER_NONE = 2'd0,
    TIMER_GAP  = 2'd1,
    TIMER_OPEN = 2'd2,
    TIMER_SKEW = 2'd3
  } afa_timer_kind_e;

  // Per-context state in the context RAM
  typedef struct packed {
    afa_ctx_mode_e           mode;
    logic [GENERATION_W-1:0] generation;
    logic [TAG_W-1:0]        tag;
    logic [TAGS-1:0]         purging;        // tags whose purge walk is running
    logic [SEQ_W-1:0]        expected;       // gather reference seq while gathering
    logic                    open;           // cells up to the next sop are dropped while clear
    logic [HELD_W-1:0]       held;
    logic                    next_known;
    logic [SEQ_W-1:0]        next_held;      // lowest held seq while gathering
    logic [SEQ_W-1:0]        far_held;       // highest held seq
    logic [SEQ_W-1:0]        far_run;        // first seq of the held run ending at far_held
    logic [TIME_W-1:0]       far_stamp;      // oldest arrival in the far run
    logic                    mid_valid;      // every seq from mid_run to mid_held is held
    logic [SEQ_W-1:0]        mid_run;
    logic [SEQ_W-1:0]        mid_held;
    logic [TIME_W-1:0]       mid_stamp;      // oldest arrival in the mid run
    logic                    lapsed;         // gap timed out before its first held cell was found
    logic                    oldest_known;   // stamp is the arrival of a held cell
    logic                    sop_known;
    logic [SEQ_W-1:0]        first_sop;
    logic                    walking;
    logic [SEQ_W-1:0]        walk_pos;
    logic [OOW_W-1:0]        out_of_window;
    logic [TIME_W-1:0]       stamp;
    logic [MAP_BITS-1:0]     held_map;       // blocks with a held cell
    logic [MAP_BITS-1:0]     start_map;      // blocks with a held run start
    logic                    last_run;       // the last decision kept the tag and ran
    logic [MAP_INDEX_W-1:0]  last_block;     // block of the expected cell before it
  } afa_ctx_t;

  typedef struct packed {
    afa_timer_kind_e   kind;
    logic [TIME_W-1:0] stamp;
  } afa_timer_t;

  // Age tests of one stamp, true once the stamp is as old as the timeout
  typedef struct packed {
    logic gap;
    logic open;
    logic skew;
  } afa_age_t;

  // Age tests of the stamps of a context, taken a cycle before the decision that reads them
  typedef struct packed {
    afa_age_t stamp;
    afa_age_t far_stamp;
    afa_age_t mid_stamp;
    logic     mid_older;  // the mid stamp is older than the far stamp
  } afa_ctx_age_t;

  typedef enum logic [2:0] {
    OP_ARRIVE   = 3'd0,
    OP_SCAN     = 3'd1,
    OP_PURGE    = 3'd2,
    OP_TIMER    = 3'd3,
    OP_MCAST    = 3'd4,
    OP_MC_TIMER = 3'd5
  } afa_op_kind_e;

  // One operation through the engine
  typedef struct packed {
    afa_op_kind_e         kind;
    logic [CONTEXT_W-1:0] context_id;
    logic [SEQ_W-1:0]     pos;         // arrival seq or first looked-up seq
    logic [SEQ_W-1:0]     limit;       // end of a purge walk
    logic [TAG_W-1:0]     tag;         // tag a purge removes
    logic [HELD_W-1:0]    remaining;   // entries a purge still has to find
    logic                 scan;        // arrival that also carries the scan at pos
    logic [1:0]           scan_lanes;  // lookup lanes the carried scan may use
    logic                 search;      // scan looks for the first held cell past a gap
    logic [EBUF_W-1:0]    buffer;
    afa_rx_meta_t         meta;
  } afa_op_t;

  typedef struct packed {
    afa_rel_op_e          op;
    logic                 has_buffer;
    logic [EBUF_W-1:0]    buffer;
    logic [CONTEXT_W-1:0] context_id;
    afa_rx_meta_t         meta;
  } afa_release_t;

  // Outcome of one decision. Lane i releases looked-up cell i, after an abort if its abort bit is
  // set, and the tail abort follows every lane.
  typedef struct packed {
    afa_ctx_t                ctx;
    logic                    ctx_write;
    logic [LOOKUP_WIDTH-1:0] lane_valid;
    logic [LOOKUP_WIDTH-1:0] lane_deliver;
    logic [LOOKUP_WIDTH-1:0] lane_abort;
    logic                    tail_abort;
    logic [LOOKUP_WIDTH-1:0] remove;
    logic                    insert;
    afa_held_t               insert_entry;
    logic                    follow_valid;
    afa_op_t                 follow_op;
    logic                    follow_at_walk;      // follow-on starts at the walk of ctx
    logic                    follow_at_end;
    logic                    count_duplicate;
    logic                    count_gap_timeout;
    logic                    count_open_timeout;
    logic                    count_resync;
  } afa_decision_t;

  // Where a looked-up descriptor was found
  typedef struct packed {
    logic              found;
    logic              in_stash;
    logic              half;
    logic [WAY_W-1:0]  way;
    logic [SLOT_W-1:0] stash_slot;
    afa_held_t         entry;
  } afa_hit_t;

  // Engine slice of a context, the parity of its number, so that one class from many sources and
  // many classes from one source both spread over the slices
  function automatic logic slice_of(input logic [CONTEXT_W-1:0] context_id);
    return ^context_id;
  endfunction

  // Block of the held-cell maps that holds a sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  // The block is the middle of the sequence number
  function automatic logic [MAP_INDEX_W-1:0] block_of(input logic [SEQ_W-1:0] seq);
    return seq[BLOCK_W+:MAP_INDEX_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Test the age of a time stamp, modulo the time base
  function automatic logic elapsed(input logic [TIME_W-1:0] stamp,
                                   input logic [TIME_W-1:0] time_now,
                                   input logic [TIME_W-1:0] limit);
    logic [TIME_W-1:0] age;
    age = time_now - stamp;
    return age >= limit;
  endfunction

  // Test a stamp against every timeout
  function automatic afa_age_t age_of(
      input logic [TIME_W-1:0] stamp, input logic [TIME_W-1:0] time_now,
      input logic [15:0] gap_timeout, input logic [19:0] open_timeout,
      input logic [15:0] skew_hold);
    afa_age_t age;
    age.gap  = elapsed(stamp, time_now, TIME_W'(gap_timeout));
    age.open = elapsed(stamp, time_now, TIME_W'(open_timeout));
    age.skew = elapsed(stamp, time_now, TIME_W'(skew_hold));
    return age;
  endfunction

  // Test every stamp of a context
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stamps of the context are read
  function automatic afa_ctx_age_t ctx_age_of(
      input afa_ctx_t state, input logic [TIME_W-1:0] time_now, input logic [15:0] gap_timeout,
      input logic [19:0] open_timeout, input logic [15:0] skew_hold);
    afa_ctx_age_t age;
    age.stamp = age_of(state.stamp, time_now, gap_timeout, open_timeout, skew_hold);
    age.far_stamp = age_of(state.far_stamp, time_now, gap_timeout, open_timeout, skew_hold);
    age.mid_stamp = age_of(state.mid_stamp, time_now, gap_timeout, open_timeout, skew_hold);
    age.mid_older = (time_now - state.mid_stamp) > (time_now - state.far_stamp);
    return age;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
