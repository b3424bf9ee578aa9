// Egress read and output proof harness

module afa_ebuf_out_formal
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_SMALL
) (
    input logic                clk,
    input logic                rst_n,
    input logic                discard_valid,
    input logic [ CELLS_W-1:0] discard_cells,
    input logic                pick_fire,
    input logic                popped_valid,
    input logic [ CELLS_W-1:0] popped_cells,
    input logic [OFFSET_W-1:0] popped_offset2,
    input logic                pointer_broken,
    input logic                skip_pointer_broken,
    input logic [  BANK_W-1:0] skip_bank,
    input logic                read_yield,
    input logic [        71:0] word_code,
    input logic [        71:0] second_code,
    input logic                m_axis_tready
);

  logic started = 1'b0;
  afa_ebuf_chain_t discard;
  afa_ebuf_packet_t popped;
  logic discard_room;
  logic pop_enable;
  logic ptr_read;
  logic [EBUF_W-1:0] ptr_next;
  logic ptr_broken;
  logic [EBUF_W-1:0] ptr_skip;
  logic skip_broken;
  logic [1:0][CODE_W-1:0] data_code;
  logic [1:0] row_write;
  logic [1:0][STAGE_ADDR_W-1:0] stage_waddr;
  logic [1:0][CODE_W-1:0] stage_wdata;
  logic commit_valid;
  afa_ebuf_commit_t commit;
  logic [CELLS_W-1:0] release_rows;
  logic packet_done;
  logic [3:0] picks;

  always_ff @(posedge clk) started <= 1'b1;

  // Leave buffer numbers and packet fields that only steer addresses and output fields at 0
  always_comb begin
    discard = '0;
    discard.cells = discard_cells;
    popped = '0;
    popped.cells = popped_cells;
    popped.offset2 = popped_offset2;
    popped.last_length = LEN_W'(CELL_BYTES);
  end

  // Put the cell two places ahead in any bank, so that pairs are read together or split
  assign ptr_next = '0;

  // Keep the last pointers read, as the pointer RAMs do while no read is issued
  always_ff @(posedge clk) begin
    if (ptr_read) begin
      ptr_broken  <= pointer_broken;
      skip_broken <= skip_pointer_broken;
      ptr_skip    <= EBUF_W'(skip_bank);
    end
  end

  // Leave every word but the first zero, which is a codeword, to keep the decoders small
  assign data_code[0] = CODE_W'(word_code);
  assign data_code[1] = CODE_W'(second_code);

  // Count picks waiting for their packet from the queue
  always_ff @(posedge clk) begin
    if (!rst_n) picks <= '0;
    else picks <= picks + 4'(pick_fire) - 4'(popped_valid);
  end

  // Start in reset and follow the queue, discard and output protocols
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (rst_n);
    if (pick_fire) assume (pop_enable);
    if (popped_valid) assume (picks != '0);
    if (popped_valid) assume (popped_cells != '0 && 32'(popped_cells) <= MAX_PKT_CELLS);
    if (discard_valid) assume (discard_room && discard_cells != '0);
  end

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
      .ptr_raddr       (),
      .ptr_next        (ptr_next),
      .ptr_corrected   (1'b0),
      .ptr_broken      (ptr_broken),
      .ptr_skip        (ptr_skip),
      .skip_corrected  (1'b0),
      .skip_broken     (skip_broken),
      .read_request    (),
      .read_second     (),
      .read_bank       (),
      .read_yield      (read_yield),
      .data_read       (),
      .data_read_index (),
      .data_code       (data_code),
      .free_push       (),
      .free_buffer     (),
      .adopt           (1'b0),
      .adopt_slot      ('0),
      .copy_valid      (1'b0),
      .copy_queued     (1'b0),
      .copy_buffer     ('0),
      .copy_slot       ('0),
      .copy_take       (),
      .catchup_valid   (1'b0),
      .catchup         ('0),
      .catchup_slot    ('0),
      .catchup_take    (),
      .catchup_push    (),
      .catchup_buffer  (),
      .push_slot       (),
      .catchup_busy    (),
      .catchup_resume  (),
      .resume          (),
      .busy_slot       (),
      .copy_checked    (),
      .checked_slot    (),
      .walk_head_buffer(),
      .walk_early      (1'b0),
      .commit_ready    (1'b0),
      .copies_done     (1'b0),
      .match_slot      ('0),
      .marker_taken    (),
      .spent_valid     (1'b0),
      .spent_buffer    ('0),
      .spent_take      (),
      .row_write       (row_write),
      .stage_waddr     (stage_waddr),
      .stage_wdata     (stage_wdata),
      .commit_valid    (commit_valid),
      .commit          (commit),
      .release_rows    (release_rows),
      .packet_done     (packet_done),
      .corrected_words ()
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
      .early_done   (),
      .done_slot    (),
      .m_axis_tvalid(),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (),
      .m_axis_tkeep (),
      .m_axis_tlast (),
      .m_axis_tuser (),
      .tx_packet    (),
      .ecc_drop     ()
  );

endmodule
