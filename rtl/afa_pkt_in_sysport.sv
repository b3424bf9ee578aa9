// System-port table

module afa_pkt_in_sysport
  import afa_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 lookup_valid,
    input  logic [SYSPORT_W-1:0] lookup_index,
    output logic                 entry_valid,
    output logic [    VOQ_W-1:0] entry_base,
    input  logic                 reg_req,
    input  logic                 reg_write,
    input  logic [SYSPORT_W-1:0] reg_index,
    input  logic [      VOQ_W:0] reg_wdata,
    output logic                 reg_ack,
    output logic [      VOQ_W:0] reg_rdata
);

  // Sixteen entries share a RAM row. A flop per row marks rows written since reset, so a reset
  // clears the table at once without a sweep.
  localparam int unsigned ENTRY_W = VOQ_W + 1;
  localparam int unsigned ROW_ENTRIES = 16;
  localparam int unsigned SLOT_W = $clog2(ROW_ENTRIES);
  localparam int unsigned ROWS = SZ.sysports / ROW_ENTRIES;
  localparam int unsigned ROW_W = ROW_ENTRIES * ENTRY_W;
  localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_READ_WAIT,
    REG_MERGE
  } reg_state_e;

  logic       [      ROWS-1:0] row_written;
  logic       [ROW_ADDR_W-1:0] lookup_row;
  logic       [    SLOT_W-1:0] lookup_slot;
  logic       [ROW_ADDR_W-1:0] reg_row;
  logic       [    SLOT_W-1:0] reg_slot;

  logic                        ram_enable;
  logic                        ram_write;
  logic       [ROW_ADDR_W-1:0] ram_addr;
  logic       [     ROW_W-1:0] ram_wdata;
  logic       [     ROW_W-1:0] ram_rdata;

  reg_state_e                  reg_state;
  logic                        reg_ram_enable;
  logic                        reg_ram_write;
  logic       [     ROW_W-1:0] reg_ram_wdata;
  logic       [     ROW_W-1:0] merge_row;
  logic                        free_cycle;

  logic                        lookup_written;
  logic       [    SLOT_W-1:0] lookup_slot_q;
  logic       [   ENTRY_W-1:0] lookup_entry;

  assign lookup_row  = ROW_ADDR_W'(lookup_index >> SLOT_W);
  assign lookup_slot = lookup_index[SLOT_W-1:0];
  assign reg_row     = ROW_ADDR_W'(reg_index >> SLOT_W);
  assign reg_slot    = reg_index[SLOT_W-1:0];
  assign free_cycle  = !lookup_valid;

  // Share the single port, lookups first
  assign ram_enable  = lookup_valid || reg_ram_enable;
  assign ram_write   = !lookup_valid && reg_ram_write;
  assign ram_addr    = lookup_valid ? lookup_row : reg_row;
  assign ram_wdata   = reg_ram_wdata;

  afa_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_table (
      .clk   (clk),
      .enable(ram_enable),
      .write (ram_write),
      .addr  (ram_addr),
      .wdata (ram_wdata),
      .rdata (ram_rdata)
  );

  // Look up an entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_written <= 1'b0;
      lookup_slot_q  <= '0;
    end else if (lookup_valid) begin
      lookup_written <= row_written[lookup_row];
      lookup_slot_q  <= lookup_slot;
    end
  end

  assign lookup_entry = lookup_written ? ram_rdata[lookup_slot_q*ENTRY_W+:ENTRY_W] : '0;
  assign entry_valid  = lookup_entry[VOQ_W];
  assign entry_base   = lookup_entry[VOQ_W-1:0];

  // Register access, one request at a time in the cycles lookups leave free
  always_comb begin
    reg_ram_enable = 1'b0;
    reg_ram_write  = 1'b0;
    reg_ram_wdata  = merge_row;
    if (reg_req && !reg_ack) begin
      case (reg_state)
        REG_IDLE: begin
          if (reg_write && !row_written[reg_row]) begin
            reg_ram_enable = 1'b1;
            reg_ram_write = 1'b1;
            reg_ram_wdata = '0;
            reg_ram_wdata[reg_slot*ENTRY_W+:ENTRY_W] = reg_wdata;
          end else if (row_written[reg_row]) begin
            reg_ram_enable = 1'b1;
          end
        end
        REG_MERGE: begin
          reg_ram_enable = 1'b1;
          reg_ram_write  = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_state   <= REG_IDLE;
      reg_ack     <= 1'b0;
      reg_rdata   <= '0;
      row_written <= '0;
    end else begin
      reg_ack <= 1'b0;
      if (!reg_req || reg_ack) begin
        reg_state <= REG_IDLE;
      end else begin
        case (reg_state)
          REG_IDLE: begin
            if (!row_written[reg_row] && !reg_write) begin
              reg_ack   <= 1'b1;
              reg_rdata <= '0;
            end else if (free_cycle) begin
              if (reg_ram_write) begin
                row_written[reg_row] <= 1'b1;
                reg_ack <= 1'b1;
              end else begin
                reg_state <= REG_READ_WAIT;
              end
            end
          end
          REG_READ_WAIT: begin
            if (reg_write) begin
              reg_state <= REG_MERGE;
            end else begin
              reg_state <= REG_IDLE;
              reg_ack   <= 1'b1;
              reg_rdata <= ram_rdata[reg_slot*ENTRY_W+:ENTRY_W];
            end
          end
          REG_MERGE: begin
            if (free_cycle) begin
              reg_state <= REG_IDLE;
              reg_ack   <= 1'b1;
            end
          end
          default: reg_state <= REG_IDLE;
        endcase
      end
    end
  end

  // Hold the row read for a merge, lookups may reuse the read port meanwhile
  always_ff @(posedge clk) begin
    if (reg_state == REG_READ_WAIT) begin
      merge_row <= ram_rdata;
      merge_row[reg_slot*ENTRY_W+:ENTRY_W] <= reg_wdata;
    end
  end

endmodule
