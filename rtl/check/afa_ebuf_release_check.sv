// Egress release checker

module afa_ebuf_release_check
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter  afa_size_t   SZ              = SIZE_FULL,
    localparam int unsigned CONTEXTS        = SZ.contexts + MC_CONTEXTS,
    localparam int unsigned CONTEXT_INDEX_W = $clog2(CONTEXTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rel_valid,
    input logic                       rel_ready,
    input logic                       discard_room,
    input logic                       mc_start,
    input logic                       mc_write,
    input logic [     MC_GROUP_W-1:0] mc_addr,
    input logic [                5:0] mc_wdata,
    input logic                       mc_done,
    input logic [                5:0] mc_rdata,
    input logic                       stage_valid,
    input logic [CONTEXT_INDEX_W-1:0] stage_context,
    input logic                       is_open,
    input logic                       complete_now,
    input logic                       complete_poisoned,
    input logic                       stage_mcast,
    input logic [     MC_GROUP_W-1:0] stage_group,
    input logic                       unmapped_now,
    input logic [         PORT_W-1:0] complete_port
);

  localparam int unsigned MC_ADDR_W = $clog2(SZ.mc_groups);

  logic [5:0] table_entry[SZ.mc_groups];
  logic [CONTEXTS-1:0] context_used;
  logic access_open;
  logic [MC_ADDR_W-1:0] access_addr;
  logic access_write;
  logic [5:0] access_wdata;
  logic [5:0] expected;
  logic lookup_ready;

  // Follow the table through acknowledged writes, every entry zero after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < SZ.mc_groups; g++) table_entry[g] <= '0;
      access_open <= 1'b0;
    end else begin
      if (mc_start) begin
        access_open  <= 1'b1;
        access_addr  <= MC_ADDR_W'(mc_addr);
        access_write <= mc_write;
        access_wdata <= mc_wdata;
      end
      if (mc_done) begin
        access_open <= 1'b0;
        if (access_write) table_entry[access_addr] <= access_wdata;
      end
    end
  end

  // Note the contexts released since reset
  always_ff @(posedge clk) begin
    if (!rst_n) context_used <= '0;
    else if (stage_valid) context_used[stage_context] <= 1'b1;
  end

  assign expected = table_entry[MC_ADDR_W'(stage_group)];
  assign lookup_ready = !(access_open && access_write && access_addr == MC_ADDR_W'(stage_group));

  // Table work never holds releases beyond the one cycle an access takes
  a_release_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && discard_room && !mc_start |-> rel_ready);

  a_access_served :
  assert property (@(posedge clk) disable iff (!rst_n) mc_start |-> ##2 mc_done);

  a_access_alone :
  assert property (@(posedge clk) disable iff (!rst_n) mc_start |-> !access_open);

  // No entry written before reset is read or used after it
  a_read_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_done && !access_write |-> mc_rdata == table_entry[access_addr]);

  a_group_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && complete_now && !complete_poisoned && stage_mcast && lookup_ready
      |-> unmapped_now == !expected[5]);

  a_group_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && complete_now && !complete_poisoned && stage_mcast && lookup_ready && expected[5]
      |-> complete_port == expected[PORT_W-1:0]);

  a_context_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid && !context_used[stage_context] |-> !is_open);

  c_release_waits :
  cover property (@(posedge clk) disable iff (!rst_n) rel_valid && !rel_ready);

  c_access_beside_release :
  cover property (@(posedge clk) disable iff (!rst_n) mc_start && rel_valid);

endmodule

bind afa_ebuf_release afa_ebuf_release_check #(
    .SZ(SZ)
) u_release_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .rel_valid        (rel.valid),
    .rel_ready        (rel.ready),
    .discard_room     (discard_room),
    .mc_start         (mc_start),
    .mc_write         (mc_write),
    .mc_addr          (mc_addr),
    .mc_wdata         (mc_wdata),
    .mc_done          (mc_done),
    .mc_rdata         (mc_rdata),
    .stage_valid      (stage_valid),
    .stage_context    (stage_context),
    .is_open          (is_open),
    .complete_now     (complete_now),
    .complete_poisoned(complete_poisoned),
    .stage_mcast      (stage_meta.mcast),
    .stage_group      (stage_meta.mc_group),
    .unmapped_now     (unmapped_now),
    .complete_port    (complete_now_packet.port)
);
