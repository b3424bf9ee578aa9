// Egress release and packet assembly

module afa_ebuf_release
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                              clk,
    input  logic                              rst_n,
           afa_rel_if.sink                    rel,
    input  logic             [      EBUF_W:0] free_total,
    input  logic             [      EBUF_W:0] reserve,
    input  logic                              discard_room,
    input  logic                              mc_start,
    input  logic                              mc_write,
    input  logic             [MC_GROUP_W-1:0] mc_addr,
    input  logic             [           5:0] mc_wdata,
    output logic                              mc_done,
    output logic             [           5:0] mc_rdata,
    output logic                              ptr_write,
    output logic             [    EBUF_W-1:0] ptr_waddr,
    output logic             [    EBUF_W-1:0] ptr_wdata,
    output logic                              skip_write,
    output logic             [    EBUF_W-1:0] skip_waddr,
    output logic                              discard_valid,
    output afa_ebuf_chain_t                   discard,
    output logic                              complete_valid,
    output afa_ebuf_packet_t                  complete,
    output logic                              link_valid,
    output afa_ebuf_link_t                    link,
    output logic                              admit_drop,
    output logic                              poison_drop,
    output logic                              mc_unmapped_drop
);

  localparam int unsigned CONTEXTS = SZ.contexts + MC_CONTEXTS;
  localparam int unsigned CONTEXT_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned MC_ADDR_W = $clog2(SZ.mc_groups);
  localparam int unsigned MC_INDEX_W = $clog2(MC_CONTEXTS);
  localparam int unsigned MARK_BITS = (SZ.mc_groups < 64) ? SZ.mc_groups : 64;
  localparam int unsigned MARK_ROWS = SZ.mc_groups / MARK_BITS;
  localparam int unsigned MARK_BIT_W = $clog2(MARK_BITS);
  localparam int unsigned MARK_ROW_W = (MARK_ROWS > 1) ? $clog2(MARK_ROWS) : 1;

  typedef struct packed {
    logic [EBUF_W-1:0]  head;
    logic [EBUF_W-1:0]  tail;
    logic [EBUF_W-1:0]  prior;
    logic [CELLS_W-1:0] cells;
    logic               poison;
  } open_packet_t;

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
  } mc_entry_t;

  // Multicast port table. Each entry has a written mark, kept in rows of MARK_BITS, and a row
  // reads as all clear until its first write after reset. Reset thus clears the table at once.
  logic [MARK_ROWS-1:0] row_written;
  logic mc_finish;
  logic mc_table_read;
  logic [MC_ADDR_W-1:0] mc_table_raddr;
  mc_entry_t mc_table_rdata;
  logic [MC_ADDR_W-1:0] lookup_group;
  logic [MARK_ROW_W-1:0] lookup_row;
  logic [MARK_BIT_W-1:0] lookup_bit;
  logic [MARK_BITS-1:0] mark_rdata;
  logic [MARK_BITS-1:0] mark_wdata;
  logic lookup_written;
  mc_entry_t mc_entry;

  // Release pipeline
  logic live;
  logic accept;
  logic [CONTEXT_INDEX_W-1:0] accept_context;
  logic stage_valid;
  afa_rel_op_e stage_op;
  logic stage_has_buffer;
  logic [EBUF_W-1:0] stage_buffer;
  logic [CONTEXT_INDEX_W-1:0] stage_context;
  /* verilator lint_off UNUSEDSIGNAL */
  // Sequence fields are for the reorder unit only
  afa_rx_meta_t stage_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // Context state. The open flags sit in flops, so reset clears them and the chain fields in
  // the RAM need no clearing.
  logic [CONTEXTS-1:0] open_flags;
  open_packet_t ram_state;
  open_packet_t bypass_state;
  logic bypass_valid;
  logic [CONTEXT_INDEX_W-1:0] bypass_context;
  open_packet_t state;
  open_packet_t next_state;
  logic is_open;
  logic next_open;
  logic admit;
  logic [CELLS_W-1:0] grown_cells;
  logic grown_poison;

  logic discard_now;
  afa_ebuf_chain_t discard_now_chain;
  logic complete_now;
  logic complete_poisoned;
  logic admit_drop_now;
  logic poison_drop_now;
  logic overlong_now;
  logic unmapped_now;
  afa_ebuf_packet_t complete_now_packet;
  logic link_now;
  logic link_now_first;
  logic link_now_drop;

  // Take no release in reset. A table access takes the read port for one cycle, in which no
  // release is taken either.
  always_ff @(posedge clk) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign rel.ready = live && discard_room && !mc_start;
  assign accept = rel.valid && rel.ready;
  assign accept_context = rel.meta.mcast ?
      CONTEXT_INDEX_W'(SZ.contexts + 32'(rel.context_id[MC_INDEX_W-1:0])) :
      CONTEXT_INDEX_W'(rel.context_id);

  // Look up the port of a multicast release or a register access
  assign mc_table_read = mc_start || (accept && rel.meta.mcast);
  assign mc_table_raddr = mc_start ? MC_ADDR_W'(mc_addr) : MC_ADDR_W'(rel.meta.mc_group);

  always_ff @(posedge clk) begin
    if (mc_table_read) lookup_group <= mc_table_raddr;
  end

  assign lookup_row = MARK_ROW_W'(32'(lookup_group) >> MARK_BIT_W);
  assign lookup_bit = MARK_BIT_W'(lookup_group);
  assign lookup_written = row_written[lookup_row] && mark_rdata[lookup_bit];
  assign mc_entry = lookup_written ? mc_table_rdata : '0;

  // Set the written mark in the cycle the entry is written
  assign mark_wdata = (row_written[lookup_row] ? mark_rdata : '0) | (MARK_BITS'(1) << lookup_bit);

  afa_ram_1r1w #(
      .DEPTH    (SZ.mc_groups),
      .WIDTH    ($bits(mc_entry_t)),
      .COLLISION("WRITE_FIRST")
  ) u_mc_table (
      .clk  (clk),
      .read (mc_table_read),
      .raddr(mc_table_raddr),
      .rdata(mc_table_rdata),
      .write(mc_finish && mc_write),
      .waddr(lookup_group),
      .wdata(mc_entry_t'(mc_wdata))
  );

  afa_ram_1r1w #(
      .DEPTH    (MARK_ROWS),
      .WIDTH    (MARK_BITS),
      .COLLISION("WRITE_FIRST")
  ) u_mc_marks (
      .clk  (clk),
      .read (mc_table_read),
      .raddr(MARK_ROW_W'(32'(mc_table_raddr) >> MARK_BIT_W)),
      .rdata(mark_rdata),
      .write(mc_finish && mc_write),
      .waddr(lookup_row),
      .wdata(mark_wdata)
  );

  // Finish a register access in the cycle after its read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written <= '0;
      mc_finish   <= 1'b0;
      mc_done     <= 1'b0;
      mc_rdata    <= '0;
    end else begin
      mc_finish <= mc_start;
      mc_done   <= mc_finish;
      if (mc_finish && mc_write) row_written[lookup_row] <= 1'b1;
      if (mc_finish && !mc_write) mc_rdata <= mc_entry;
    end
  end

  // Open packet RAM, read at accept and written one cycle later
  afa_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(open_packet_t)),
      .COLLISION("DISCARD")
  ) u_open (
      .clk  (clk),
      .read (accept),
      .raddr(accept_context),
      .rdata(ram_state),
      .write(stage_valid),
      .waddr(stage_context),
      .wdata(next_state)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) open_flags <= '0;
    else if (stage_valid) open_flags[stage_context] <= next_open;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      bypass_valid <= 1'b0;
    end else begin
      stage_valid  <= accept;
      bypass_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_op         <= rel.op;
      stage_has_buffer <= rel.has_buffer;
      stage_buffer     <= rel.buffer;
      stage_context    <= accept_context;
      stage_meta       <= rel.meta;
    end
    bypass_context <= stage_context;
    bypass_state   <= next_state;
  end

  // The RAM returns the old word for a context written in the cycle it was read
  assign state = (bypass_valid && bypass_context == stage_context) ? bypass_state : ram_state;
  assign is_open = open_flags[stage_context];
  assign admit = free_total > reserve;
  assign grown_cells = state.cells + 1'b1;
  assign grown_poison = state.poison || stage_meta.poison ||
      (state.cells >= CELLS_W'(MAX_PKT_CELLS));

  // Apply one release decision
  always_comb begin
    next_state        = state;
    next_open         = is_open;
    ptr_write         = 1'b0;
    ptr_waddr         = state.tail;
    ptr_wdata         = stage_buffer;
    skip_write        = 1'b0;
    skip_waddr        = state.prior;
    discard_now       = 1'b0;
    discard_now_chain = '{head: stage_buffer, cells: CELLS_W'(1)};
    complete_now      = 1'b0;
    complete_poisoned = 1'b0;
    admit_drop_now    = 1'b0;
    overlong_now      = 1'b0;
    link_now          = 1'b0;
    link_now_first    = 1'b0;
    link_now_drop     = 1'b0;

    unique case (stage_op)
      REL_DELIVER: begin
        if (stage_meta.sop && is_open) begin
          // A start inside an open packet: drop both, the sender lost the end
          ptr_write         = 1'b1;
          discard_now       = 1'b1;
          discard_now_chain = '{head: state.head, cells: grown_cells};
          next_open         = 1'b0;
          link_now          = 1'b1;
          link_now_drop     = 1'b1;
        end else if (stage_meta.sop) begin
          if (!admit) begin
            discard_now    = 1'b1;
            admit_drop_now = 1'b1;
          end else if (stage_meta.eop) begin
            complete_now = 1'b1;
            complete_poisoned = stage_meta.poison;
            next_state = '{
                head: stage_buffer,
                tail: stage_buffer,
                prior: stage_buffer,
                cells: CELLS_W'(1),
                poison: stage_meta.poison
            };
          end else begin
            next_open = 1'b1;
            link_now = 1'b1;
            link_now_first = 1'b1;
            next_state = '{
                head: stage_buffer,
                tail: stage_buffer,
                prior: stage_buffer,
                cells: CELLS_W'(1),
                poison: stage_meta.poison
            };
          end
        end else if (is_open && state.cells >= CELLS_W'(MAX_PKT_CELLS)) begin
          // Free a packet that runs past a maximum packet at once, with the cell
          ptr_write         = 1'b1;
          discard_now       = 1'b1;
          discard_now_chain = '{head: state.head, cells: grown_cells};
          next_open         = 1'b0;
          link_now          = 1'b1;
          link_now_drop     = 1'b1;
          overlong_now      = 1'b1;
        end else if (is_open) begin
          // Link the cell behind the tail, and two places behind the cell before it
          ptr_write         = 1'b1;
          skip_write        = state.cells >= CELLS_W'(2);
          link_now          = 1'b1;
          next_state.tail   = stage_buffer;
          next_state.prior  = state.tail;
          next_state.cells  = grown_cells;
          next_state.poison = grown_poison;
          if (stage_meta.eop) begin
            next_open         = 1'b0;
            complete_now      = 1'b1;
            complete_poisoned = grown_poison;
          end
        end else begin
          discard_now = 1'b1;
        end
      end
      REL_ABORT: begin
        next_open = 1'b0;
        if (is_open) begin
          ptr_write = stage_has_buffer;
          discard_now = 1'b1;
          link_now = 1'b1;
          link_now_drop = 1'b1;
          discard_now_chain = '{
              head: state.head,
              cells: stage_has_buffer ? grown_cells : state.cells
          };
        end else begin
          discard_now = stage_has_buffer;
        end
      end
      default: begin
        discard_now = stage_has_buffer;
      end
    endcase

    if (!stage_valid) begin
      ptr_write      = 1'b0;
      skip_write     = 1'b0;
      discard_now    = 1'b0;
      complete_now   = 1'b0;
      admit_drop_now = 1'b0;
      overlong_now   = 1'b0;
      link_now       = 1'b0;
    end
  end

  // Resolve the output port, a multicast group with no valid entry is dropped
  always_comb begin
    complete_now_packet = '{
        head: next_state.head,
        cells: next_state.cells,
        last_length: stage_meta.length,
        offset2: stage_meta.offset2,
        offset3: stage_meta.offset3,
        source: stage_meta.source,
        tclass: stage_meta.tclass,
        mcast: stage_meta.mcast,
        mc_group: stage_meta.mc_group,
        port: stage_meta.mcast ? mc_entry.port : stage_meta.port
    };
  end

  assign poison_drop_now = (complete_now && complete_poisoned) || overlong_now;
  assign unmapped_now = complete_now && !complete_poisoned && stage_meta.mcast && !mc_entry.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_valid    <= 1'b0;
      complete_valid   <= 1'b0;
      link_valid       <= 1'b0;
      admit_drop       <= 1'b0;
      poison_drop      <= 1'b0;
      mc_unmapped_drop <= 1'b0;
    end else begin
      discard_valid <= discard_now || poison_drop_now || unmapped_now;
      complete_valid <= complete_now && !poison_drop_now && !unmapped_now;
      link_valid <= link_now;
      admit_drop <= admit_drop_now;
      poison_drop <= poison_drop_now;
      mc_unmapped_drop <= unmapped_now;
    end
  end

  always_ff @(posedge clk) begin
    discard <= complete_now ?
    '{head: next_state.head, cells: next_state.cells}
    : discard_now_chain;
    complete <= complete_now_packet;
    link <= '{
        open_index: OPEN_W'(stage_context),
        buffer: stage_buffer,
        head: link_now_first ? stage_buffer : state.head,
        index: link_now_first ? '0 : state.cells,
        last: complete_now && !poison_drop_now && !unmapped_now,
        drop: link_now_drop || poison_drop_now || unmapped_now
    };
  end

endmodule
