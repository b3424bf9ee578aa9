// afa_pkt_in assertions

module afa_pkt_in_check
  import afa_pkg::*;
#(
    parameter int unsigned ON_WAY_W = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tready,
    input logic           [CELL_BYTES-1:0] s_axis_tkeep,
    input logic                            packet_open,
    input logic                            query_valid,
    input logic                            answer_valid,
    input logic                            enq_valid,
    input logic                            enq_ready,
    input logic                            answer_over_limit,
    input logic                            free_low,
    input logic           [    IBUF_W-1:0] free_spare,
    input logic           [  ON_WAY_W-1:0] on_way,
    input logic                            cell_started,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the framing fields of the descriptor are checked here
    input afa_cell_meta_t                  enq_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            reg_ack
);

  // Port rules
  assert property (@(posedge clk) s_axis_tready |-> rst_n)
  else $error("s_axis_tready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready |-> (s_axis_tkeep != '0) &&
      ((s_axis_tkeep & (s_axis_tkeep + 1'b1)) == '0))
  else $error("s_axis beat with empty or gapped tkeep");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("s_axis_tvalid withdrawn before the beat was taken");

  // A started packet is taken to its end, also when running falls
  assert property (@(posedge clk) disable iff (!rst_n) packet_open && enq_ready |=> s_axis_tready)
  else $error("s_axis_tready fell inside a packet");

  // The buffer takes every cell
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq_ready)
  else $error("enq cell offered while the buffer is not ready");

  // Admission answers arrive at a fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> ##ADM_LATENCY answer_valid)
  else $error("admission answer missing");

  // Bound the cells on their way by the four registers after segmentation and the two cycles
  // before the free levels of the buffer count an enqueue
  localparam int unsigned ON_WAY_MOST = 6;

  assert property (@(posedge clk) disable iff (!rst_n) 32'(on_way) <= ON_WAY_MOST)
  else $error("more cells on their way to the buffer than the pipeline holds");

  // A packet decided with the earlier cells on their way taking exactly the spare buffers
  c_admit_spare_on_way :
  cover property (@(posedge clk) disable iff (!rst_n)
      !free_low && (on_way != '0) && (free_spare == IBUF_W'(on_way) + IBUF_W'(cell_started))
      ##1 answer_valid && !answer_over_limit);

  // Cell descriptors
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> (enq_meta.length != '0) && (enq_meta.length <= LEN_W'(CELL_BYTES)))
  else $error("cell length out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> (enq_meta.eop == (enq_meta.pkt_units != '0)))
  else $error("pkt_units not on exactly the eop cell");

  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && (enq_meta.offset2 != '0) |->
      enq_meta.sop && enq_meta.eop && !enq_meta.mcast && !enq_meta.poison &&
      (LEN_W'(enq_meta.offset2) < enq_meta.length))
  else $error("packed cell with a bad second offset");

  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && (enq_meta.offset3 != '0) |->
      (enq_meta.offset2 != '0) && (enq_meta.offset3 > enq_meta.offset2) &&
      (LEN_W'(enq_meta.offset3) < enq_meta.length))
  else $error("packed cell with a bad third offset");

  // Cells packed with two and three packets
  c_packed_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      enq_valid && (enq_meta.offset2 != '0) && (enq_meta.offset3 == '0));

  c_packed_three :
  cover property (@(posedge clk) disable iff (!rst_n) enq_valid && (enq_meta.offset3 != '0));

  // Register acknowledge is a single pulse
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |=> !reg_ack)
  else $error("register ack held for two cycles");

endmodule

bind afa_pkt_in afa_pkt_in_check #(
    .ON_WAY_W(ON_WAY_W)
) u_pkt_in_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tkeep     (s_axis_tkeep),
    .packet_open      (packet_open),
    .query_valid      (adm.query_valid),
    .answer_valid     (adm.answer_valid),
    .enq_valid        (enq.valid),
    .enq_ready        (enq.ready),
    .answer_over_limit(adm.answer_over_limit),
    .free_low         (adm.free_low),
    .free_spare       (adm.free_spare),
    .on_way           (on_way),
    .cell_started     (cell_started),
    .enq_meta         (enq.meta),
    .reg_ack          (regs.ack)
);
