// Egress admission by flow credit

module afa_ebuf_police
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                              clk,
    input  logic                              rst_n,
           afa_rel_if.sink                    upstream,
           afa_rel_if.source                  downstream,
           afa_police_if.sink                 police,
    input  logic                              arrival,
    input  logic              [ADAPTER_W-1:0] arrival_source,
    input  logic              [   PORT_W-1:0] arrival_port,
    input  logic              [  CLASS_W-1:0] arrival_class,
    input  afa_police_units_t                 start,
    input  afa_police_units_t                 ceiling,
    output logic                              police_drop
);

  localparam int unsigned FLOWS = SZ.flows;
  localparam int unsigned FLOW_INDEX_W = $clog2(FLOWS);
  localparam int unsigned SOURCE_INDEX_W = $clog2(SZ.adapters);
  localparam int unsigned PORT_INDEX_W = $clog2(SZ.ports);
  localparam int unsigned KEY_W = SOURCE_INDEX_W + PORT_INDEX_W + CLASS_W;
  localparam int unsigned MAP_SLOTS = 4;
  localparam int unsigned MAP_SLOT_W = $clog2(MAP_SLOTS);
  localparam int unsigned ROW_W = KEY_W - MAP_SLOT_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned BALANCE_W = COUNT_W + 2;
  localparam int unsigned UNITS_W = 3;
  localparam int unsigned BANKS = 8;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    logic                      valid;
    logic [SOURCE_INDEX_W-1:0] source;
    logic [PORT_INDEX_W-1:0]   port;
    logic [CLASS_W-1:0]        tclass;
  } key_copy_t;

  // Key map word, the flows of four keys that differ in their low bits
  typedef logic [MAP_SLOTS-1:0][FLOW_INDEX_W-1:0] map_word_t;

  // Units taken since the adoption, and the state of the flow's packet
  typedef struct packed {
    logic [COUNT_W-1:0] taken;
    logic               refusing;
    logic [CELLS_W-1:0] cells;
  } taken_t;

  // Flow found ahead of a release, with its counts as of the last cycle
  typedef struct packed {
    logic [KEY_W-1:0]              key;
    logic [FLOW_INDEX_W-1:0] flow;
    logic                          key_ok;
    logic                          armed;
    logic [COUNT_W-1:0]            total;
    taken_t                        taken;
  } entry_t;

  // Flags by flow, in flops so that reset clears them
  logic [FLOWS-1:0] armed;
  logic [FLOWS-1:0] fresh_grant;
  logic [FLOWS-1:0] fresh_cell;

  // Release stages
  logic move;
  logic intake;
  logic upstream_checked;
  logic upstream_start;
  logic upstream_lookup;
  logic path_busy;
  logic bypass_open;
  logic bypass;
  logic pass_s2;
  logic [KEY_W-1:0] upstream_key;
  logic [FLOW_INDEX_W-1:0] map_flow;
  logic s1_held;
  logic [FLOW_INDEX_W-1:0] s1_flow_held;

  // Key map port
  logic map_read;
  logic [ROW_W-1:0] map_raddr;
  map_word_t map_rdata;
  logic map_forward;
  map_word_t map_forward_word;
  map_word_t map_word;
  logic map_write;
  logic [ROW_W-1:0] map_waddr;
  logic [MAP_SLOT_W-1:0] map_wslot;
  logic [FLOW_INDEX_W-1:0] map_wflow;
  map_word_t map_wdata;

  logic s1_valid;
  afa_rel_op_e s1_op;
  logic s1_has_buffer;
  logic [EBUF_W-1:0] s1_buffer;
  logic [CONTEXT_W-1:0] s1_context;
  afa_rx_meta_t s1_meta;
  logic s1_checked;
  logic s1_forward;
  logic [KEY_W-1:0] s1_key;
  logic s1_resolved;
  logic s1_write;
  logic [FLOW_INDEX_W-1:0] s1_resolved_flow;
  taken_t s1_resolved_taken;
  logic s1_lookup;

  logic s2_valid;
  afa_rel_op_e s2_op;
  logic s2_has_buffer;
  logic [EBUF_W-1:0] s2_buffer;
  logic [CONTEXT_W-1:0] s2_context;
  afa_rx_meta_t s2_meta;
  logic s2_checked;
  logic s2_forward;
  logic [KEY_W-1:0] s2_key;
  logic [FLOW_INDEX_W-1:0] s2_flow;
  logic s2_resolved;
  logic s2_write;
  taken_t s2_resolved_taken;
  logic s2_lookup;

  key_copy_t copy_rdata;
  logic [COUNT_W-1:0] total_rdata;
  taken_t taken_rdata;
  logic total_override;
  logic [COUNT_W-1:0] total_held;
  logic taken_last_valid;
  logic [FLOW_INDEX_W-1:0] taken_last_flow;
  taken_t taken_last;

  // Decision
  logic checked;
  logic [COUNT_W-1:0] total;
  taken_t taken;
  logic signed [BALANCE_W-1:0] balance;
  logic refuse;
  logic counted;
  taken_t taken_next;
  logic leave;
  logic taken_write;
  logic slow_write;
  taken_t taken_written;

  // Flow cache
  logic [ENTRIES-1:0] entry_valid;
  entry_t entry[ENTRIES];
  logic [ENTRIES-1:0] entry_valid_next;
  entry_t entry_next[ENTRIES];
  logic [ENTRIES-1:0] entry_spent;
  logic [ENTRIES-1:0] cache_hit;
  entry_t hit_entry;
  logic hazard;
  logic fast;
  logic fast_checked;
  logic fast_refuse;
  logic fast_counted;
  taken_t fast_taken_next;
  logic fast_take;
  logic fast_write;

  // Lookups ahead of the release
  logic [KEY_W-1:0] arrival_key;
  logic arrival_known;
  logic arrival_wanted;
  logic lookup_pending;
  logic [KEY_W-1:0] lookup_pending_key;
  logic map_free;
  logic ram_free;
  logic find_issue;
  logic [KEY_W-1:0] find_key;
  logic find1_valid;
  logic find1_fresh;
  logic [KEY_W-1:0] find1_key;
  logic [FLOW_INDEX_W-1:0] find1_flow;
  logic [FLOW_INDEX_W-1:0] find1_flow_kept;
  logic find1_read;
  logic find2_valid;
  logic [KEY_W-1:0] find2_key;
  logic [FLOW_INDEX_W-1:0] find2_flow;
  logic find2_present;
  logic find2_adopted;
  entry_t found;
  logic install;
  logic [ENTRY_W-1:0] install_slot;
  logic [ENTRY_W-1:0] victim;
  logic any_free;
  logic [ENTRY_W-1:0] free_slot;

  // Grant path
  logic grant_valid;
  logic [FLOW_INDEX_W-1:0] grant_flow;
  logic [5:0] grant_units;
  logic [COUNT_W-1:0] grant_rdata;
  logic grant_last_valid;
  logic [FLOW_INDEX_W-1:0] grant_last_flow;
  logic [COUNT_W-1:0] grant_last_total;
  logic [COUNT_W-1:0] grant_old;
  logic [COUNT_W-1:0] grant_total;

  // FLOW writes
  logic config_ok;
  logic [FLOW_INDEX_W-1:0] config_flow;
  logic [KEY_W-1:0] config_key;
  key_copy_t config_copy;

  function automatic logic [KEY_W-1:0] key_of(logic [ADAPTER_W-1:0] source, logic [PORT_W-1:0] port,
                                              logic [CLASS_W-1:0] tclass);
    return {SOURCE_INDEX_W'(source), PORT_INDEX_W'(port), tclass};
  endfunction

  // Balance kept below the ceiling
  function automatic logic signed [BALANCE_W-1:0] balance_of(
      input logic [COUNT_W-1:0] granted, input logic [COUNT_W-1:0] spent,
      input afa_police_units_t opening, input afa_police_units_t cap);
    logic signed [BALANCE_W-1:0] raw;
    raw = BALANCE_W'($signed(granted - spent)) + BALANCE_W'(opening);
    return (raw > $signed({2'b00, COUNT_W'(cap)})) ? BALANCE_W'(cap) : raw;
  endfunction

  // Count a cell against its flow. A cell that finds the balance above the ceiling first raises
  // the units taken to it. A packet past its 36th cell is freed by the release stage, so its
  // later cells cost nothing.
  function automatic taken_t settle(input logic check, input logic refused, input logic sop,
                                    input logic [LEN_W-1:0] length,
                                    input logic [COUNT_W-1:0] granted, input taken_t prior,
                                    input afa_police_units_t opening, input afa_police_units_t cap);
    logic signed [BALANCE_W-1:0] raw;
    logic [COUNT_W-1:0] base;
    logic [UNITS_W-1:0] cell_units;
    logic charge;
    taken_t result;
    raw = BALANCE_W'($signed(granted - prior.taken)) + BALANCE_W'(opening);
    base = (raw > $signed({2'b00, COUNT_W'(cap)})) ? granted + COUNT_W'(opening) - COUNT_W'(cap) :
        prior.taken;
    cell_units = UNITS_W'((10'(length) + 10'(UNIT_BYTES - 1)) >> $clog2(UNIT_BYTES));
    charge = check && !refused &&
        (sop || (!prior.refusing && prior.cells < CELLS_W'(MAX_PKT_CELLS)));
    result = prior;
    result.taken = base + (charge ? COUNT_W'(cell_units) : '0);
    if (sop) begin
      result.refusing = refused;
      result.cells = CELLS_W'(1);
    end else if (charge) begin
      result.cells = prior.cells + 1'b1;
    end
    return result;
  endfunction

  function automatic logic adopted(input logic [BANKS-1:0] adopt,
                                   input logic [BANKS-1:0][FLOW_W-1:0] adopt_flow,
                                   input logic [FLOW_INDEX_W-1:0] flow);
    logic match;
    match = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (adopt[b] && 32'(adopt_flow[b]) < FLOWS && FLOW_INDEX_W'(adopt_flow[b]) == flow) begin
        match = 1'b1;
      end
    end
    return match;
  endfunction

  // Classify the release. A FLOW write takes the key map's read port, so no release enters in
  // its cycle.
  assign upstream_key = key_of(upstream.meta.source, upstream.meta.port, upstream.meta.tclass);
  assign upstream_checked = upstream.op == REL_DELIVER && !upstream.meta.mcast &&
      32'(upstream.meta.source) < SZ.adapters && 32'(upstream.meta.port) < SZ.ports;
  assign upstream_start = upstream_checked && upstream.meta.sop;

  // Find the release's flow in the cache. A lookup still in the stages for the same key holds
  // units that the entry does not have yet, so the release then takes the stages too.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cache_hit[e]   = entry_valid[e] && entry[e].key == upstream_key;
      entry_spent[e] = balance_of(entry[e].total, entry[e].taken.taken, start, ceiling) <= 0;
    end
  end

  always_comb begin
    hit_entry = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (cache_hit[e]) hit_entry = hit_entry | entry[e];
    end
  end

  assign hazard = (s1_valid && s1_lookup && s1_key == upstream_key) ||
      (s2_valid && s2_lookup && s2_key == upstream_key);
  assign fast = bypass_open && upstream_checked && cache_hit != '0 && !hazard;
  assign upstream_lookup = upstream_checked && !fast;

  // Decide a cached release in the cycle it is taken
  assign fast_checked = fast && hit_entry.armed && hit_entry.key_ok;
  assign fast_refuse = fast_checked && upstream.meta.sop && (cache_hit & entry_spent) != '0;
  assign fast_taken_next = settle(
      fast_checked,
      fast_refuse,
      upstream.meta.sop,
      upstream.meta.length,
      hit_entry.total,
      hit_entry.taken,
      start,
      ceiling
  );
  assign fast_counted = fast_checked && !fast_refuse &&
      (upstream.meta.sop || (!hit_entry.taken.refusing &&
       hit_entry.taken.cells < CELLS_W'(MAX_PKT_CELLS)));
  assign fast_take = intake && fast;
  assign fast_write = fast_take && fast_checked;

  // Pass every release but an uncached start straight on while the stages hold nothing bound
  // for the release stage. Its units still enter the stages as a count-only entry. Such a start,
  // and every release behind it until the stages drain, leaves from stage two to keep the order.
  assign path_busy = (s1_valid && s1_forward) || (s2_valid && s2_forward);
  assign pass_s2 = s2_valid && s2_forward;
  assign bypass_open = rst_n && !path_busy && !police.config_write;
  assign bypass = bypass_open && (!upstream_start || fast);

  // Keep the ready free of the release's fields. With the stages drained, a start waits for the
  // release stage too.
  assign move = rst_n && (!pass_s2 || downstream.ready);
  assign upstream.ready = move && !police.config_write && (path_busy || downstream.ready);
  assign intake = upstream.valid && upstream.ready;

  // Stage one reads the key map, stage two the flow's key copy, grants and units taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else if (move) begin
      s1_valid <= intake;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      s1_op <= upstream.op;
      s1_has_buffer <= upstream.has_buffer;
      s1_buffer <= upstream.buffer;
      s1_context <= upstream.context_id;
      s1_meta <= upstream.meta;
      s1_checked <= upstream_checked;
      s1_forward <= !bypass;
      s1_key <= upstream_key;
      s1_resolved <= fast;
      s1_write <= fast_checked;
      s1_resolved_flow <= hit_entry.flow;
      s1_resolved_taken <= fast_taken_next;
      s2_op <= s1_op;
      s2_has_buffer <= s1_has_buffer;
      s2_buffer <= s1_buffer;
      s2_context <= s1_context;
      s2_meta <= s1_meta;
      s2_checked <= s1_checked;
      s2_forward <= s1_forward;
      s2_key <= s1_key;
      s2_flow <= s1_resolved ? s1_resolved_flow : map_flow;
      s2_resolved <= s1_resolved;
      s2_write <= s1_write;
      s2_resolved_taken <= s1_resolved_taken;
    end
  end

  assign s1_lookup = s1_checked && !s1_resolved;
  assign s2_lookup = s2_checked && !s2_resolved;

  // Read the word of the release's key, of the FLOW write's key or of a lookup ahead
  assign map_read = (intake && upstream_lookup) || police.config_write || find_issue;
  assign map_raddr = police.config_write ? config_key[KEY_W-1:MAP_SLOT_W] :
      (intake && upstream_lookup) ? upstream_key[KEY_W-1:MAP_SLOT_W] :
      find_key[KEY_W-1:MAP_SLOT_W];

  afa_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(map_word_t)),
      .COLLISION("DISCARD")
  ) u_key_map (
      .clk  (clk),
      .read (map_read),
      .raddr(map_raddr),
      .rdata(map_rdata),
      .write(map_write),
      .waddr(map_waddr),
      .wdata(map_wdata)
  );

  // Forward a word written in the cycle of its read, which the RAM discards
  always_ff @(posedge clk) begin
    if (!rst_n) map_forward <= 1'b0;
    else if (map_read) map_forward <= map_write && map_waddr == map_raddr;
  end

  always_ff @(posedge clk) begin
    if (map_read && map_write && map_waddr == map_raddr) map_forward_word <= map_wdata;
  end

  assign map_word = map_forward ? map_forward_word : map_rdata;

  // Keep the flow of a stalled release whose word a FLOW write is about to replace
  always_ff @(posedge clk) begin
    if (!rst_n) s1_held <= 1'b0;
    else if (move) s1_held <= 1'b0;
    else if (police.config_write) s1_held <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!move && police.config_write) s1_flow_held <= map_flow;
  end

  assign map_flow = s1_held ? s1_flow_held : map_word[s1_key[MAP_SLOT_W-1:0]];

  // Write the FLOW entry into the word read in the cycle before, beside its neighbours
  always_ff @(posedge clk) begin
    if (!rst_n) map_write <= 1'b0;
    else map_write <= config_ok && config_copy.valid;
  end

  always_ff @(posedge clk) begin
    map_waddr <= config_key[KEY_W-1:MAP_SLOT_W];
    map_wslot <= config_key[MAP_SLOT_W-1:0];
    map_wflow <= config_flow;
  end

  always_comb begin
    map_wdata = map_word;
    map_wdata[map_wslot] = map_wflow;
  end

  afa_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(key_copy_t)),
      .COLLISION("DISCARD")
  ) u_key_copy (
      .clk  (clk),
      .read ((move && s1_valid && s1_lookup) || find1_read),
      .raddr(find1_read ? find1_flow : map_flow),
      .rdata(copy_rdata),
      .write(config_ok),
      .waddr(config_flow),
      .wdata(config_copy)
  );

  afa_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(COUNT_W),
      .COLLISION("DISCARD")
  ) u_total_release (
      .clk  (clk),
      .read ((move && s1_valid && s1_lookup) || find1_read),
      .raddr(find1_read ? find1_flow : map_flow),
      .rdata(total_rdata),
      .write(grant_valid),
      .waddr(grant_flow),
      .wdata(grant_total)
  );

  afa_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(taken_t)),
      .COLLISION("DISCARD")
  ) u_taken (
      .clk  (clk),
      .read ((move && s1_valid && s1_lookup) || find1_read),
      .raddr(find1_read ? find1_flow : map_flow),
      .rdata(taken_rdata),
      .write(taken_write),
      .waddr(s2_flow),
      .wdata(taken_written)
  );

  // Keep every grant written after the read of the flow in stage two, the read missed it
  always_ff @(posedge clk) begin
    if (!rst_n) total_override <= 1'b0;
    else if (move) total_override <= s1_valid && grant_valid && grant_flow == map_flow;
    else if (grant_valid && grant_flow == s2_flow) total_override <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (grant_valid && (move ? grant_flow == map_flow : grant_flow == s2_flow)) begin
      total_held <= grant_total;
    end
  end

  // The units a release writes are forwarded to the release behind it, whose read met the write
  always_ff @(posedge clk) begin
    if (!rst_n) taken_last_valid <= 1'b0;
    else if (taken_write) taken_last_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (taken_write) begin
      taken_last_flow <= s2_flow;
      taken_last <= taken_written;
    end
  end

  // Decide a looked-up release from the flow's counts, started afresh after an adoption
  assign checked = s2_valid && s2_lookup && armed[s2_flow] && copy_rdata.valid &&
      {copy_rdata.source, copy_rdata.port, copy_rdata.tclass} == s2_key;
  assign total = fresh_grant[s2_flow] ? '0 : total_override ? total_held : total_rdata;

  always_comb begin
    taken = (taken_last_valid && taken_last_flow == s2_flow) ? taken_last : taken_rdata;
    if (fresh_cell[s2_flow]) taken.taken = '0;
  end

  assign balance = balance_of(total, taken.taken, start, ceiling);
  assign refuse = checked && s2_meta.sop && balance <= 0;
  assign counted = checked && !refuse &&
      (s2_meta.sop || (!taken.refusing && taken.cells < CELLS_W'(MAX_PKT_CELLS)));
  assign taken_next = settle(
      checked, refuse, s2_meta.sop, s2_meta.length, total, taken, start, ceiling
  );

  // Write the units of a cached release as decided when it was taken
  assign leave = s2_valid && move;
  assign slow_write = leave && checked;
  assign taken_write = leave && (s2_resolved ? s2_write : checked);
  assign taken_written = s2_resolved ? s2_resolved_taken : taken_next;

  // Turn a refused start into an abort, which frees the cell and any packet left open
  assign downstream.valid = pass_s2 || (bypass && upstream.valid);
  assign downstream.op = !pass_s2 ? (fast_refuse ? REL_ABORT : upstream.op) :
      refuse ? REL_ABORT : s2_op;
  assign downstream.has_buffer = pass_s2 ? s2_has_buffer || refuse :
      upstream.has_buffer || fast_refuse;
  assign downstream.buffer = pass_s2 ? s2_buffer : upstream.buffer;
  assign downstream.context_id = pass_s2 ? s2_context : upstream.context_id;
  assign downstream.meta = pass_s2 ? s2_meta : upstream.meta;

  always_ff @(posedge clk) begin
    if (!rst_n) police_drop <= 1'b0;
    else police_drop <= (leave && refuse) || (fast_take && fast_refuse);
  end

  // Look up each unicast start offered on rx_data, unless its key is cached or on its way
  assign arrival_key = key_of(arrival_source, arrival_port, arrival_class);

  always_comb begin
    arrival_known = (lookup_pending && lookup_pending_key == arrival_key) ||
        (find1_valid && find1_key == arrival_key) || (find2_valid && find2_key == arrival_key);
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && entry[e].key == arrival_key) arrival_known = 1'b1;
    end
  end

  assign arrival_wanted = arrival && 32'(arrival_source) < SZ.adapters &&
      32'(arrival_port) < SZ.ports && !arrival_known;

  // Give the RAMs to a lookup only in cycles the release stages leave them unused, and keep
  // the words a stalled stage still needs
  assign map_free = !police.config_write && !(intake && upstream_lookup) &&
      !(s1_valid && s1_lookup && !move && !s1_held);
  assign ram_free = !(move && s1_valid && s1_lookup) && !(s2_valid && s2_lookup && !move);

  assign find_issue = map_free && (!find1_valid || find1_read) &&
      (lookup_pending || arrival_wanted);
  assign find_key = lookup_pending ? lookup_pending_key : arrival_key;

  // Keep one lookup waiting for the key map
  always_ff @(posedge clk) begin
    if (!rst_n) lookup_pending <= 1'b0;
    else if (lookup_pending) lookup_pending <= !find_issue || arrival_wanted;
    else lookup_pending <= arrival_wanted && !find_issue;
  end

  always_ff @(posedge clk) begin
    if (arrival_wanted && (lookup_pending ? find_issue : !find_issue)) begin
      lookup_pending_key <= arrival_key;
    end
  end

  // Take the flow from the word read, then read its key copy and counts
  assign find1_flow = find1_fresh ? map_word[find1_key[MAP_SLOT_W-1:0]] : find1_flow_kept;
  assign find1_read = find1_valid && ram_free && !police.config_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find1_valid <= 1'b0;
      find2_valid <= 1'b0;
    end else begin
      find1_valid <= find_issue || (find1_valid && !find1_read && !police.config_write);
      find2_valid <= find1_read;
    end
  end

  always_ff @(posedge clk) begin
    find1_fresh <= find_issue;
    if (find_issue) find1_key <= find_key;
    find1_flow_kept <= find1_flow;
    if (find1_read) begin
      find2_key  <= find1_key;
      find2_flow <= find1_flow;
    end
  end

  // Bring the counts read up to date, newest write last, as the entries themselves are
  assign find2_adopted = adopted(police.adopt, police.adopt_flow, find2_flow);

  always_comb begin
    found.key = find2_key;
    found.flow = find2_flow;
    found.key_ok = copy_rdata.valid &&
        {copy_rdata.source, copy_rdata.port, copy_rdata.tclass} == find2_key;
    found.armed = armed[find2_flow] || find2_adopted;

    found.total = (grant_last_valid && grant_last_flow == find2_flow) ? grant_last_total :
        total_rdata;
    if (fresh_grant[find2_flow]) found.total = '0;
    if (grant_valid && grant_flow == find2_flow) found.total = grant_total;
    if (find2_adopted) found.total = '0;

    found.taken = (taken_last_valid && taken_last_flow == find2_flow) ? taken_last : taken_rdata;
    if (s2_valid && s2_resolved && s2_write && s2_flow == find2_flow) begin
      found.taken = s2_resolved_taken;
    end
    if (s1_valid && s1_resolved && s1_write && s1_resolved_flow == find2_flow) begin
      found.taken = s1_resolved_taken;
    end
    if (fresh_cell[find2_flow]) found.taken.taken = '0;
    if (slow_write && s2_flow == find2_flow) found.taken = taken_next;
    if (find2_adopted) found.taken.taken = '0;
  end

  always_comb begin
    find2_present = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_valid[e] && entry[e].key == find2_key) find2_present = 1'b1;
    end
  end

  assign install = find2_valid && !find2_present && !police.config_write;

  // Install into a free entry, or else replace the entries in turn
  always_comb begin
    any_free  = 1'b0;
    free_slot = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        any_free  = 1'b1;
        free_slot = ENTRY_W'(e);
      end
    end
  end

  assign install_slot = any_free ? free_slot : victim;

  always_ff @(posedge clk) begin
    if (!rst_n) victim <= '0;
    else if (install && !any_free) victim <= victim + 1'b1;
  end

  // Keep each entry current with the grants, the units taken and the adoptions of its flow. A
  // FLOW write drops the entries of its flow and of its key.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_next[e] = entry[e];
      entry_valid_next[e] = entry_valid[e];
      if (grant_valid && grant_flow == entry[e].flow) entry_next[e].total = grant_total;
      if (slow_write && s2_flow == entry[e].flow) entry_next[e].taken = taken_next;
      if (fast_write && cache_hit[e]) entry_next[e].taken = fast_taken_next;
      if (adopted(police.adopt, police.adopt_flow, entry[e].flow)) begin
        entry_next[e].armed = 1'b1;
        entry_next[e].total = '0;
        entry_next[e].taken.taken = '0;
      end
      if (police.config_write && (entry[e].flow == config_flow || entry[e].key == config_key)) begin
        entry_valid_next[e] = 1'b0;
      end
      if (install && install_slot == ENTRY_W'(e)) begin
        entry_next[e] = found;
        entry_valid_next[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) entry_valid <= '0;
    else entry_valid <= entry_valid_next;
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) entry[e] <= entry_next[e];
  end

  // Add each grant to its flow, the first after an adoption starts the total
  always_ff @(posedge clk) begin
    if (!rst_n) grant_valid <= 1'b0;
    else grant_valid <= police.grant;
  end

  always_ff @(posedge clk) begin
    grant_flow  <= FLOW_INDEX_W'(police.grant_flow);
    grant_units <= police.grant_units;
  end

  afa_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(COUNT_W),
      .COLLISION("DISCARD")
  ) u_total_grant (
      .clk  (clk),
      .read (police.grant),
      .raddr(FLOW_INDEX_W'(police.grant_flow)),
      .rdata(grant_rdata),
      .write(grant_valid),
      .waddr(grant_flow),
      .wdata(grant_total)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) grant_last_valid <= 1'b0;
    else if (grant_valid) grant_last_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      grant_last_flow  <= grant_flow;
      grant_last_total <= grant_total;
    end
  end

  assign grant_old = (grant_last_valid && grant_last_flow == grant_flow) ?
      grant_last_total : grant_rdata;
  assign grant_total = fresh_grant[grant_flow] ? COUNT_W'(grant_units) :
      grant_old + COUNT_W'(grant_units);

  // Check each FLOW entry
  assign config_ok = police.config_write && 32'(police.config_flow) < FLOWS &&
      (!police.config_valid || (32'(police.config_source) < SZ.adapters &&
       32'(police.config_port) < SZ.ports));
  assign config_flow = FLOW_INDEX_W'(police.config_flow);
  assign config_key = key_of(police.config_source, police.config_port, police.config_class);
  assign config_copy = '{
          valid: police.config_valid,
          source: SOURCE_INDEX_W'(police.config_source),
          port: PORT_INDEX_W'(police.config_port),
          tclass: police.config_class
      };

  // An adoption arms the flow and starts both counts afresh, a FLOW write disarms it. A cached
  // release counts when it is taken, so it clears its flow's fresh flag then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed       <= '0;
      fresh_grant <= '0;
      fresh_cell  <= '0;
    end else begin
      if (grant_valid) fresh_grant[grant_flow] <= 1'b0;
      if (slow_write) fresh_cell[s2_flow] <= 1'b0;
      if (fast_write) fresh_cell[hit_entry.flow] <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (police.adopt[b] && 32'(police.adopt_flow[b]) < FLOWS) begin
          armed[FLOW_INDEX_W'(police.adopt_flow[b])]       <= 1'b1;
          fresh_grant[FLOW_INDEX_W'(police.adopt_flow[b])] <= 1'b1;
          fresh_cell[FLOW_INDEX_W'(police.adopt_flow[b])]  <= 1'b1;
        end
      end
      if (police.config_write && 32'(police.config_flow) < FLOWS) armed[config_flow] <= 1'b0;
    end
  end

endmodule
