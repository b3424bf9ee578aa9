// Full-size two-adapter performance testbench

module afa_tb_full
  import afa_pkg::*;
  import afa_tb_pattern_pkg::*;
(
    input logic clk,
    input logic pclk,
    // Adapter A
    input logic a_rst_n,
    input logic a_presetn,
    input logic [SLOTS-1:0][DESC_W-1:0] a_desc,
    output logic [7:0] a_desc_level,
    input logic a_m_axis_tready,
    output logic [RECORD_W-1:0] a_record,
    output logic [63:0] a_bytes_accepted,
    output logic [31:0] a_packets_accepted,
    output logic [63:0] a_bytes_delivered,
    output logic [31:0] a_packets_delivered,
    input logic [LINKS-1:0] a_link_up,
    input logic [LINKS-1:0] a_fabric_xoff,
    input logic [LINKS-1:0] a_line_silent,
    input logic [LINKS-1:0] a_line_idle,
    input logic [LINKS-1:0] a_cut_allowed,
    output logic [LINKS-1:0] a_tx_start,
    output logic [LINKS*8-1:0] a_rx_ends,
    output logic [LINKS-1:0] a_line_pcs_ok,
    output logic [SLOT_W-1:0] a_cell_out0,
    output logic [SLOT_W-1:0] a_cell_out1,
    output logic [SLOT_W-1:0] a_cell_out2,
    output logic [SLOT_W-1:0] a_cell_out3,
    input logic [SLOT_W-1:0] a_cell_in0,
    input logic [SLOT_W-1:0] a_cell_in1,
    input logic [SLOT_W-1:0] a_cell_in2,
    input logic [SLOT_W-1:0] a_cell_in3,
    output logic [63:0] a_summary,
    output logic [7:0] a_errors,
    output logic [31:0] a_error_info,
    output logic [23*32-1:0] a_rx_probe,
    input logic [APB_ADDR_W-1:0] a_paddr,
    input logic a_psel,
    input logic a_penable,
    input logic a_pwrite,
    input logic [REG_DATA_W-1:0] a_pwdata,
    input logic [3:0] a_pstrb,
    output logic a_pready,
    output logic [REG_DATA_W-1:0] a_prdata,
    output logic a_pslverr,
    output logic a_irq,
    output logic [6*32-1:0] a_stage_probe,

    // Adapter B
    input logic b_rst_n,
    input logic b_presetn,
    input logic [SLOTS-1:0][DESC_W-1:0] b_desc,
    output logic [7:0] b_desc_level,
    input logic b_m_axis_tready,
    output logic [RECORD_W-1:0] b_record,
    output logic [63:0] b_bytes_accepted,
    output logic [31:0] b_packets_accepted,
    output logic [63:0] b_bytes_delivered,
    output logic [31:0] b_packets_delivered,
    input logic [LINKS-1:0] b_link_up,
    input logic [LINKS-1:0] b_fabric_xoff,
    input logic [LINKS-1:0] b_line_silent,
    input logic [LINKS-1:0] b_line_idle,
    input logic [LINKS-1:0] b_cut_allowed,
    output logic [LINKS-1:0] b_tx_start,
    output logic [LINKS*8-1:0] b_rx_ends,
    output logic [LINKS-1:0] b_line_pcs_ok,
    output logic [SLOT_W-1:0] b_cell_out0,
    output logic [SLOT_W-1:0] b_cell_out1,
    output logic [SLOT_W-1:0] b_cell_out2,
    output logic [SLOT_W-1:0] b_cell_out3,
    input logic [SLOT_W-1:0] b_cell_in0,
    input logic [SLOT_W-1:0] b_cell_in1,
    input logic [SLOT_W-1:0] b_cell_in2,
    input logic [SLOT_W-1:0] b_cell_in3,
    output logic [63:0] b_summary,
    output logic [7:0] b_errors,
    output logic [31:0] b_error_info,
    output logic [23*32-1:0] b_rx_probe,
    input logic [APB_ADDR_W-1:0] b_paddr,
    input logic b_psel,
    input logic b_penable,
    input logic b_pwrite,
    input logic [REG_DATA_W-1:0] b_pwdata,
    input logic [3:0] b_pstrb,
    output logic b_pready,
    output logic [REG_DATA_W-1:0] b_prdata,
    output logic b_pslverr,
    output logic b_irq,
    output logic [6*32-1:0] b_stage_probe
);

  localparam int unsigned LINKS = SIZE_FULL.links;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = 1 + LINK_W + 5 + WORD_W + CELL_W;

  logic [SLOTS-1:0][SLOT_W-1:0] a_cells_out;
  logic [SLOTS-1:0][SLOT_W-1:0] a_cells_in;
  logic [SLOTS-1:0][SLOT_W-1:0] b_cells_out;
  logic [SLOTS-1:0][SLOT_W-1:0] b_cells_in;

  assign a_cell_out0 = a_cells_out[0];
  assign a_cell_out1 = a_cells_out[1];
  assign a_cell_out2 = a_cells_out[2];
  assign a_cell_out3 = a_cells_out[3];
  assign a_cells_in  = {a_cell_in3, a_cell_in2, a_cell_in1, a_cell_in0};

  assign b_cell_out0 = b_cells_out[0];
  assign b_cell_out1 = b_cells_out[1];
  assign b_cell_out2 = b_cells_out[2];
  assign b_cell_out3 = b_cells_out[3];
  assign b_cells_in  = {b_cell_in3, b_cell_in2, b_cell_in1, b_cell_in0};

  afa_tb_full_adapter u_a (
      .clk(clk),
      .pclk(pclk),
      .rst_n(a_rst_n),
      .presetn(a_presetn),
      .desc(a_desc),
      .desc_level(a_desc_level),
      .m_axis_tready(a_m_axis_tready),
      .record(a_record),
      .bytes_accepted(a_bytes_accepted),
      .packets_accepted(a_packets_accepted),
      .bytes_delivered(a_bytes_delivered),
      .packets_delivered(a_packets_delivered),
      .link_up(a_link_up),
      .fabric_xoff(a_fabric_xoff),
      .line_silent(a_line_silent),
      .line_idle(a_line_idle),
      .cut_allowed(a_cut_allowed),
      .tx_start(a_tx_start),
      .rx_ends(a_rx_ends),
      .line_pcs_ok(a_line_pcs_ok),
      .cell_out(a_cells_out),
      .cell_in(a_cells_in),
      .summary(a_summary),
      .errors(a_errors),
      .error_info(a_error_info),
      .rx_probe(a_rx_probe),
      .paddr(a_paddr),
      .psel(a_psel),
      .penable(a_penable),
      .pwrite(a_pwrite),
      .pwdata(a_pwdata),
      .pstrb(a_pstrb),
      .pready(a_pready),
      .prdata(a_prdata),
      .pslverr(a_pslverr),
      .irq(a_irq),
      .stage_probe(a_stage_probe)
  );

  afa_tb_full_adapter u_b (
      .clk(clk),
      .pclk(pclk),
      .rst_n(b_rst_n),
      .presetn(b_presetn),
      .desc(b_desc),
      .desc_level(b_desc_level),
      .m_axis_tready(b_m_axis_tready),
      .record(b_record),
      .bytes_accepted(b_bytes_accepted),
      .packets_accepted(b_packets_accepted),
      .bytes_delivered(b_bytes_delivered),
      .packets_delivered(b_packets_delivered),
      .link_up(b_link_up),
      .fabric_xoff(b_fabric_xoff),
      .line_silent(b_line_silent),
      .line_idle(b_line_idle),
      .cut_allowed(b_cut_allowed),
      .tx_start(b_tx_start),
      .rx_ends(b_rx_ends),
      .line_pcs_ok(b_line_pcs_ok),
      .cell_out(b_cells_out),
      .cell_in(b_cells_in),
      .summary(b_summary),
      .errors(b_errors),
      .error_info(b_error_info),
      .rx_probe(b_rx_probe),
      .paddr(b_paddr),
      .psel(b_psel),
      .penable(b_penable),
      .pwrite(b_pwrite),
      .pwdata(b_pwdata),
      .pstrb(b_pstrb),
      .pready(b_pready),
      .prdata(b_prdata),
      .pslverr(b_pslverr),
      .irq(b_irq),
      .stage_probe(b_stage_probe)
  );

endmodule
