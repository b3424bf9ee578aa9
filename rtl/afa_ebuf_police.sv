// Egress admission by flow credit

module afa_ebuf_police
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic              clk,
    input  logic              rst_n,
           afa_rel_if.sink    upstream,
           afa_rel_if.source  downstream,
           afa_police_if.sink police,
    input  afa_police_units_t start,
    input  afa_police_units_t ceiling,
    output logic              police_drop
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

  // Flags by flow, in flops so that reset clears them
  logic [FLOWS-1:0] armed;
  logic [FLOWS-1:0] fresh_grant;
  logic [FLOWS-1:0] fresh_cell;

  // Release stages
  logic move;
  logic intake;
  logic upstream_checked;
  logic upstream_start;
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
  logic [COUNT_W-1:0] taken_base;
  logic [COUNT_W-1:0] ceiling_base;
  logic capped;
  logic signed [BALANCE_W-1:0] balance_raw;
  logic signed [BALANCE_W-1:0] balance;
  logic refuse;
  logic counted;
  logic [UNITS_W-1:0] cell_units;
  taken_t taken_next;
  logic leave;
  logic taken_write;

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

  // Classify the release. A FLOW write takes the key map's read port, so no release enters in
  // its cycle.
  assign upstream_key = key_of(upstream.meta.source, upstream.meta.port, upstream.meta.tclass);
  assign upstream_checked = upstream.op == REL_DELIVER && !upstream.meta.mcast &&
      32'(upstream.meta.source) < SZ.adapters && 32'(upstream.meta.port) < SZ.ports;
  assign upstream_start = upstream_checked && upstream.meta.sop;

  // Pass every release but a start straight on while the stages hold nothing bound for the
  // release stage. Its units still enter the stages as a count-only entry. A start, and every
  // release behind it until the stages drain, leaves from stage two to keep the order.
  assign path_busy = (s1_valid && s1_forward) || (s2_valid && s2_forward);
  assign pass_s2 = s2_valid && s2_forward;
  assign bypass_open = rst_n && !path_busy && !police.config_write;
  assign bypass = bypass_open && !upstream_start;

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
      s2_op <= s1_op;
      s2_has_buffer <= s1_has_buffer;
      s2_buffer <= s1_buffer;
      s2_context <= s1_context;
      s2_meta <= s1_meta;
      s2_checked <= s1_checked;
      s2_forward <= s1_forward;
      s2_key <= s1_key;
      s2_flow <= map_flow;
    end
  end

  // Read the word of the release's key, or of the FLOW write's key
  assign map_read = intake || police.config_write;
  assign map_raddr = police.config_write ? config_key[KEY_W-1:MAP_SLOT_W] :
      upstream_key[KEY_W-1:MAP_SLOT_W];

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
      .read (move && s1_valid),
      .raddr(map_flow),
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
      .read (move && s1_valid),
      .raddr(map_flow),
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
      .read (move && s1_valid),
      .raddr(map_flow),
      .rdata(taken_rdata),
      .write(taken_write),
      .waddr(s2_flow),
      .wdata(taken_next)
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
      taken_last <= taken_next;
    end
  end

  // Work out the balance, start afresh after an adoption and keep it below the ceiling
  assign checked = s2_valid && s2_checked && armed[s2_flow] && copy_rdata.valid &&
      {copy_rdata.source, copy_rdata.port, copy_rdata.tclass} == s2_key;
  assign total = fresh_grant[s2_flow] ? '0 : total_override ? total_held : total_rdata;

  always_comb begin
    taken = (taken_last_valid && taken_last_flow == s2_flow) ? taken_last : taken_rdata;
    if (fresh_cell[s2_flow]) taken.taken = '0;
  end

  // Work out the capped case beside the balance, so that the compare only selects
  assign balance_raw = BALANCE_W'($signed(total - taken.taken)) + BALANCE_W'(start);
  assign ceiling_base = total + COUNT_W'(start) - COUNT_W'(ceiling);
  assign capped = balance_raw > $signed({2'b00, COUNT_W'(ceiling)});
  assign balance = capped ? BALANCE_W'(ceiling) : balance_raw;
  assign taken_base = capped ? ceiling_base : taken.taken;

  // Refuse a start with no credit left. A packet past its 36th cell is freed by the release
  // stage, so its later cells cost nothing.
  assign cell_units = UNITS_W'((10'(s2_meta.length) + 10'(UNIT_BYTES - 1)) >> $clog2(UNIT_BYTES));
  assign refuse = checked && s2_meta.sop && balance <= 0;
  assign counted = checked && !refuse &&
      (s2_meta.sop || (!taken.refusing && taken.cells < CELLS_W'(MAX_PKT_CELLS)));

  always_comb begin
    taken_next = taken;
    taken_next.taken = taken_base + (counted ? COUNT_W'(cell_units) : '0);
    if (s2_meta.sop) begin
      taken_next.refusing = refuse;
      taken_next.cells = CELLS_W'(1);
    end else if (counted) begin
      taken_next.cells = taken.cells + 1'b1;
    end
  end

  assign leave = s2_valid && move;
  assign taken_write = leave && checked;

  // Turn a refused start into an abort, which frees the cell and any packet left open
  assign downstream.valid = pass_s2 || (bypass && upstream.valid);
  assign downstream.op = !pass_s2 ? upstream.op : refuse ? REL_ABORT : s2_op;
  assign downstream.has_buffer = pass_s2 ? s2_has_buffer || refuse : upstream.has_buffer;
  assign downstream.buffer = pass_s2 ? s2_buffer : upstream.buffer;
  assign downstream.context_id = pass_s2 ? s2_context : upstream.context_id;
  assign downstream.meta = pass_s2 ? s2_meta : upstream.meta;

  always_ff @(posedge clk) begin
    if (!rst_n) police_drop <= 1'b0;
    else police_drop <= leave && refuse;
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

  // An adoption arms the flow and starts both counts afresh, a FLOW write disarms it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed       <= '0;
      fresh_grant <= '0;
      fresh_cell  <= '0;
    end else begin
      if (grant_valid) fresh_grant[grant_flow] <= 1'b0;
      if (taken_write) fresh_cell[s2_flow] <= 1'b0;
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
