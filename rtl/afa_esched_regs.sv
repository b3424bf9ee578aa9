// Egress scheduler registers and counters

module afa_esched_regs
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                                clk,
    input  logic                                rst_n,
           afa_reg_if.unit                      regs,
    input  logic           [         3:0]       adoptions,
    input  logic           [         3:0]       resends,
    input  logic                                granted,
    input  logic                                cut,
    input  logic           [  IDLE_W-1:0]       idle_level,
    input  logic                                cell_sent,
    input  logic                                cell_dropped,
    output logic           [  IDLE_W-1:0]       idle_budget,
    output logic           [        31:0]       class_weight,
    output logic           [ STAMP_W-1:0]       resend_wait,
    output logic           [SZ.ports-1:0][15:0] shaper_rate,
    output logic                                flow_start,
    output logic                                flow_write,
    output logic           [  FLOW_W-1:0]       flow_index,
    output logic           [        31:0]       flow_wdata,
    input  logic                                flow_done,
    input  logic           [        31:0]       flow_rdata,
    output logic           [ EVENT_W-1:0]       events
);

  localparam logic [REG_ADDR_W-1:0] FLOW_BASE = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] RATE_BASE = 16'h2000;
  localparam logic [15:0] RATE_DEFAULT = 16'd7530;
  localparam int unsigned PORT_INDEX_W = (SZ.ports > 1) ? $clog2(SZ.ports) : 1;

  typedef enum logic [REG_ADDR_W-1:0] {
    REG_IDLE_BUDGET  = 16'h000,
    REG_CLASS_WEIGHT = 16'h001,
    REG_RESEND_WAIT  = 16'h002,
    REG_CREDITS_SENT = 16'h010,
    REG_CREDIT_CELLS = 16'h011,
    REG_RESENDS      = 16'h012,
    REG_ADOPTIONS    = 16'h013,
    REG_IDLE_TOTAL   = 16'h014,
    REG_IDLE_PEAK    = 16'h015,
    REG_BUDGET_CUTS  = 16'h016,
    REG_CREDIT_DROPS = 16'h017
  } esched_reg_e;

  logic [31:0] credits_sent;
  logic [31:0] credit_cells;
  logic [31:0] resend_count;
  logic [31:0] adoption_count;
  logic [31:0] cut_count;
  logic [31:0] drop_count;
  logic [IDLE_W-1:0] idle_peak;
  logic flow_access;
  logic rate_access;
  logic [PORT_INDEX_W-1:0] rate_port;
  logic waiting;
  logic [REG_DATA_W-1:0] read_value;

  assign flow_access = regs.addr >= FLOW_BASE && regs.addr < FLOW_BASE + REG_ADDR_W'(SZ.flows);
  assign rate_access = regs.addr >= RATE_BASE && regs.addr < RATE_BASE + REG_ADDR_W'(SZ.ports);
  assign rate_port   = PORT_INDEX_W'(regs.addr - RATE_BASE);
  assign flow_write  = regs.write;
  assign flow_index  = FLOW_W'(regs.addr - FLOW_BASE);
  assign flow_wdata  = regs.wdata;

  always_comb begin
    if (rate_access) begin
      read_value = 32'(shaper_rate[rate_port]);
    end else begin
      unique case (regs.addr)
        REG_IDLE_BUDGET:  read_value = idle_budget;
        REG_CLASS_WEIGHT: read_value = class_weight;
        REG_RESEND_WAIT:  read_value = 32'(resend_wait);
        REG_CREDITS_SENT: read_value = credits_sent;
        REG_CREDIT_CELLS: read_value = credit_cells;
        REG_RESENDS:      read_value = resend_count;
        REG_ADOPTIONS:    read_value = adoption_count;
        REG_IDLE_TOTAL:   read_value = 32'(idle_level);
        REG_IDLE_PEAK:    read_value = 32'(idle_peak);
        REG_BUDGET_CUTS:  read_value = cut_count;
        REG_CREDIT_DROPS: read_value = drop_count;
        default:          read_value = '0;
      endcase
    end
  end

  // Serve one access, flow entries wait for a free bank cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack     <= 1'b0;
      regs.rdata   <= '0;
      waiting      <= 1'b0;
      flow_start   <= 1'b0;
      idle_budget  <= IDLE_W'(idle_budget_default(SZ.ebufs));
      class_weight <= 32'h1111_1111;
      resend_wait  <= RESEND_WAIT_DEFAULT;
      for (int p = 0; p < SZ.ports; p++) shaper_rate[p] <= RATE_DEFAULT;
    end else begin
      regs.ack   <= 1'b0;
      flow_start <= 1'b0;
      if (waiting) begin
        if (flow_done) begin
          waiting    <= 1'b0;
          regs.ack   <= 1'b1;
          regs.rdata <= regs.write ? '0 : flow_rdata;
        end
      end else if (regs.req && !regs.ack) begin
        if (flow_access) begin
          waiting    <= 1'b1;
          flow_start <= 1'b1;
        end else begin
          regs.ack   <= 1'b1;
          regs.rdata <= regs.write ? '0 : read_value;
          if (regs.write && rate_access) begin
            shaper_rate[rate_port] <= regs.wdata[15:0];
          end else if (regs.write) begin
            unique case (regs.addr)
              REG_IDLE_BUDGET:  idle_budget <= IDLE_W'(regs.wdata[23:0]);
              REG_CLASS_WEIGHT: class_weight <= regs.wdata;
              REG_RESEND_WAIT:  resend_wait <= regs.wdata[STAMP_W-1:0];
              default:          ;
            endcase
          end
        end
      end
    end
  end

  // Count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_sent   <= '0;
      credit_cells   <= '0;
      resend_count   <= '0;
      adoption_count <= '0;
      cut_count      <= '0;
      drop_count     <= '0;
      idle_peak      <= '0;
      events         <= '0;
    end else begin
      cut_count  <= cut_count + 32'(cut);
      drop_count <= drop_count + 32'(cell_dropped);
      if (idle_level > idle_peak) idle_peak <= idle_level;
      credits_sent   <= credits_sent + 32'(granted);
      credit_cells   <= credit_cells + 32'(cell_sent);
      resend_count   <= resend_count + 32'(resends);
      adoption_count <= adoption_count + 32'(adoptions);
      events         <= {cell_sent, cut, resends != '0, adoptions != '0};
    end
  end

endmodule
