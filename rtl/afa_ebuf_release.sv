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
  localparam int unsigned SWEEP_DEPTH = (SZ.mc_groups > CONTEXTS) ? SZ.mc_groups : CONTEXTS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_DEPTH);

  typedef struct packed {
    logic               open;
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

  // Multicast port table and open packets, cleared by a sweep after reset
  logic sweep_done;
  logic [SWEEP_W-1:0] sweep_index;
  logic mc_pending;
  logic mc_read_issued;
  logic mc_table_write;
  logic [MC_ADDR_W-1:0] mc_table_waddr;
  mc_entry_t mc_table_wdata;
  logic mc_table_read;
  logic [MC_ADDR_W-1:0] mc_table_raddr;
  mc_entry_t mc_table_rdata;

  // Release pipeline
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

  // Context state
  logic open_write;
  logic [CONTEXT_INDEX_W-1:0] open_waddr;
  open_packet_t open_wdata;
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
  logic unmapped_now;
  afa_ebuf_packet_t complete_now_packet;
  logic link_now;
  logic link_now_first;
  logic link_now_drop;

  assign rel.ready = sweep_done && discard_room;
  assign accept = rel.valid && rel.ready;
  assign accept_context = rel.meta.mcast ?
      CONTEXT_INDEX_W'(SZ.contexts + 32'(rel.context_id[MC_INDEX_W-1:0])) :
      CONTEXT_INDEX_W'(rel.context_id);

  // Table port use, the release lookup wins the read port
  assign mc_table_read = accept || (mc_pending && !mc_write && sweep_done && !mc_read_issued);
  assign mc_table_raddr = accept ? MC_ADDR_W'(rel.meta.mc_group) : MC_ADDR_W'(mc_addr);
  assign mc_table_write = (!sweep_done && 32'(sweep_index) < SZ.mc_groups)
      || (mc_pending && mc_write);
  assign mc_table_waddr = sweep_done ? MC_ADDR_W'(mc_addr) : MC_ADDR_W'(sweep_index);
  assign mc_table_wdata = sweep_done ? mc_entry_t'(mc_wdata) : '0;

  afa_ram_1r1w #(
      .DEPTH(SZ.mc_groups),
      .WIDTH($bits(mc_entry_t))
  ) u_mc_table (
      .clk  (clk),
      .read (mc_table_read),
      .raddr(mc_table_raddr),
      .rdata(mc_table_rdata),
      .write(mc_table_write),
      .waddr(mc_table_waddr),
      .wdata(mc_table_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_done     <= 1'b0;
      sweep_index    <= '0;
      mc_pending     <= 1'b0;
      mc_read_issued <= 1'b0;
      mc_done        <= 1'b0;
      mc_rdata       <= '0;
    end else begin
      mc_done <= 1'b0;
      if (!sweep_done) begin
        sweep_index <= sweep_index + 1'b1;
        if (sweep_index == SWEEP_W'(SWEEP_DEPTH - 1)) sweep_done <= 1'b1;
      end

      // Serve one register access at a time
      if (mc_start) mc_pending <= 1'b1;
      if (mc_pending && sweep_done) begin
        if (mc_write) begin
          mc_pending <= 1'b0;
          mc_done    <= 1'b1;
        end else if (mc_read_issued) begin
          mc_rdata       <= mc_table_rdata;
          mc_pending     <= 1'b0;
          mc_read_issued <= 1'b0;
          mc_done        <= 1'b1;
        end else if (!accept) begin
          mc_read_issued <= 1'b1;
        end
      end
    end
  end

  // Open packet RAM, read at accept and written one cycle later
  assign open_write = stage_valid || (!sweep_done && 32'(sweep_index) < CONTEXTS);
  assign open_waddr = sweep_done ? stage_context : CONTEXT_INDEX_W'(sweep_index);
  assign open_wdata = sweep_done ? next_state : '0;

  afa_ram_1r1w #(
      .DEPTH(CONTEXTS),
      .WIDTH($bits(open_packet_t)),
      .COLLISION("DISCARD")
  ) u_open (
      .clk  (clk),
      .read (accept),
      .raddr(accept_context),
      .rdata(ram_state),
      .write(open_write),
      .waddr(open_waddr),
      .wdata(open_wdata)
  );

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
  assign is_open = state.open;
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
                open: 1'b0,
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
                open: 1'b0,
                head: stage_buffer,
                tail: stage_buffer,
                prior: stage_buffer,
                cells: CELLS_W'(1),
                poison: stage_meta.poison
            };
          end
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
      link_now       = 1'b0;
    end

    next_state.open = next_open;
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
        port: stage_meta.mcast ? mc_table_rdata.port : stage_meta.port
    };
  end

  assign poison_drop_now = complete_now && complete_poisoned;
  assign unmapped_now = complete_now && !complete_poisoned && stage_meta.mcast &&
      !mc_table_rdata.valid;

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
