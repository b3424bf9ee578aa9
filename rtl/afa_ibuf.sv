// Ingress buffer

module afa_ibuf
  import afa_pkg::*;
  import afa_ibuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    // The unit takes no mode from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input afa_inject_t inject,
    afa_enq_if.sink enq,
    afa_adm_if.responder adm,
    afa_qevt_if.source qevt,
    afa_head_if.source head,
    afa_deq_if.sink deq,
    afa_icell_if.source icell,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned QUEUES = SZ.voqs + MC_QUEUES;
  localparam int unsigned QADDR_W = $clog2(QUEUES);
  localparam int unsigned ROWS = SZ.ibufs / 2;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned BUF_AW = $clog2(SZ.ibufs);
  // Room for the dequeue side's announcements plus one direct one per multicast class
  localparam int unsigned ANNOUNCE_DEPTH = 16;
  localparam int unsigned ANNOUNCE_AW = $clog2(ANNOUNCE_DEPTH);
  localparam logic [15:0] RESERVE_LEAST = 16'(RESERVE_MIN);
  localparam logic [15:0] DEPTH_LIMIT_DEFAULT = 16'(depth_limit_default(SZ.ibufs));

  localparam logic [REG_ADDR_W-1:0] ADDR_FREE_BUFFERS = 'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_RESERVE = 'h001;
  localparam logic [REG_ADDR_W-1:0] ADDR_DEPTH_LIMIT = 'h002;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_CORRECTED = 'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_UNCORRECTABLE = 'h011;
  localparam logic [REG_ADDR_W-1:0] ADDR_POINTER_REPAIRED = 'h012;

  typedef struct packed {
    logic                   mcast;
    logic [VOQ_W-1:0]       voq;
    afa_ibuf_packet_t       packet;
    logic [PKT_COUNT_W-1:0] number;
  } announcement_t;

  // Table clear
  logic                                                          init_active;
  logic                 [               QADDR_W-1:0]             init_queue;

  // Free lists
  logic                 [                       1:0]             free_avail;
  logic                 [                       1:0]             free_pop;
  logic                 [                       1:0]             free_push;
  logic                 [                       1:0][ROW_AW-1:0] free_row;
  logic                 [                       1:0][ROW_AW-1:0] free_push_row;
  logic                 [                       1:0][  ROW_AW:0] free_count;
  logic                 [                  BUF_AW:0]             free_total;

  // Pipelines
  logic                                                          yield;
  logic                                                          read_active;
  logic                                                          read_bank;
  afa_ibuf_enq_commit_t                                          enq_now;
  afa_ibuf_enq_commit_t                                          enq_last;
  afa_ibuf_deq_commit_t                                          deq_last;
  logic                                                          flush_now;
  logic                 [               QADDR_W-1:0]             flush_queue;
  logic                                                          enq_view_read;
  logic                 [               QADDR_W-1:0]             enq_view_addr;
  afa_ibuf_count_t                                               enq_view_count;
  afa_ibuf_link_t       [                 LANES-1:0]             enq_view_head;
  logic                                                          deq_count_read;
  logic                 [               QADDR_W-1:0]             deq_count_addr;
  afa_ibuf_count_t                                               deq_count;
  logic                 [               QADDR_W-1:0]             adm_queue;
  logic                 [               TOTAL_W-1:0]             adm_enqueued;
  logic                 [               TOTAL_W-1:0]             adm_dequeued;

  // Data banks
  logic                                                          data_write;
  logic                                                          data_write_bank;
  logic                 [                ROW_AW-1:0]             data_write_row;
  logic                 [                CELL_W-1:0]             data_write_cell;
  afa_cell_meta_t                                                data_write_meta;
  logic                                                          data_read;
  logic                 [                ROW_AW-1:0]             data_read_row;
  logic                 [                CELL_W-1:0]             data_read_cell;
  afa_cell_meta_t                                                data_read_meta;
  logic                                                          data_corrected;
  logic                                                          data_uncorrectable;
  logic                                                          data_read_last;

  // Next pointers and packet table
  logic                                                          link_write;
  logic                 [                BUF_AW-1:0]             link_write_addr;
  afa_ibuf_link_t                                                link_write_entry;
  logic                                                          deq_link_read;
  logic                 [                BUF_AW-1:0]             deq_link_addr;
  logic                                                          walk_link_read;
  logic                 [                BUF_AW-1:0]             walk_link_addr;
  afa_ibuf_link_t                                                link_read_entry;
  logic                                                          link_corrected;
  logic                                                          link_repaired;
  logic                                                          link_lost;
  logic                                                          link_read_last;
  logic                                                          packet_write;
  logic                 [                BUF_AW-1:0]             packet_write_addr;
  afa_ibuf_packet_t                                              packet_write_entry;
  logic                                                          packet_read;
  logic                 [                BUF_AW-1:0]             packet_read_addr;
  afa_ibuf_packet_t                                              packet_read_entry;

  // Free path
  logic                                                          deq_free;
  logic                 [                BUF_AW-1:0]             deq_free_buffer;
  logic                                                          walk_free;
  logic                 [                BUF_AW-1:0]             walk_free_buffer;
  logic                                                          flush_push;
  afa_ibuf_flush_t                                               flush_entry;
  logic                 [                       2:0]             flush_queued;

  // Events and announcements
  logic                                                          event_valid;
  logic                                                          event_mcast;
  logic                 [                 VOQ_W-1:0]             event_voq;
  logic                                                          event_sop;
  logic                                                          event_eop;
  logic                 [           PKT_UNITS_W-1:0]             event_pkt_units;
  logic                 [                       2:0]             event_units;
  logic                 [               COUNT_W-1:0]             event_enqueued;
  logic                                                          event_ahead;
  logic                                                          direct_valid;
  logic                                                          direct_mcast;
  logic                 [                 VOQ_W-1:0]             direct_voq;
  afa_ibuf_packet_t                                              direct_packet;
  logic                 [           PKT_COUNT_W-1:0]             direct_number;
  logic                                                          announce_valid;
  logic                                                          announce_mcast;
  logic                 [                 VOQ_W-1:0]             announce_voq;
  afa_ibuf_packet_t                                              announce_packet;
  logic                 [           PKT_COUNT_W-1:0]             announce_number;
  announcement_t        [        ANNOUNCE_DEPTH-1:0]             announce_fifo;
  logic                 [$clog2(ANNOUNCE_DEPTH)-1:0]             announce_write;
  logic                 [$clog2(ANNOUNCE_DEPTH)-1:0]             announce_read;
  logic                 [  $clog2(ANNOUNCE_DEPTH):0]             announce_count;

  // Registers and counters
  logic                 [                      15:0]             reserve;
  logic                 [                      15:0]             depth_limit;
  logic                 [            REG_DATA_W-1:0]             ecc_corrected;
  logic                 [            REG_DATA_W-1:0]             ecc_uncorrectable;
  logic                 [            REG_DATA_W-1:0]             pointer_repaired;
  logic                                                          count_corrected;
  logic                                                          count_data_lost;
  logic                                                          count_repaired;
  logic                                                          count_link_lost;
  logic                                                          adm_query_last;
  logic                                                          below_reserve;

  // Clear the queue tables one entry a cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_queue  <= '0;
    end else if (init_active) begin
      init_queue <= init_queue + 1'b1;
      if (init_queue == QADDR_W'(QUEUES - 1)) init_active <= 1'b0;
    end
  end

  // Free lists, one per bank
  for (genvar b = 0; b < 2; b++) begin : g_free
    assign free_push[b] = (deq_free && deq_free_buffer[0] == 1'(b))
        || (walk_free && walk_free_buffer[0] == 1'(b));
    assign free_push_row[b] = (deq_free && deq_free_buffer[0] == 1'(b))
        ? deq_free_buffer[BUF_AW-1:1] : walk_free_buffer[BUF_AW-1:1];

    afa_ibuf_free #(
        .ROWS(ROWS)
    ) u_free (
        .clk     (clk),
        .rst_n   (rst_n),
        .pop     (free_pop[b]),
        .avail   (free_avail[b]),
        .head_row(free_row[b]),
        .push    (free_push[b]),
        .push_row(free_push_row[b]),
        .count   (free_count[b])
    );
  end

  assign free_total = (BUF_AW + 1)'(free_count[0]) + (BUF_AW + 1)'(free_count[1]);

  afa_ibuf_enq #(
      .SZ(SZ)
  ) u_enq (
      .clk            (clk),
      .rst_n          (rst_n),
      .enq            (enq),
      .init_active    (init_active),
      .init_queue     (init_queue),
      .free_avail     (free_avail),
      .free_row       (free_row),
      .free_count     (free_count),
      .free_pop       (free_pop),
      .read_active    (read_active),
      .read_bank      (read_bank),
      .yield          (yield),
      .data_write     (data_write),
      .data_bank      (data_write_bank),
      .data_row       (data_write_row),
      .data_cell      (data_write_cell),
      .data_meta      (data_write_meta),
      .link_write     (link_write),
      .link_addr      (link_write_addr),
      .link_entry     (link_write_entry),
      .packet_write   (packet_write),
      .packet_addr    (packet_write_addr),
      .packet_entry   (packet_write_entry),
      .enq_now        (enq_now),
      .enq_last       (enq_last),
      .deq_last       (deq_last),
      .flush_now      (flush_now),
      .flush_queue    (flush_queue),
      .deq_count_read (deq_count_read),
      .deq_count_addr (deq_count_addr),
      .deq_count      (deq_count),
      .view_read      (enq_view_read),
      .view_addr      (enq_view_addr),
      .view_count     (enq_view_count),
      .view_head      (enq_view_head),
      .adm_addr       (adm_queue),
      .adm_cells      (adm_enqueued),
      .event_valid    (event_valid),
      .event_mcast    (event_mcast),
      .event_voq      (event_voq),
      .event_sop      (event_sop),
      .event_eop      (event_eop),
      .event_pkt_units(event_pkt_units),
      .event_units    (event_units),
      .event_enqueued (event_enqueued),
      .event_ahead    (event_ahead),
      .direct_valid   (direct_valid),
      .direct_mcast   (direct_mcast),
      .direct_voq     (direct_voq),
      .direct_packet  (direct_packet),
      .direct_number  (direct_number)
  );

  afa_ibuf_deq #(
      .SZ(SZ)
  ) u_deq (
      .clk               (clk),
      .rst_n             (rst_n),
      .deq               (deq),
      .init_active       (init_active),
      .init_queue        (init_queue),
      .yield             (yield),
      .flush_queued      (flush_queued),
      .read_active       (read_active),
      .read_bank         (read_bank),
      .enq_now           (enq_now),
      .enq_last          (enq_last),
      .deq_last          (deq_last),
      .flush_now         (flush_now),
      .flush_queue       (flush_queue),
      .view_read         (enq_view_read),
      .view_addr         (enq_view_addr),
      .view_count        (enq_view_count),
      .view_head         (enq_view_head),
      .count_read        (deq_count_read),
      .count_addr        (deq_count_addr),
      .count_rdata       (deq_count),
      .adm_addr          (adm_queue),
      .adm_cells         (adm_dequeued),
      .data_read         (data_read),
      .data_row          (data_read_row),
      .data_cell         (data_read_cell),
      .data_meta         (data_read_meta),
      .data_uncorrectable(data_uncorrectable),
      .link_read         (deq_link_read),
      .link_addr         (deq_link_addr),
      .link_entry        (link_read_entry),
      .packet_read       (packet_read),
      .packet_addr       (packet_read_addr),
      .packet_entry      (packet_read_entry),
      .free_push         (deq_free),
      .free_buffer       (deq_free_buffer),
      .flush_push        (flush_push),
      .flush_entry       (flush_entry),
      .icell             (icell),
      .announce_valid    (announce_valid),
      .announce_mcast    (announce_mcast),
      .announce_voq      (announce_voq),
      .announce_packet   (announce_packet),
      .announce_number   (announce_number)
  );

  afa_ibuf_flush #(
      .SZ(SZ)
  ) u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (flush_push),
      .entry        (flush_entry),
      .queued       (flush_queued),
      .link_busy    (deq_link_read || yield),
      .link_read    (walk_link_read),
      .link_addr    (walk_link_addr),
      .link_entry   (link_read_entry),
      .link_lost    (link_lost),
      .deq_free     (deq_free),
      .deq_free_bank(deq_free_buffer[0]),
      .free_push    (walk_free),
      .free_buffer  (walk_free_buffer)
  );

  afa_ibuf_data #(
      .ROWS(ROWS)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .inject            (inject),
      .write             (data_write),
      .write_bank        (data_write_bank),
      .write_row         (data_write_row),
      .write_data        (data_write_cell),
      .write_meta        (data_write_meta),
      .read              (data_read),
      .read_bank         (read_bank),
      .read_row          (data_read_row),
      .read_data         (data_read_cell),
      .read_meta         (data_read_meta),
      .read_corrected    (data_corrected),
      .read_uncorrectable(data_uncorrectable)
  );

  afa_ibuf_ptr #(
      .BUFFERS(SZ.ibufs)
  ) u_ptr (
      .clk      (clk),
      .rst_n    (rst_n),
      .inject   (inject),
      .write    (link_write),
      .waddr    (link_write_addr),
      .wdata    (link_write_entry),
      .read     (deq_link_read || walk_link_read),
      .raddr    (deq_link_read ? deq_link_addr : walk_link_addr),
      .rdata    (link_read_entry),
      .corrected(link_corrected),
      .repaired (link_repaired),
      .lost     (link_lost)
  );

  // Length and group of a packet beyond the lookahead, kept at the last buffer of the packet one
  // lookahead before it
  afa_ram_1r1w #(
      .DEPTH(SZ.ibufs),
      .WIDTH($bits(afa_ibuf_packet_t))
  ) u_packet (
      .clk  (clk),
      .read (packet_read),
      .raddr(packet_read_addr),
      .rdata(packet_read_entry),
      .write(packet_write),
      .waddr(packet_write_addr),
      .wdata(packet_write_entry)
  );

  // Admission answer two cycles after the query, free levels every cycle
  assign adm_queue = adm.query_mcast
      ? QADDR_W'(SZ.voqs) + QADDR_W'(adm.query_voq[CLASS_W-1:0])
      : QADDR_W'(adm.query_voq);

  assign below_reserve = 32'(free_total) < 32'(reserve);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adm_query_last        <= 1'b0;
      adm.answer_valid      <= 1'b0;
      adm.answer_over_limit <= 1'b0;
      adm.free_low          <= 1'b1;
      adm.free_spare        <= '0;
    end else begin
      adm_query_last        <= adm.query_valid;
      adm.answer_valid      <= adm_query_last;
      adm.answer_over_limit <= 32'(TOTAL_W'(adm_enqueued - adm_dequeued)) > 32'(depth_limit);
      adm.free_low          <= below_reserve;
      adm.free_spare        <= below_reserve ? '0 : IBUF_W'(32'(free_total) - 32'(reserve));
    end
  end

  // Enqueue events
  assign qevt.valid = event_valid;
  assign qevt.mcast = event_mcast;
  assign qevt.voq = event_voq;
  assign qevt.sop = event_sop;
  assign qevt.eop = event_eop;
  assign qevt.cell_units = event_units;
  assign qevt.pkt_units = event_pkt_units;
  assign qevt.enqueued = event_enqueued;
  assign qevt.ahead = event_ahead;

  // Head announcements, the dequeue side first when both arrive together
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announce_write <= '0;
      announce_read  <= '0;
      announce_count <= '0;
      head.valid     <= 1'b0;
    end else begin
      announce_write <= announce_write + ANNOUNCE_AW'(announce_valid) + ANNOUNCE_AW'(direct_valid);
      announce_read <= announce_read + ANNOUNCE_AW'(announce_count != '0);
      announce_count <= announce_count + (ANNOUNCE_AW + 1)'(announce_valid)
          + (ANNOUNCE_AW + 1)'(direct_valid) - (ANNOUNCE_AW + 1)'(announce_count != '0);
      head.valid <= announce_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (announce_valid) begin
      announce_fifo[announce_write] <= '{
          mcast: announce_mcast,
          voq: announce_voq,
          packet: announce_packet,
          number: announce_number
      };
    end
    if (direct_valid) begin
      announce_fifo[announce_write+ANNOUNCE_AW'(announce_valid)] <= '{
          mcast: direct_mcast,
          voq: direct_voq,
          packet: direct_packet,
          number: direct_number
      };
    end
    head.mcast     <= announce_fifo[announce_read].mcast;
    head.voq       <= announce_fifo[announce_read].voq;
    head.pkt_units <= announce_fifo[announce_read].packet.pkt_units;
    head.mc_group  <= announce_fifo[announce_read].packet.mc_group;
    head.number    <= announce_fifo[announce_read].number;
  end

  // Error counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_read_last <= 1'b0;
      link_read_last <= 1'b0;
    end else begin
      data_read_last <= data_read;
      link_read_last <= deq_link_read || walk_link_read;
    end
  end

  assign count_corrected = (data_read_last && data_corrected)
      || (link_read_last && link_corrected && !link_repaired && !link_lost);
  assign count_data_lost = data_read_last && data_uncorrectable;
  assign count_repaired = link_read_last && link_repaired;
  assign count_link_lost = link_read_last && link_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) events <= '0;
    else events <= {count_link_lost, count_repaired, count_data_lost, count_corrected};
  end

  // Register window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack          <= 1'b0;
      regs.rdata        <= '0;
      reserve           <= RESERVE_LEAST;
      depth_limit       <= DEPTH_LIMIT_DEFAULT;
      ecc_corrected     <= '0;
      ecc_uncorrectable <= '0;
      pointer_repaired  <= '0;
    end else begin
      regs.ack   <= regs.req && !regs.ack;
      regs.rdata <= '0;
      if (regs.req && !regs.ack && regs.write) begin
        // Store a lower reserve as the least one, which every admitted packet needs
        if (regs.addr == ADDR_RESERVE) begin
          reserve <= (regs.wdata[15:0] < RESERVE_LEAST) ? RESERVE_LEAST : regs.wdata[15:0];
        end
        if (regs.addr == ADDR_DEPTH_LIMIT) depth_limit <= regs.wdata[15:0];
      end
      if (regs.req && !regs.write) begin
        case (regs.addr)
          ADDR_FREE_BUFFERS: regs.rdata <= REG_DATA_W'(free_total);
          ADDR_RESERVE: regs.rdata <= REG_DATA_W'(reserve);
          ADDR_DEPTH_LIMIT: regs.rdata <= REG_DATA_W'(depth_limit);
          ADDR_ECC_CORRECTED: regs.rdata <= ecc_corrected;
          ADDR_ECC_UNCORRECTABLE: regs.rdata <= ecc_uncorrectable;
          ADDR_POINTER_REPAIRED: regs.rdata <= pointer_repaired;
          default: regs.rdata <= '0;
        endcase
      end
      ecc_corrected <= ecc_corrected + REG_DATA_W'(data_read_last && data_corrected)
          + REG_DATA_W'(link_read_last && link_corrected && !link_repaired && !link_lost);
      ecc_uncorrectable <= ecc_uncorrectable + REG_DATA_W'(count_data_lost)
          + REG_DATA_W'(count_link_lost);
      pointer_repaired <= pointer_repaired + REG_DATA_W'(count_repaired);
    end
  end

endmodule
