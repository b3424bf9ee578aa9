// Egress buffer checker

module afa_ebuf_check
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              alloc,
    input logic [    EBUF_W-1:0]             alloc_buffer,
    input logic                              rdesc_valid,
    input logic                              rdesc_ready,
    input logic [    EBUF_W-1:0]             rdesc_buffer,
    input logic                              rel_valid,
    input logic                              rel_ready,
    input logic                              rel_has_buffer,
    input logic [    EBUF_W-1:0]             rel_buffer,
    input logic [           1:0]             free,
    input logic [           1:0][EBUF_W-1:0] free_buffer,
    input logic [      EBUF_W:0]             free_total,
    input logic [      EBUF_W:0]             full_level,
    input logic [          31:0]             port_full,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready,
    input logic [    CELL_W-1:0]             m_axis_tdata,
    input logic [CELL_BYTES-1:0]             m_axis_tkeep,
    input logic                              m_axis_tlast,
    input logic [          31:0]             m_axis_tuser,
    input logic                              commit_valid,
    input logic                              commit_early,
    input logic                              commit_bad,
    input logic [           5:0]             commit_rows,
    input logic [           5:0]             commit_cells,

    input logic early_adopt,
    input logic early_cancel,
    input logic pair_read,
    input logic pair_split
);

  localparam int unsigned INDEX_W = $clog2(SZ.ebufs);

  typedef enum logic [1:0] {
    BUFFER_FREE,
    BUFFER_STORED,
    BUFFER_HELD,
    BUFFER_LINKED
  } buffer_state_e;

  buffer_state_e state[SZ.ebufs];
  int unsigned stored_count;
  int unsigned held_count;
  int unsigned linked_count;
  logic handoff;
  logic take;

  assign handoff = rdesc_valid && rdesc_ready;
  assign take = rel_valid && rel_ready && rel_has_buffer;

  // Follow every buffer through its places
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SZ.ebufs; i++) state[i] <= BUFFER_FREE;
      stored_count <= 0;
      held_count   <= 0;
      linked_count <= 0;
    end else begin
      if (alloc) begin
        assert (state[alloc_buffer[INDEX_W-1:0]] == BUFFER_FREE)
        else $error("buffer %0d allocated while in use", alloc_buffer);
        state[alloc_buffer[INDEX_W-1:0]] <= BUFFER_STORED;
      end
      if (handoff) begin
        assert (state[rdesc_buffer[INDEX_W-1:0]] == BUFFER_STORED)
        else $error("buffer %0d handed to reorder twice", rdesc_buffer);
        state[rdesc_buffer[INDEX_W-1:0]] <= BUFFER_HELD;
      end
      if (take) begin
        assert (state[rel_buffer[INDEX_W-1:0]] == BUFFER_HELD)
        else $error("buffer %0d released but not held by reorder", rel_buffer);
        state[rel_buffer[INDEX_W-1:0]] <= BUFFER_LINKED;
      end
      for (int f = 0; f < 2; f++) begin
        if (free[f]) begin
          assert (state[free_buffer[f][INDEX_W-1:0]] == BUFFER_LINKED)
          else
            $error(
                "buffer %0d freed from state %0d",
                free_buffer[f],
                state[free_buffer[f][INDEX_W-1:0]]
            );
          state[free_buffer[f][INDEX_W-1:0]] <= BUFFER_FREE;
        end
      end
      stored_count <= stored_count + 32'(alloc) - 32'(handoff);
      held_count   <= held_count + 32'(handoff) - 32'(take);
      linked_count <= linked_count + 32'(take) - 32'($countones(free));
    end
  end

  // Every buffer is free or in exactly one place
  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_total) + stored_count + held_count + linked_count == SZ.ebufs);

  // Output holds still under backpressure
  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // No beat is offered in reset, the first edge after power-up included
  a_axis_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // Bytes are contiguous from byte 0
  a_axis_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tkeep != '0 && ((m_axis_tkeep + 1'b1) & m_axis_tkeep) == '0);

  a_axis_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> &m_axis_tkeep);

  // An early packet commits with every one of its cells staged
  a_early_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_early && !commit_bad |-> commit_rows == commit_cells);

  // Descriptors hold still until taken
  a_rdesc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdesc_valid && !rdesc_ready |=> rdesc_valid && $stable(
      rdesc_buffer
  ));

  // Every port full at the buffer level
  a_full_level_ports :
  assert property (@(posedge clk) disable iff (!rst_n) free_total <= full_level |=> &port_full);

  c_full_level :
  cover property (@(posedge clk) disable iff (!rst_n) free_total <= full_level);

  // Early staging and commits
  c_early_taken :
  cover property (@(posedge clk) disable iff (!rst_n) early_adopt);

  c_early_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) early_cancel);

  c_commit_early :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_early);

  c_commit_walk :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && !commit_early);

  c_commit_bad :
  cover property (@(posedge clk) disable iff (!rst_n) commit_valid && commit_bad);

  // Walked pairs read two banks, and pairs in one bank take two steps
  c_pair_read :
  cover property (@(posedge clk) disable iff (!rst_n) pair_read);

  c_pair_split :
  cover property (@(posedge clk) disable iff (!rst_n) pair_split);

  c_output_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

endmodule

bind afa_ebuf afa_ebuf_check #(
    .SZ(SZ)
) u_ebuf_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (arrive_done),
    .alloc_buffer  (write_buffer),
    .rdesc_valid   (rdesc.valid),
    .rdesc_ready   (rdesc.ready),
    .rdesc_buffer  (rdesc.buffer),
    .rel_valid     (rel.valid),
    .rel_ready     (rel.ready),
    .rel_has_buffer(rel.has_buffer),
    .rel_buffer    (rel.buffer),
    .free          (release_push),
    .free_buffer   (release_buffer),
    .free_total    (free_total),
    .full_level    (full_level),
    .port_full     (port_full),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .commit_valid  (commit_valid),
    .commit_early  (commit.early),
    .commit_bad    (commit.bad),
    .commit_rows   (commit.rows),
    .commit_cells  (commit.packet.cells),
    .early_adopt   (u_early.adopt),
    .early_cancel  (u_early.g_slot[0].u_slot.cancel),
    .pair_read     (u_read.data_read[1]),
    .pair_split    (u_read.head_split && u_read.read_step)
);
