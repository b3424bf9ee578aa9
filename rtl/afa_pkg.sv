// Aedicule-FA shared definitions

package afa_pkg;

  // Size set of one build
  typedef struct packed {
    int unsigned links;
    int unsigned adapters;
    int unsigned ports;
    int unsigned classes;
    int unsigned voqs;
    int unsigned ibufs;
    int unsigned ebufs;
    int unsigned contexts;
    int unsigned flows;
    int unsigned sysports;
    int unsigned reorder_sets;
    int unsigned reorder_ways;
    int unsigned stash_entries;
    int unsigned mc_groups;
    int unsigned rx_fifo_words;
  } afa_size_t;

  // Full-size build
  localparam afa_size_t SIZE_FULL = '{
      links: 24,
      adapters: 256,
      ports: 32,
      classes: 8,
      voqs: 2048,
      ibufs: 16384,
      ebufs: 6144,
      contexts: 2048,
      flows: 2048,
      sysports: 8192,
      reorder_sets: 1024,
      reorder_ways: 8,
      stash_entries: 16,
      mc_groups: 8192,
      rx_fifo_words: 256
  };

  // Reduced build for fast tests and layout
  localparam afa_size_t SIZE_SMALL = '{
      links: 8,
      adapters: 16,
      ports: 4,
      classes: 8,
      voqs: 128,
      ibufs: 512,
      ebufs: 2048,
      contexts: 128,
      flows: 128,
      sysports: 512,
      reorder_sets: 64,
      reorder_ways: 8,
      stash_entries: 8,
      mc_groups: 64,
      rx_fifo_words: 256
  };

  // Reduced build with fewer links, VOQs and flows, for the layout of the units that shrink with them
  localparam afa_size_t SIZE_LAYOUT = '{
      links: 2,
      adapters: 16,
      ports: 4,
      classes: 8,
      voqs: 64,
      ibufs: 512,
      ebufs: 2048,
      contexts: 128,
      flows: 64,
      sysports: 512,
      reorder_sets: 64,
      reorder_ways: 8,
      stash_entries: 8,
      mc_groups: 64,
      rx_fifo_words: 256
  };

  // Fixed field widths (full size, reduced builds use fewer values)
  localparam int unsigned MAX_LINKS = 24;
  localparam int unsigned LINK_W = 5;
  localparam int unsigned ADAPTER_W = 8;
  localparam int unsigned DEST_W = 13;
  localparam int unsigned PORT_W = 5;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned VOQ_W = 11;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned FLOW_W = 11;
  localparam int unsigned CONTEXT_W = 11;
  localparam int unsigned IBUF_W = 14;
  localparam int unsigned EBUF_W = 13;
  localparam int unsigned SYSPORT_W = 13;
  localparam int unsigned MC_GROUP_W = 13;
  localparam int unsigned COUNT_W = 24;
  localparam int unsigned SESSION_W = 8;
  localparam int unsigned GENERATION_W = 3;
  localparam int unsigned PKT_UNITS_W = 8;
  localparam int unsigned LEN_W = 9;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned PKT_BYTES_W = 14;

  // Link word and cell sizes
  localparam int unsigned WORD_W = 128;
  localparam int unsigned WORD_BYTES = 16;
  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned CELL_W = 2048;
  localparam int unsigned CELL_WORDS = 16;
  localparam int unsigned MIN_CELL_WORDS = 4;
  localparam int unsigned CTRL_PAYLOAD_W = 512;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned MAX_PKT_CELLS = 36;
  localparam int unsigned PACK_MAX_BYTES = 192;
  localparam int unsigned UNIT_BYTES = 64;
  localparam int unsigned CREDIT_UNITS = 32;
  localparam int unsigned MAX_PKT_UNITS = 144;

  // Reset values that follow the build size
  localparam int unsigned BUFFER_RESERVE_DEFAULT = 40;
  localparam int unsigned DEPTH_LIMIT_MAX = 1024;

  // Keep an eighth of a small ingress buffer for the other VOQs
  function automatic int unsigned depth_limit_default(input int unsigned ibufs);
    int unsigned share;
    share = ibufs - ibufs / 8;
    return (share < DEPTH_LIMIT_MAX) ? share : DEPTH_LIMIT_MAX;
  endfunction

  // Stop the ports with three quarters of the egress buffers still free above the reserve
  function automatic int unsigned full_level_default(input int unsigned ebufs);
    return BUFFER_RESERVE_DEFAULT + ebufs * 3 / 4;
  endfunction

  // Let idle credit take at most a fifth of the egress buffers, at 2/5 of a buffer a unit
  function automatic int unsigned idle_budget_default(input int unsigned ebufs);
    return ebufs / 2;
  endfunction

  // Head announcements run this many packets ahead of a unicast queue's head
  localparam int unsigned HEAD_LOOKAHEAD = 16;
  localparam int unsigned PKT_COUNT_W = 16;

  // Register bus
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned NUM_REG_WINDOWS = 12;

  // Register windows (paddr[19:16])
  typedef enum logic [3:0] {
    WIN_CSR     = 4'd0,
    WIN_PKT_IN  = 4'd1,
    WIN_IBUF    = 4'd2,
    WIN_REQ     = 4'd3,
    WIN_ISCHED  = 4'd4,
    WIN_SPRAY   = 4'd5,
    WIN_LINK    = 4'd6,
    WIN_REACH   = 4'd7,
    WIN_REORDER = 4'd8,
    WIN_EBUF    = 4'd9,
    WIN_ESCHED  = 4'd10
  } afa_window_e;

  // Cell type field
  typedef enum logic [2:0] {
    CELL_IDLE    = 3'd0,
    CELL_UNICAST = 3'd1,
    CELL_MCAST   = 3'd2,
    CELL_STATUS  = 3'd3,
    CELL_CREDIT  = 3'd4,
    CELL_REACH   = 3'd5
  } afa_cell_type_e;

  // Cell header word, bit 127 first
  typedef struct packed {
    afa_cell_type_e       cell_type;  // [127:125]
    logic [ADAPTER_W-1:0] source;     // [124:117]
    logic [DEST_W-1:0]    dest;       // [116:104]
    logic [CLASS_W-1:0]   tclass;     // [103:101]
    logic [SEQ_W-1:0]     seq;        // [100:85]
    logic                 epoch;      // [84]
    logic                 sop;        // [83]
    logic                 eop;        // [82]
    logic                 poison;     // [81]
    logic [1:0]           fc;         // [80:79]
    logic [LEN_W-1:0]     length;     // [78:70]
    logic [PORT_W-1:0]    port;       // [69:65]
    logic [OFFSET_W-1:0]  offset2;    // [64:57]
    logic [OFFSET_W-1:0]  offset3;    // [56:49]
    logic                 reserved;   // [48]
    logic [31:0]          crc32;      // [47:16]
    logic [15:0]          crc16;      // [15:0]
  } afa_header_t;

  localparam int unsigned FC_XOFF = 0;

  // Pipeline and queue constants shared by units
  localparam int unsigned ADM_LATENCY = 2;
  // A cell accepted on enq in cycle t is counted in adm.free_low and adm.free_spare from t + 3
  localparam int unsigned ADM_COUNT_LAG = 3;
  localparam int unsigned TX_SLOTS = 4;
  localparam logic [LINK_W-1:0] LOOPBACK_LINK = 5'd31;
  localparam int unsigned REORDER_WINDOW = 4096;
  localparam int unsigned OUT_OF_WINDOW_RESYNC = 4;

  // Status cell payload, byte k of the payload is bits [8k+7:8k]
  typedef struct packed {
    logic [COUNT_W-1:0] credit;    // C
    logic [COUNT_W-1:0] enqueued;  // E
  } afa_status_entry_t;

  typedef struct packed {
    logic [CTRL_PAYLOAD_W-416-1:0] reserved_hi;
    afa_status_entry_t [7:0]       entry;        // [415:32]
    logic [1:0]                    reserved_lo;  // [31:30]
    logic [SESSION_W-1:0]          session;      // [29:22]
    logic [VOQ_W-1:0]              first_voq;    // [21:11]
    logic [FLOW_W-1:0]             first_flow;   // [10:0]
  } afa_status_payload_t;

  // Credit cell payload
  typedef struct packed {
    logic [COUNT_W-1:0] granted;   // G
    logic [4:0]         reserved;
    logic [VOQ_W-1:0]   voq;
  } afa_credit_entry_t;

  typedef struct packed {
    logic [CTRL_PAYLOAD_W-352-1:0] reserved_hi;
    afa_credit_entry_t [7:0]       entry;        // [351:32]
    logic [15:0]                   reserved_lo;  // [31:16]
    logic [7:0]                    valid;        // [15:8]
    logic [SESSION_W-1:0]          session;      // [7:0]
  } afa_credit_payload_t;

  // Reachability cell payload
  typedef struct packed {
    logic [CTRL_PAYLOAD_W-272-1:0] reserved_hi;
    logic [6:0]                    reserved;      // [271:265]
    logic                          from_adapter;  // [264]
    logic [ADAPTER_W-1:0]          sender;        // [263:256]
    logic [255:0]                  reach;         // [255:0]
  } afa_reach_payload_t;

  // AXI4-Stream sideband
  typedef struct packed {
    logic                  abort_packet;  // [31]
    logic [MC_GROUP_W-1:0] mc_group;      // [30:18]
    logic                  mcast;         // [17]
    logic [CLASS_W-1:0]    tclass;        // [16:14]
    logic [ADAPTER_W-1:0]  adapter;       // [13:6]
    logic [PORT_W-1:0]     port;          // [5:1]
    logic                  reserved;      // [0]
  } afa_s_tuser_t;

  typedef struct packed {
    logic                  error;     // [31]
    logic [MC_GROUP_W-1:0] mc_group;  // [30:18]
    logic                  mcast;     // [17]
    logic [CLASS_W-1:0]    tclass;    // [16:14]
    logic [ADAPTER_W-1:0]  source;    // [13:6]
    logic [PORT_W-1:0]     port;      // [5:1]
    logic                  reserved;  // [0]
  } afa_m_tuser_t;

  // Ingress cell descriptor, carried with the cell into afa_ibuf and out to afa_spray
  typedef struct packed {
    logic                   mcast;
    logic [VOQ_W-1:0]       voq;        // class for multicast queues
    logic [ADAPTER_W-1:0]   dest;       // destination adapter, unicast
    logic [MC_GROUP_W-1:0]  mc_group;
    logic [PORT_W-1:0]      port;
    logic [CLASS_W-1:0]     tclass;
    logic                   sop;
    logic                   eop;
    logic                   poison;
    logic [LEN_W-1:0]       length;     // valid bytes, 1 to 256
    logic [OFFSET_W-1:0]    offset2;
    logic [OFFSET_W-1:0]    offset3;
    logic [31:0]            crc32;
    logic [PKT_UNITS_W-1:0] pkt_units;  // packet length in 64-byte units, eop cell only
  } afa_cell_meta_t;

  // Egress cell descriptor, written with the cell into afa_ebuf
  typedef struct packed {
    logic                  mcast;
    logic [ADAPTER_W-1:0]  source;
    logic [MC_GROUP_W-1:0] mc_group;
    logic [PORT_W-1:0]     port;
    logic [CLASS_W-1:0]    tclass;
    logic [SEQ_W-1:0]      seq;
    logic                  epoch;
    logic                  sop;
    logic                  eop;
    logic                  poison;
    logic [LEN_W-1:0]      length;
    logic [OFFSET_W-1:0]   offset2;
    logic [OFFSET_W-1:0]   offset3;
  } afa_rx_meta_t;

  // Run-time configuration from afa_csr
  typedef struct packed {
    logic                 enable;                // traffic enable
    logic                 running;               // enable set and quiet timer expired
    logic                 mesh_mode;
    logic [ADAPTER_W-1:0] adapter_id;
    logic [ADAPTER_W:0]   system_size;           // 2 to 256
    logic [MAX_LINKS-1:0] active_links;
    logic [2:0]           plane_count;           // 1 to 4 planes, links to planes round robin
    logic [3:0]           class_count;           // 1, 2, 4 or 8
    logic [SESSION_W-1:0] session;               // sampled at core reset exit, bit 0 is the epoch
    logic [15:0]          refresh_cycles;
    logic [15:0]          gap_timeout_cycles;
    logic [19:0]          open_timeout_cycles;
    logic [15:0]          skew_hold_cycles;
    logic [19:0]          link_up_cycles;
    logic [19:0]          reach_timeout_cycles;
    logic [23:0]          age_out_cycles;
    logic [3:0]           pack_hold_cycles;
    logic [7:0]           idle_forfeit;          // refresh periods before idle credit is forfeited
  } afa_cfg_t;

  // Dequeue and release operations
  typedef enum logic [1:0] {
    DEQ_SEND  = 2'd0,
    DEQ_FREE  = 2'd1,
    DEQ_FLUSH = 2'd2
  } afa_deq_op_e;

  typedef enum logic [1:0] {
    REL_DELIVER = 2'd0,
    REL_DROP    = 2'd1,
    REL_ABORT   = 2'd2
  } afa_rel_op_e;

  // ECC error injection, one write corrupted per arm pulse
  typedef enum logic [2:0] {
    INJECT_NONE       = 3'd0,
    INJECT_IBUF_DATA  = 3'd1,
    INJECT_IBUF_PTR_A = 3'd2,
    INJECT_IBUF_PTR_B = 3'd3,
    INJECT_EBUF_DATA  = 3'd4,
    INJECT_EBUF_PTR_A = 3'd5,
    INJECT_EBUF_PTR_B = 3'd6
  } afa_inject_target_e;

  typedef struct packed {
    logic               arm;
    afa_inject_target_e target;
    logic               double_bit;
  } afa_inject_t;

  localparam int unsigned EVENT_W = 4;

  // Header CRC-16, polynomial 0x1021, initial value 0xFFFF, over header bits [127:16] from bit 127
  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam int unsigned CRC16_BITS = 112;

  // Build the parallel CRC-16 table, bit 112 of each mask standing for the initial value
  function automatic logic [15:0][CRC16_BITS:0] crc16_table();
    logic [15:0][CRC16_BITS:0] state;
    logic [CRC16_BITS:0] feedback;
    for (int j = 0; j < 16; j++) state[j] = (CRC16_BITS + 1)'(1) << CRC16_BITS;
    for (int i = CRC16_BITS - 1; i >= 0; i--) begin
      feedback = state[15] ^ ((CRC16_BITS + 1)'(1) << i);
      for (int j = 15; j > 0; j--) state[j] = state[j-1] ^ (CRC16_POLY[j] ? feedback : '0);
      state[0] = CRC16_POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam logic [15:0][CRC16_BITS:0] CRC16_TABLE = crc16_table();

  // Compute each CRC bit as one XOR tree, because a bit-serial chain is too deep for one cycle
  function automatic logic [15:0] crc16_header(input logic [CRC16_BITS-1:0] bits);
    logic [15:0] crc;
    for (int j = 0; j < 16; j++) begin
      crc[j] = (^(CRC16_TABLE[j][CRC16_BITS-1:0] & bits)) ^ CRC16_TABLE[j][CRC16_BITS];
    end
    return crc;
  endfunction

  // Reflected CRC-32 update over one word, byte 0 at bits [7:0]
  localparam logic [31:0] CRC32_POLY = 32'hEDB88320;
  localparam int unsigned CRC32_INPUTS = 32 + WORD_W;

  // Build the parallel CRC-32 table, one mask over {word, crc} per output bit
  function automatic logic [31:0][CRC32_INPUTS-1:0] crc32_table();
    logic [31:0][CRC32_INPUTS-1:0] state;
    logic [CRC32_INPUTS-1:0] feedback;
    for (int j = 0; j < 32; j++) state[j] = CRC32_INPUTS'(1) << j;
    for (int i = 0; i < WORD_W; i++) begin
      feedback = state[0] ^ (CRC32_INPUTS'(1) << (32 + i));
      for (int j = 0; j < 31; j++) state[j] = state[j+1] ^ (CRC32_POLY[j] ? feedback : '0);
      state[31] = CRC32_POLY[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam logic [31:0][CRC32_INPUTS-1:0] CRC32_TABLE = crc32_table();

  function automatic logic [31:0] crc32_update(input logic [31:0] crc_in,
                                               input logic [WORD_W-1:0] word);
    logic [31:0] crc;
    for (int j = 0; j < 32; j++) crc[j] = ^(CRC32_TABLE[j] &{word, crc_in});
    return crc;
  endfunction

  // Number of payload words sent for a payload length
  function automatic logic [4:0] payload_words(input logic [LEN_W-1:0] length);
    logic [4:0] words;
    words = 5'((length + 9'd15) >> 4);
    if (words < 5'(MIN_CELL_WORDS)) words = 5'(MIN_CELL_WORDS);
    return words;
  endfunction

  // Serial comparison of cumulative counts, a newer than b
  function automatic logic count_newer(input logic [COUNT_W-1:0] a, input logic [COUNT_W-1:0] b);
    logic [COUNT_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[COUNT_W-1];
  endfunction

  function automatic logic seq_newer(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

endpackage
