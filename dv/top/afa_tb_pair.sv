// Two-adapter top-level testbench

module afa_tb_pair
  import afa_pkg::*;
#(
    // Size set of both adapters: 0 is SIZE_SMALL, 1 is SIZE_LAYOUT
    parameter  int unsigned SIZE_SET = 0,
    localparam afa_size_t   SZ       = (SIZE_SET == 1) ? SIZE_LAYOUT : SIZE_SMALL
) (
    input logic clk,
    input logic pclk,

    // Adapter A
    input  logic                       a_rst_n,
    input  logic                       a_presetn,
    input  logic                       a_s_axis_tvalid,
    output logic                       a_s_axis_tready,
    input  logic [         CELL_W-1:0] a_s_axis_tdata,
    input  logic [     CELL_BYTES-1:0] a_s_axis_tkeep,
    input  logic                       a_s_axis_tlast,
    input  logic [               31:0] a_s_axis_tuser,
    output logic                       a_m_axis_tvalid,
    input  logic                       a_m_axis_tready,
    output logic [         CELL_W-1:0] a_m_axis_tdata,
    output logic [     CELL_BYTES-1:0] a_m_axis_tkeep,
    output logic                       a_m_axis_tlast,
    output logic [               31:0] a_m_axis_tuser,
    output logic [SZ.links*WORD_W-1:0] a_link_tx_data,
    output logic [       SZ.links-1:0] a_link_tx_ctrl,
    output logic [     2*SZ.links-1:0] a_link_tx_summary,
    input  logic [SZ.links*WORD_W-1:0] a_link_rx_data,
    input  logic [       SZ.links-1:0] a_link_rx_ctrl,
    input  logic [       SZ.links-1:0] a_link_rx_valid,
    input  logic [       SZ.links-1:0] a_link_pcs_ok,
    input  logic [     APB_ADDR_W-1:0] a_paddr,
    input  logic                       a_psel,
    input  logic                       a_penable,
    input  logic                       a_pwrite,
    input  logic [     REG_DATA_W-1:0] a_pwdata,
    input  logic [                3:0] a_pstrb,
    output logic                       a_pready,
    output logic [     REG_DATA_W-1:0] a_prdata,
    output logic                       a_pslverr,
    output logic                       a_irq,

    // Adapter B
    input  logic                       b_rst_n,
    input  logic                       b_presetn,
    input  logic                       b_s_axis_tvalid,
    output logic                       b_s_axis_tready,
    input  logic [         CELL_W-1:0] b_s_axis_tdata,
    input  logic [     CELL_BYTES-1:0] b_s_axis_tkeep,
    input  logic                       b_s_axis_tlast,
    input  logic [               31:0] b_s_axis_tuser,
    output logic                       b_m_axis_tvalid,
    input  logic                       b_m_axis_tready,
    output logic [         CELL_W-1:0] b_m_axis_tdata,
    output logic [     CELL_BYTES-1:0] b_m_axis_tkeep,
    output logic                       b_m_axis_tlast,
    output logic [               31:0] b_m_axis_tuser,
    output logic [SZ.links*WORD_W-1:0] b_link_tx_data,
    output logic [       SZ.links-1:0] b_link_tx_ctrl,
    output logic [     2*SZ.links-1:0] b_link_tx_summary,
    input  logic [SZ.links*WORD_W-1:0] b_link_rx_data,
    input  logic [       SZ.links-1:0] b_link_rx_ctrl,
    input  logic [       SZ.links-1:0] b_link_rx_valid,
    input  logic [       SZ.links-1:0] b_link_pcs_ok,
    input  logic [     APB_ADDR_W-1:0] b_paddr,
    input  logic                       b_psel,
    input  logic                       b_penable,
    input  logic                       b_pwrite,
    input  logic [     REG_DATA_W-1:0] b_pwdata,
    input  logic [                3:0] b_pstrb,
    output logic                       b_pready,
    output logic [     REG_DATA_W-1:0] b_prdata,
    output logic                       b_pslverr,
    output logic                       b_irq
);

  localparam int unsigned LINKS = SZ.links;

  // Idle words with XOFF clear and set
  localparam logic [WORD_W-1:0] IDLE_XON = {
    3'(CELL_IDLE), 44'd0, 2'b00, 63'd0, crc16_header({3'(CELL_IDLE), 44'd0, 2'b00, 63'd0})
  };
  localparam logic [WORD_W-1:0] IDLE_XOFF = {
    3'(CELL_IDLE), 44'd0, 2'b01, 63'd0, crc16_header({3'(CELL_IDLE), 44'd0, 2'b01, 63'd0})
  };

  logic [LINKS-1:0][WORD_W-1:0] a_tx_words;
  logic [LINKS-1:0][WORD_W-1:0] b_tx_words;
  logic [LINKS-1:0]             a_tx_idle;
  logic [LINKS-1:0]             b_tx_idle;
  logic [LINKS-1:0]             a_tx_xoff;
  logic [LINKS-1:0]             b_tx_xoff;

  assign a_link_tx_data = a_tx_words;
  assign b_link_tx_data = b_tx_words;

  // Summarize idle links so the testbench reads the wide words only when a cell is on a link
  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      a_tx_idle[link] = a_link_tx_ctrl[link]
          && (a_tx_words[link] == IDLE_XON || a_tx_words[link] == IDLE_XOFF);
      b_tx_idle[link] = b_link_tx_ctrl[link]
          && (b_tx_words[link] == IDLE_XON || b_tx_words[link] == IDLE_XOFF);
      a_tx_xoff[link] = a_tx_words[link] == IDLE_XOFF;
      b_tx_xoff[link] = b_tx_words[link] == IDLE_XOFF;
    end
  end

  assign a_link_tx_summary = {a_tx_xoff, a_tx_idle};
  assign b_link_tx_summary = {b_tx_xoff, b_tx_idle};

  afa_top #(
      .SZ(SZ)
  ) u_a (
      .clk          (clk),
      .rst_n        (a_rst_n),
      .pclk         (pclk),
      .presetn      (a_presetn),
      .s_axis_tvalid(a_s_axis_tvalid),
      .s_axis_tready(a_s_axis_tready),
      .s_axis_tdata (a_s_axis_tdata),
      .s_axis_tkeep (a_s_axis_tkeep),
      .s_axis_tlast (a_s_axis_tlast),
      .s_axis_tuser (a_s_axis_tuser),
      .m_axis_tvalid(a_m_axis_tvalid),
      .m_axis_tready(a_m_axis_tready),
      .m_axis_tdata (a_m_axis_tdata),
      .m_axis_tkeep (a_m_axis_tkeep),
      .m_axis_tlast (a_m_axis_tlast),
      .m_axis_tuser (a_m_axis_tuser),
      .link_tx_data (a_tx_words),
      .link_tx_ctrl (a_link_tx_ctrl),
      .link_rx_data (a_link_rx_data),
      .link_rx_ctrl (a_link_rx_ctrl),
      .link_rx_valid(a_link_rx_valid),
      .link_pcs_ok  (a_link_pcs_ok),
      .paddr        (a_paddr),
      .psel         (a_psel),
      .penable      (a_penable),
      .pwrite       (a_pwrite),
      .pwdata       (a_pwdata),
      .pstrb        (a_pstrb),
      .pready       (a_pready),
      .prdata       (a_prdata),
      .pslverr      (a_pslverr),
      .irq          (a_irq)
  );

  afa_top #(
      .SZ(SZ)
  ) u_b (
      .clk          (clk),
      .rst_n        (b_rst_n),
      .pclk         (pclk),
      .presetn      (b_presetn),
      .s_axis_tvalid(b_s_axis_tvalid),
      .s_axis_tready(b_s_axis_tready),
      .s_axis_tdata (b_s_axis_tdata),
      .s_axis_tkeep (b_s_axis_tkeep),
      .s_axis_tlast (b_s_axis_tlast),
      .s_axis_tuser (b_s_axis_tuser),
      .m_axis_tvalid(b_m_axis_tvalid),
      .m_axis_tready(b_m_axis_tready),
      .m_axis_tdata (b_m_axis_tdata),
      .m_axis_tkeep (b_m_axis_tkeep),
      .m_axis_tlast (b_m_axis_tlast),
      .m_axis_tuser (b_m_axis_tuser),
      .link_tx_data (b_tx_words),
      .link_tx_ctrl (b_link_tx_ctrl),
      .link_rx_data (b_link_rx_data),
      .link_rx_ctrl (b_link_rx_ctrl),
      .link_rx_valid(b_link_rx_valid),
      .link_pcs_ok  (b_link_pcs_ok),
      .paddr        (b_paddr),
      .psel         (b_psel),
      .penable      (b_penable),
      .pwrite       (b_pwrite),
      .pwdata       (b_pwdata),
      .pstrb        (b_pstrb),
      .pready       (b_pready),
      .prdata       (b_prdata),
      .pslverr      (b_pslverr),
      .irq          (b_irq)
  );

endmodule
