// Egress buffer

module afa_ebuf
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The buffer has no mode register, the port list is shared by every unit
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input afa_inject_t inject,
    afa_rxcell_if.sink rx_data,
    afa_rdesc_if.source rdesc,
    afa_rel_if.sink rel,
    afa_police_if.sink police,
    output logic [31:0] port_full,
    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [CELL_W-1:0] m_axis_tdata,
    output logic [CELL_BYTES-1:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [31:0] m_axis_tuser,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned BANK_DEPTH = SZ.ebufs / DATA_BANKS;
  localparam int unsigned INDEX_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);

  // Arrival stage
  logic live;
  logic arrive_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The link has checked both CRCs and fc is link state, so they are not stored
  afa_header_t arrive_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_W-1:0] arrive_payload;
  logic arrive_done;
  logic write_found;
  logic [BANK_W-1:0] write_bank;
  logic [EBUF_W-1:0] write_buffer;
  logic [DATA_BANKS-1:0] bank_read;
  logic [DATA_BANKS-1:0] bank_open;
  logic [DATA_BANKS-1:0] bank_choice;
  logic [DATA_BANKS-1:0] bank_fallback;

  // Free lists
  logic [DATA_BANKS-1:0] free_push;
  logic [DATA_BANKS-1:0] free_pop;
  logic [DATA_BANKS-1:0] free_valid;
  logic [DATA_BANKS-1:0][INDEX_W-1:0] free_index;
  logic [DATA_BANKS-1:0][BANK_COUNT_W-1:0] free_count;
  logic [DATA_BANKS-1:0][INDEX_W-1:0] push_index;
  logic [EBUF_W:0] free_total;
  logic [1:0] release_push;
  logic [1:0][EBUF_W-1:0] release_buffer;

  // Buffer reads
  logic read_request;
  logic read_second;
  logic [1:0][BANK_W-1:0] read_bank;
  logic read_yield;
  logic [1:0] data_read;
  logic [1:0][INDEX_W-1:0] data_read_index;
  logic [1:0][CODE_W-1:0] data_code;

  // Pointers
  logic ptr_write;
  logic [EBUF_W-1:0] ptr_waddr;
  logic [EBUF_W-1:0] ptr_wdata;
  logic ptr_read;
  logic [EBUF_W-1:0] ptr_raddr;
  logic [EBUF_W-1:0] ptr_next;
  logic ptr_corrected;
  logic ptr_broken;
  logic skip_write;
  logic [EBUF_W-1:0] skip_waddr;
  logic [EBUF_W-1:0] ptr_skip;
  logic skip_corrected;
  logic skip_broken;

  // Packets between the stages
  logic discard_valid;
  afa_ebuf_chain_t discard;
  logic discard_room;
  logic complete_valid;
  afa_ebuf_packet_t complete;
  logic pick_fire;
  logic pop_enable;
  logic popped_valid;
  afa_ebuf_packet_t popped;
  logic link_valid;
  afa_ebuf_link_t link;
  logic adopt;
  logic [SLOT_W-1:0] adopt_slot;
  logic copy_valid;
  logic copy_queued;
  logic [EBUF_W-1:0] copy_buffer;
  logic [SLOT_W-1:0] copy_slot;
  logic copy_take;
  logic catchup_valid;
  afa_ebuf_chain_t catchup;
  logic [SLOT_W-1:0] catchup_slot;
  logic catchup_take;
  logic catchup_push;
  logic [EBUF_W-1:0] catchup_buffer;
  logic [SLOT_W-1:0] push_slot;
  logic catchup_busy;
  logic catchup_resume;
  afa_ebuf_chain_t resume;
  logic [SLOT_W-1:0] busy_slot;
  logic copy_checked;
  logic [SLOT_W-1:0] checked_slot;
  logic [EBUF_W-1:0] walk_head_buffer;
  logic walk_early;
  logic commit_ready;
  logic copies_done;
  logic [SLOT_W-1:0] match_slot;
  logic marker_taken;
  logic early_done;
  logic [SLOT_W-1:0] done_slot;
  logic spent_valid;
  logic [EBUF_W-1:0] spent_buffer;
  logic spent_take;
  logic [1:0] row_write;
  logic [1:0][STAGE_ADDR_W-1:0] stage_waddr;
  logic [1:0][CODE_W-1:0] stage_wdata;
  logic commit_valid;
  afa_ebuf_commit_t commit;
  logic [CELLS_W-1:0] release_rows;
  logic packet_done;

  // Registers and counts
  logic [EBUF_W:0] reserve;
  logic [EBUF_W:0] port_threshold;
  logic [EBUF_W:0] full_level;
  logic [31:0] queue_full;
  logic buffers_low;
  logic [31:0] class_weight;
  logic mc_start;
  logic mc_write;
  logic [MC_GROUP_W-1:0] mc_addr;
  logic [5:0] mc_wdata;
  logic mc_done;
  logic [5:0] mc_rdata;
  logic admit_drop;
  logic police_drop;
  afa_police_units_t police_start;
  afa_police_units_t police_ceiling;
  afa_rel_if admitted ();
  logic poison_drop;
  logic mc_unmapped_drop;
  logic ecc_drop;
  logic tx_packet;
  logic [6:0] corrected_words;

  // Hold the arriving cell until a buffer and the descriptor slot are free
  assign rx_data.ready = live && (!arrive_valid || arrive_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live         <= 1'b0;
      arrive_valid <= 1'b0;
    end else begin
      live <= 1'b1;
      if (rx_data.ready) arrive_valid <= rx_data.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_data.ready && rx_data.valid) begin
      arrive_header  <= rx_data.header;
      arrive_payload <= rx_data.payload;
    end
  end

  // Steer the write away from the banks being read, or make the reads yield. Cells with an even
  // sequence number go to banks 0 and 1 and odd ones to banks 2 and 3 while they can, so the
  // cells of a packet alternate between the halves and a walk reads them two at a time.
  always_comb begin
    for (int b = 0; b < DATA_BANKS; b++) begin
      bank_read[b] = (read_request && read_bank[0] == BANK_W'(b)) ||
          (read_second && read_bank[1] == BANK_W'(b));
      bank_open[b] = free_valid[b] && !bank_read[b];
    end
    bank_choice   = bank_open;
    bank_fallback = free_valid;
    if (arrive_header.seq[0]) begin
      if (bank_open[3:2] != '0) bank_choice = {bank_open[3:2], 2'b00};
      if (free_valid[3:2] != '0) bank_fallback = {free_valid[3:2], 2'b00};
    end else begin
      if (bank_open[1:0] != '0) bank_choice = {2'b00, bank_open[1:0]};
      if (free_valid[1:0] != '0) bank_fallback = {2'b00, free_valid[1:0]};
    end

    write_found = 1'b1;
    write_bank  = '0;
    read_yield  = 1'b0;
    if (bank_choice != '0) begin
      write_bank = emptier_bank(bank_choice, free_count);
    end else if (bank_fallback != '0) begin
      write_bank = emptier_bank(bank_fallback, free_count);
      read_yield = arrive_valid && (!rdesc.valid || rdesc.ready);
    end else begin
      write_found = 1'b0;
    end
  end

  assign arrive_done  = arrive_valid && write_found && (!rdesc.valid || rdesc.ready);
  assign write_buffer = EBUF_W'({free_index[write_bank], write_bank});

  // Pick the bank with more free buffers among the candidates, which all sit in one half
  function automatic logic [BANK_W-1:0] emptier_bank(
      input logic [DATA_BANKS-1:0] candidates,
      input logic [DATA_BANKS-1:0][BANK_COUNT_W-1:0] counts);
    logic [BANK_W-1:0] pick;
    if (candidates[1:0] == '0) begin
      pick = (candidates[3] && (!candidates[2] || counts[3] > counts[2])) ? 2'd3 : 2'd2;
    end else begin
      pick = (candidates[1] && (!candidates[0] || counts[1] > counts[0])) ? 2'd1 : 2'd0;
    end
    return pick;
  endfunction

  afa_ebuf_data #(
      .SZ(SZ)
  ) u_data (
      .clk        (clk),
      .rst_n      (rst_n),
      .inject     (inject),
      .write      (arrive_done),
      .write_bank (write_bank),
      .write_index(free_index[write_bank]),
      .write_data (arrive_payload),
      .read       (data_read),
      .read_bank  (read_bank),
      .read_index (data_read_index),
      .read_code  (data_code)
  );

  // Hand the stored cell to the reorder unit
  always_ff @(posedge clk) begin
    if (!rst_n) rdesc.valid <= 1'b0;
    else if (arrive_done) rdesc.valid <= 1'b1;
    else if (rdesc.ready) rdesc.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (arrive_done) begin
      rdesc.buffer <= write_buffer;
      rdesc.meta <= '{
          mcast: arrive_header.cell_type == CELL_MCAST,
          source: arrive_header.source,
          mc_group: (arrive_header.cell_type == CELL_MCAST) ? arrive_header.dest : '0,
          port: arrive_header.port,
          tclass: arrive_header.tclass,
          seq: arrive_header.seq,
          epoch: arrive_header.epoch,
          sop: arrive_header.sop,
          eop: arrive_header.eop,
          poison: arrive_header.poison,
          length: arrive_header.length,
          offset2: arrive_header.offset2,
          offset3: arrive_header.offset3
      };
    end
  end

  // Free lists, one per bank. The two buffers freed in one cycle come from different banks,
  // because they were read in the same cycle.
  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_free
    logic second_push;

    assign second_push = release_push[1] && release_buffer[1][BANK_W-1:0] == BANK_W'(b);
    assign free_pop[b] = arrive_done && write_bank == BANK_W'(b);
    assign free_push[b] = second_push ||
        (release_push[0] && release_buffer[0][BANK_W-1:0] == BANK_W'(b));
    assign push_index[b] = second_push ? release_buffer[1][INDEX_W+BANK_W-1:BANK_W] :
        release_buffer[0][INDEX_W+BANK_W-1:BANK_W];

    afa_ebuf_free #(
        .DEPTH(BANK_DEPTH)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (free_push[b]),
        .push_index(push_index[b]),
        .pop       (free_pop[b]),
        .head_valid(free_valid[b]),
        .head_index(free_index[b]),
        .count     (free_count[b])
    );
  end

  always_comb begin
    free_total = '0;
    for (int b = 0; b < DATA_BANKS; b++) free_total += (EBUF_W + 1)'(free_count[b]);
  end

  afa_ebuf_ptr #(
      .SZ(SZ)
  ) u_ptr (
      .clk           (clk),
      .rst_n         (rst_n),
      .inject        (inject),
      .write         (ptr_write),
      .waddr         (ptr_waddr),
      .wdata         (ptr_wdata),
      .skip_write    (skip_write),
      .skip_waddr    (skip_waddr),
      .read          (ptr_read),
      .raddr         (ptr_raddr),
      .next          (ptr_next),
      .corrected     (ptr_corrected),
      .broken        (ptr_broken),
      .skip          (ptr_skip),
      .skip_corrected(skip_corrected),
      .skip_broken   (skip_broken)
  );

  // Refuse the packets of a flow beyond its credit. The flow of a start is looked up while its
  // cell is offered, ahead of the release.
  afa_ebuf_police #(
      .SZ(SZ)
  ) u_police (
      .clk(clk),
      .rst_n(rst_n),
      .upstream(rel),
      .downstream(admitted.source),
      .police(police),
      .arrival(rx_data.valid && rx_data.header.cell_type != CELL_MCAST && rx_data.header.sop),
      .arrival_source(rx_data.header.source),
      .arrival_port(rx_data.header.port),
      .arrival_class(rx_data.header.tclass),
      .start(police_start),
      .ceiling(police_ceiling),
      .police_drop(police_drop)
  );

  afa_ebuf_release #(
      .SZ(SZ)
  ) u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .rel             (admitted.sink),
      .free_total      (free_total),
      .reserve         (reserve),
      .discard_room    (discard_room),
      .mc_start        (mc_start),
      .mc_write        (mc_write),
      .mc_addr         (mc_addr),
      .mc_wdata        (mc_wdata),
      .mc_done         (mc_done),
      .mc_rdata        (mc_rdata),
      .ptr_write       (ptr_write),
      .ptr_waddr       (ptr_waddr),
      .ptr_wdata       (ptr_wdata),
      .skip_write      (skip_write),
      .skip_waddr      (skip_waddr),
      .discard_valid   (discard_valid),
      .discard         (discard),
      .complete_valid  (complete_valid),
      .complete        (complete),
      .link_valid      (link_valid),
      .link            (link),
      .admit_drop      (admit_drop),
      .poison_drop     (poison_drop),
      .mc_unmapped_drop(mc_unmapped_drop)
  );

  afa_ebuf_early u_early (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_valid    (link_valid),
      .link          (link),
      .adopt         (adopt),
      .adopt_slot    (adopt_slot),
      .copy_valid    (copy_valid),
      .copy_buffer   (copy_buffer),
      .copy_slot     (copy_slot),
      .copy_queued   (copy_queued),
      .copy_take     (copy_take),
      .catchup_valid (catchup_valid),
      .catchup       (catchup),
      .catchup_slot  (catchup_slot),
      .catchup_take  (catchup_take),
      .catchup_push  (catchup_push),
      .catchup_buffer(catchup_buffer),
      .push_slot     (push_slot),
      .catchup_busy  (catchup_busy),
      .catchup_resume(catchup_resume),
      .resume        (resume),
      .busy_slot     (busy_slot),
      .copy_checked  (copy_checked),
      .checked_slot  (checked_slot),
      .walk_head     (walk_head_buffer),
      .walk_early    (walk_early),
      .commit_ready  (commit_ready),
      .copies_done   (copies_done),
      .match_slot    (match_slot),
      .marker_taken  (marker_taken),
      .early_done    (early_done),
      .done_slot     (done_slot),
      .spent_valid   (spent_valid),
      .spent_buffer  (spent_buffer),
      .spent_take    (spent_take)
  );


  afa_ebuf_queue #(
      .SZ(SZ)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .enqueue_valid (complete_valid),
      .enqueue       (complete),
      .class_weight  (class_weight),
      .port_threshold(port_threshold),
      .pop_enable    (pop_enable),
      .pick_fire     (pick_fire),
      .popped_valid  (popped_valid),
      .popped        (popped),
      .port_full     (queue_full)
  );

  // Hold every shaper while the buffer runs low. Cells that wait in the reorder, such as the
  // first cells of every context during the skew hold after reset, are in no output queue, so
  // the queue counts alone let the ports grant beyond the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffers_low <= 1'b0;
    end else begin
      buffers_low <= free_total <= full_level;
    end
  end

  assign port_full = queue_full | {32{buffers_low}};

  afa_ebuf_read #(
      .SZ(SZ)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .discard_valid   (discard_valid),
      .discard         (discard),
      .discard_room    (discard_room),
      .pick_fire       (pick_fire),
      .pop_enable      (pop_enable),
      .popped_valid    (popped_valid),
      .popped          (popped),
      .ptr_read        (ptr_read),
      .ptr_raddr       (ptr_raddr),
      .ptr_next        (ptr_next),
      .ptr_corrected   (ptr_corrected),
      .ptr_broken      (ptr_broken),
      .ptr_skip        (ptr_skip),
      .skip_corrected  (skip_corrected),
      .skip_broken     (skip_broken),
      .read_request    (read_request),
      .read_second     (read_second),
      .read_bank       (read_bank),
      .read_yield      (read_yield),
      .data_read       (data_read),
      .data_read_index (data_read_index),
      .data_code       (data_code),
      .free_push       (release_push),
      .free_buffer     (release_buffer),
      .adopt           (adopt),
      .adopt_slot      (adopt_slot),
      .copy_valid      (copy_valid),
      .copy_queued     (copy_queued),
      .copy_buffer     (copy_buffer),
      .copy_slot       (copy_slot),
      .copy_take       (copy_take),
      .catchup_valid   (catchup_valid),
      .catchup         (catchup),
      .catchup_slot    (catchup_slot),
      .catchup_take    (catchup_take),
      .catchup_push    (catchup_push),
      .catchup_buffer  (catchup_buffer),
      .push_slot       (push_slot),
      .catchup_busy    (catchup_busy),
      .catchup_resume  (catchup_resume),
      .resume          (resume),
      .busy_slot       (busy_slot),
      .copy_checked    (copy_checked),
      .checked_slot    (checked_slot),
      .walk_head_buffer(walk_head_buffer),
      .walk_early      (walk_early),
      .commit_ready    (commit_ready),
      .copies_done     (copies_done),
      .match_slot      (match_slot),
      .marker_taken    (marker_taken),
      .spent_valid     (spent_valid),
      .spent_buffer    (spent_buffer),
      .spent_take      (spent_take),
      .row_write       (row_write),
      .stage_waddr     (stage_waddr),
      .stage_wdata     (stage_wdata),
      .commit_valid    (commit_valid),
      .commit          (commit),
      .release_rows    (release_rows),
      .packet_done     (packet_done),
      .corrected_words (corrected_words)
  );

  afa_ebuf_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_write    (row_write),
      .stage_waddr  (stage_waddr),
      .stage_wdata  (stage_wdata),
      .commit_valid (commit_valid),
      .commit       (commit),
      .release_rows (release_rows),
      .packet_done  (packet_done),
      .early_done   (early_done),
      .done_slot    (done_slot),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .tx_packet    (tx_packet),
      .ecc_drop     (ecc_drop)
  );

  afa_ebuf_regs #(
      .SZ(SZ)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .free_total      (free_total),
      .tx_packet       (tx_packet),
      .poison_drop     (poison_drop),
      .mc_unmapped_drop(mc_unmapped_drop),
      .ecc_drop        (ecc_drop),
      .admit_drop      (admit_drop),
      .police_drop     (police_drop),
      .corrected_words (corrected_words),
      .reserve         (reserve),
      .port_threshold  (port_threshold),
      .full_level      (full_level),
      .class_weight    (class_weight),
      .police_start    (police_start),
      .police_ceiling  (police_ceiling),
      .mc_start        (mc_start),
      .mc_write        (mc_write),
      .mc_addr         (mc_addr),
      .mc_wdata        (mc_wdata),
      .mc_done         (mc_done),
      .mc_rdata        (mc_rdata),
      .events          (events)
  );

endmodule
