// Gate-level reset testbench

`timescale 1ns / 1ps

module afa_tb_gate_reset #(
    parameter integer LINKS = 8,
    parameter integer CELL_BYTES = 256,
    parameter integer WORD_W = 128,
    parameter integer APB_ADDR_W = 20,
    parameter integer REG_DATA_W = 32,
    parameter integer RESET_CYCLES = 32,
    parameter integer RUN_CYCLES = 256
);

  localparam integer CELL_W = 8 * CELL_BYTES;
  localparam integer LINK_BITS = LINKS * WORD_W;
  localparam integer WIDEST = (CELL_W > LINK_BITS) ? CELL_W : LINK_BITS;
  localparam integer CONTROL_W = 5 + LINKS;

  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'b0;
  reg presetn = 1'b0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [CELL_W-1:0] m_axis_tdata;
  wire [CELL_BYTES-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [31:0] m_axis_tuser;
  wire [LINKS*WORD_W-1:0] link_tx_data;
  wire [LINKS-1:0] link_tx_ctrl;
  wire pready;
  wire [REG_DATA_W-1:0] prdata;
  wire pslverr;
  wire irq;

  wire [CONTROL_W-1:0] control = {s_axis_tready, m_axis_tvalid, irq, pready, pslverr, link_tx_ctrl};

  integer failures = 0;
  integer checked = 0;
  integer cycle;

  // Clocks as in the pair testbench
  always #1.176 clk = ~clk;
  always #2 pclk = ~pclk;

  // Inputs are held known and idle, while every flop and macro word starts at X
  afa_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ({CELL_W{1'b0}}),
      .s_axis_tkeep ({CELL_BYTES{1'b0}}),
      .s_axis_tlast (1'b0),
      .s_axis_tuser (32'd0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .link_tx_data (link_tx_data),
      .link_tx_ctrl (link_tx_ctrl),
      .link_rx_data ({LINK_BITS{1'b0}}),
      .link_rx_ctrl ({LINKS{1'b0}}),
      .link_rx_valid({LINKS{1'b0}}),
      .link_pcs_ok  ({LINKS{1'b0}}),
      .paddr        ({APB_ADDR_W{1'b0}}),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .pwdata       ({REG_DATA_W{1'b0}}),
      .pstrb        (4'd0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Report every unknown control output of one sample
  task check_control(input [8*16-1:0] phase);
    begin
      checked = checked + 1;
      if (^control === 1'bx) begin
        failures = failures + 1;
        if (failures <= 20)
          $display(
              "gate reset: %0s cycle %0d unknown: s_axis_tready %b m_axis_tvalid %b irq %b pready %b pslverr %b link_tx_ctrl %b",
              phase,
              cycle,
              s_axis_tready,
              m_axis_tvalid,
              irq,
              pready,
              pslverr,
              link_tx_ctrl
          );
      end
    end
  endtask

  // Count the unknown bits of a data output, for the log only
  function integer unknown_bits(input [WIDEST-1:0] value, input integer width);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1)
      if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) unknown_bits = unknown_bits + 1;
    end
  endfunction

  initial begin
    $display("gate reset: both resets low for %0d core cycles", RESET_CYCLES);

    // Hold both resets, then sample on the falling edge of the last cycle in reset
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle % 8 == 0) $display("gate reset: reset cycle %0d", cycle);
    end
    @(negedge clk);
    cycle = RESET_CYCLES;
    check_control("in reset");
    $display("gate reset: link_tx_data unknown bits in reset %0d of %0d", unknown_bits(
             link_tx_data, LINK_BITS), LINK_BITS);

    // Release the APB reset on pclk and the core reset on clk
    @(posedge pclk);
    presetn <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    $display("gate reset: resets released");

    // Check every core cycle after release
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_control("after reset");
      if (cycle % 64 == 0)
        $display(
            "gate reset: cycle %0d after release, %0d unknown samples so far", cycle, failures
        );
    end
    $display("gate reset: link_tx_data unknown bits after reset %0d of %0d", unknown_bits(
             link_tx_data, LINK_BITS), LINK_BITS);
    $display("gate reset: m_axis_tdata unknown bits after reset %0d of %0d", unknown_bits(
             m_axis_tdata, CELL_W), CELL_W);

    if (failures == 0)
      $display("gate reset: PASS, %0d samples of %0d control outputs known", checked, CONTROL_W);
    else
      $display(
          "gate reset: FAIL, %0d of %0d samples with an unknown control output", failures, checked
      );
    $finish;
  end

endmodule
