// Egress buffer registers and counters

module afa_ebuf_regs
  import afa_pkg::*;
  import afa_ebuf_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                               clk,
    input  logic                               rst_n,
           afa_reg_if.unit                     regs,
    input  logic              [      EBUF_W:0] free_total,
    input  logic                               tx_packet,
    input  logic                               poison_drop,
    input  logic                               mc_unmapped_drop,
    input  logic                               ecc_drop,
    input  logic                               admit_drop,
    input  logic                               police_drop,
    input  logic              [           6:0] corrected_words,
    output logic              [      EBUF_W:0] reserve,
    output logic              [      EBUF_W:0] port_threshold,
    output logic              [      EBUF_W:0] full_level,
    output logic              [          31:0] class_weight,
    output afa_police_units_t                  police_start,
    output afa_police_units_t                  police_ceiling,
    output logic                               mc_start,
    output logic                               mc_write,
    output logic              [MC_GROUP_W-1:0] mc_addr,
    output logic              [           5:0] mc_wdata,
    input  logic                               mc_done,
    input  logic              [           5:0] mc_rdata,
    output logic              [   EVENT_W-1:0] events
);

  localparam logic [EBUF_W:0] THRESHOLD_DEFAULT = (EBUF_W + 1)'((SZ.ebufs >= 4096) ? 1024 : 128);
  localparam logic [EBUF_W:0] FULL_LEVEL_DEFAULT = (EBUF_W + 1)'(full_level_default(SZ.ebufs));
  localparam logic [REG_ADDR_W-1:0] TABLE_BASE = 16'h1000;
  localparam int unsigned CEILING_DEFAULT =
      (SZ.ebufs - BUFFER_RESERVE_DEFAULT) * (CELL_BYTES / UNIT_BYTES);

  typedef enum logic [REG_ADDR_W-1:0] {
    REG_FREE_BUFFERS      = 16'h000,
    REG_RESERVE           = 16'h001,
    REG_PORT_THRESHOLD    = 16'h002,
    REG_CLASS_WEIGHT      = 16'h003,
    REG_FULL_LEVEL        = 16'h004,
    REG_TX_PACKETS_LO     = 16'h010,
    REG_TX_PACKETS_HI     = 16'h011,
    REG_POISON_DROPS      = 16'h012,
    REG_ECC_DROPS         = 16'h013,
    REG_ADMIT_DROPS       = 16'h014,
    REG_ECC_CORRECTED     = 16'h015,
    REG_MC_UNMAPPED_DROPS = 16'h016,
    REG_POLICE_START      = 16'h005,
    REG_POLICE_CEILING    = 16'h006,
    REG_POLICE_DROPS      = 16'h017
  } ebuf_reg_e;

  logic [63:0] tx_packets;
  logic [31:0] tx_packets_hi;
  logic [31:0] poison_drops;
  logic [31:0] ecc_drops;
  logic [31:0] admit_drops;
  logic [31:0] ecc_corrected;
  logic [31:0] mc_unmapped_drops;
  logic [31:0] police_drops;
  logic table_access;
  logic waiting;
  logic [REG_DATA_W-1:0] read_value;

  assign table_access = regs.addr >= TABLE_BASE &&
      regs.addr < TABLE_BASE + REG_ADDR_W'(SZ.mc_groups);
  assign mc_write = regs.write;
  assign mc_addr = MC_GROUP_W'(regs.addr - TABLE_BASE);
  assign mc_wdata = regs.wdata[5:0];

  always_comb begin
    unique case (regs.addr)
      REG_FREE_BUFFERS:      read_value = 32'(free_total);
      REG_RESERVE:           read_value = 32'(reserve);
      REG_PORT_THRESHOLD:    read_value = 32'(port_threshold);
      REG_CLASS_WEIGHT:      read_value = class_weight;
      REG_FULL_LEVEL:        read_value = 32'(full_level);
      REG_TX_PACKETS_LO:     read_value = tx_packets[31:0];
      REG_TX_PACKETS_HI:     read_value = tx_packets_hi;
      REG_POISON_DROPS:      read_value = poison_drops;
      REG_ECC_DROPS:         read_value = ecc_drops;
      REG_ADMIT_DROPS:       read_value = admit_drops;
      REG_ECC_CORRECTED:     read_value = ecc_corrected;
      REG_MC_UNMAPPED_DROPS: read_value = mc_unmapped_drops;
      REG_POLICE_START:      read_value = 32'(police_start);
      REG_POLICE_CEILING:    read_value = 32'(police_ceiling);
      REG_POLICE_DROPS:      read_value = police_drops;
      default:               read_value = '0;
    endcase
  end

  // Serve one access, table accesses wait for the release stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack       <= 1'b0;
      regs.rdata     <= '0;
      waiting        <= 1'b0;
      mc_start       <= 1'b0;
      reserve        <= (EBUF_W + 1)'(BUFFER_RESERVE_DEFAULT);
      port_threshold <= THRESHOLD_DEFAULT;
      full_level     <= FULL_LEVEL_DEFAULT;
      class_weight   <= 32'h1111_1111;
      tx_packets_hi  <= '0;
    end else begin
      regs.ack <= 1'b0;
      mc_start <= 1'b0;
      if (waiting) begin
        if (mc_done) begin
          waiting    <= 1'b0;
          regs.ack   <= 1'b1;
          regs.rdata <= regs.write ? '0 : 32'(mc_rdata);
        end
      end else if (regs.req && !regs.ack) begin
        if (table_access) begin
          waiting  <= 1'b1;
          mc_start <= 1'b1;
        end else begin
          regs.ack   <= 1'b1;
          regs.rdata <= regs.write ? '0 : read_value;
          if (regs.write) begin
            unique case (regs.addr)
              REG_RESERVE:        reserve <= regs.wdata[EBUF_W:0];
              REG_PORT_THRESHOLD: port_threshold <= regs.wdata[EBUF_W:0];
              REG_CLASS_WEIGHT:   class_weight <= regs.wdata;
              REG_FULL_LEVEL:     full_level <= regs.wdata[EBUF_W:0];
              default:            ;
            endcase
          end else if (regs.addr == REG_TX_PACKETS_LO) begin
            tx_packets_hi <= tx_packets[63:32];
          end
        end
      end
    end
  end

  // Keep the admission settings and count its refusals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      police_start   <= POLICE_W'(POLICE_START_DEFAULT);
      police_ceiling <= POLICE_W'(CEILING_DEFAULT);
      police_drops   <= '0;
    end else begin
      if (!waiting && regs.req && !regs.ack && !table_access && regs.write) begin
        if (regs.addr == REG_POLICE_START) police_start <= regs.wdata[POLICE_W-1:0];
        if (regs.addr == REG_POLICE_CEILING) police_ceiling <= regs.wdata[POLICE_W-1:0];
      end
      police_drops <= police_drops + 32'(police_drop);
    end
  end

  // Count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_packets        <= '0;
      poison_drops      <= '0;
      ecc_drops         <= '0;
      admit_drops       <= '0;
      ecc_corrected     <= '0;
      mc_unmapped_drops <= '0;
      events            <= '0;
    end else begin
      tx_packets        <= tx_packets + 64'(tx_packet);
      poison_drops      <= poison_drops + 32'(poison_drop);
      ecc_drops         <= ecc_drops + 32'(ecc_drop);
      admit_drops       <= admit_drops + 32'(admit_drop);
      ecc_corrected     <= ecc_corrected + 32'(corrected_words);
      mc_unmapped_drops <= mc_unmapped_drops + 32'(mc_unmapped_drop);
      events            <= {corrected_words != '0, admit_drop, ecc_drop, poison_drop};
    end
  end

endmodule
