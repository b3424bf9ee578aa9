// Register file and bridge, core side

module afa_csr_core
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ           = SIZE_FULL,
    localparam int unsigned UNIT_WINDOWS = 10
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           bridge_req,
    input  logic        [  APB_ADDR_W-1:2]                 bridge_addr,
    input  logic                                           bridge_write,
    input  logic        [  REG_DATA_W-1:0]                 bridge_wdata,
    input  logic        [             3:0]                 bridge_strb,
    output logic                                           bridge_ack,
    output logic        [  REG_DATA_W-1:0]                 bridge_rdata,
    output logic                                           bridge_error,
    input  logic        [   SESSION_W-1:0]                 session,
    output logic        [UNIT_WINDOWS-1:0]                 unit_req,
    output logic                                           unit_write,
    output logic        [  REG_ADDR_W-1:0]                 unit_addr,
    output logic        [  REG_DATA_W-1:0]                 unit_wdata,
    input  logic        [UNIT_WINDOWS-1:0]                 unit_ack,
    input  logic        [UNIT_WINDOWS-1:0][REG_DATA_W-1:0] unit_rdata,
    input  logic        [UNIT_WINDOWS-1:0][   EVENT_W-1:0] unit_events,
    output logic                                           irq,
    output afa_cfg_t                                       cfg,
    output afa_inject_t                                    inject
);

  localparam int unsigned TIMEOUT_CYCLES = 256;
  localparam int unsigned STATUS0_WINDOWS = 8;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h41464131;

  // Register offsets
  localparam logic [13:0] WORD_ID = 14'h000;
  localparam logic [13:0] WORD_CONTROL = 14'h001;
  localparam logic [13:0] WORD_ADAPTER = 14'h002;
  localparam logic [13:0] WORD_ACTIVE_LINKS = 14'h003;
  localparam logic [13:0] WORD_PLANES = 14'h004;
  localparam logic [13:0] WORD_REFRESH = 14'h008;
  localparam logic [13:0] WORD_GAP_TIMEOUT = 14'h009;
  localparam logic [13:0] WORD_OPEN_TIMEOUT = 14'h00A;
  localparam logic [13:0] WORD_SKEW_HOLD = 14'h00B;
  localparam logic [13:0] WORD_LINK_UP = 14'h00C;
  localparam logic [13:0] WORD_REACH_TIMEOUT = 14'h00D;
  localparam logic [13:0] WORD_AGE_OUT = 14'h00E;
  localparam logic [13:0] WORD_QUIET = 14'h00F;
  localparam logic [13:0] WORD_PACK_HOLD = 14'h010;
  localparam logic [13:0] WORD_IDLE_FORFEIT = 14'h011;
  localparam logic [13:0] WORD_IRQ_STATUS0 = 14'h014;
  localparam logic [13:0] WORD_IRQ_STATUS1 = 14'h015;
  localparam logic [13:0] WORD_IRQ_MASK0 = 14'h016;
  localparam logic [13:0] WORD_IRQ_MASK1 = 14'h017;
  localparam logic [13:0] WORD_INJECT = 14'h018;

  localparam int unsigned STATUS1_W = (UNIT_WINDOWS - STATUS0_WINDOWS) * EVENT_W;

  typedef enum logic [2:0] {
    CORE_IDLE,
    CORE_DECODE,
    CORE_UNIT,
    CORE_REISSUE
  } core_state_e;

  core_state_e                              state;
  logic                                     req_sync;
  logic        [             SESSION_W-1:0] session_sync;
  logic        [            APB_ADDR_W-1:2] addr;
  logic                                     write;
  logic        [            REG_DATA_W-1:0] wdata;
  logic        [                       3:0] strb;
  logic        [            REG_DATA_W-1:0] byte_mask;
  logic        [                       3:0] window;
  logic        [                      13:0] word;
  logic        [  $clog2(UNIT_WINDOWS)-1:0] unit;
  logic        [$clog2(TIMEOUT_CYCLES)-1:0] timer;
  logic                                     merge;

  // Registers
  logic                                     enable;
  logic                                     mesh_mode;
  logic        [             ADAPTER_W-1:0] adapter_id;
  logic        [               ADAPTER_W:0] system_size;
  logic        [             MAX_LINKS-1:0] active_links;
  logic        [                       2:0] plane_count;
  logic        [                       3:0] class_count;
  logic        [                      15:0] refresh_cycles;
  logic        [                      15:0] gap_timeout_cycles;
  logic        [                      19:0] open_timeout_cycles;
  logic        [                      15:0] skew_hold_cycles;
  logic        [                      19:0] link_up_cycles;
  logic        [                      19:0] reach_timeout_cycles;
  logic        [                      23:0] age_out_cycles;
  logic        [                      19:0] quiet_cycles;
  logic        [                       3:0] pack_hold_cycles;
  logic        [                       7:0] idle_forfeit;
  logic        [            REG_DATA_W-1:0] irq_status0;
  logic        [             STATUS1_W-1:0] irq_status1;
  logic        [            REG_DATA_W-1:0] irq_mask0;
  logic        [             STATUS1_W-1:0] irq_mask1;
  logic        [                       2:0] inject_target;
  logic                                     inject_double;
  logic        [                      19:0] quiet_count;
  logic                                     quiet_done;
  logic        [             SESSION_W-1:0] core_session;

  // Keep these synchronizers running through a core reset, so that a request raised during the
  // reset is answered with an error and the session is current when the reset ends.
  afa_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(bridge_req),
      .sync_out(req_sync)
  );

  afa_sync #(
      .WIDTH      (SESSION_W),
      .RESET_VALUE('0)
  ) u_session_sync (
      .clk     (clk),
      .rst_n   (1'b1),
      .async_in(session),
      .sync_out(session_sync)
  );

  // Decode the captured request
  assign window = addr[19:16];
  assign word   = addr[15:2];
  assign unit   = ($clog2(UNIT_WINDOWS))'(window - 4'd1);
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_byte_mask
    assign byte_mask[8*byte_index+:8] = {8{strb[byte_index]}};
  end

  function automatic logic [REG_DATA_W-1:0] merge_bytes(input logic [REG_DATA_W-1:0] old_value,
                                                        input logic [REG_DATA_W-1:0] new_value,
                                                        input logic [REG_DATA_W-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Read the core-domain registers
  logic [REG_DATA_W-1:0] local_rdata;
  logic [REG_DATA_W-1:0] local_next;

  always_comb begin
    case (word)
      WORD_ID: local_rdata = ID_VALUE;
      WORD_CONTROL: local_rdata = REG_DATA_W'({mesh_mode, enable});
      WORD_ADAPTER: local_rdata = REG_DATA_W'({system_size, adapter_id});
      WORD_ACTIVE_LINKS: local_rdata = REG_DATA_W'(active_links);
      WORD_PLANES: local_rdata = REG_DATA_W'({class_count, 5'd0, plane_count});
      WORD_REFRESH: local_rdata = REG_DATA_W'(refresh_cycles);
      WORD_GAP_TIMEOUT: local_rdata = REG_DATA_W'(gap_timeout_cycles);
      WORD_OPEN_TIMEOUT: local_rdata = REG_DATA_W'(open_timeout_cycles);
      WORD_SKEW_HOLD: local_rdata = REG_DATA_W'(skew_hold_cycles);
      WORD_LINK_UP: local_rdata = REG_DATA_W'(link_up_cycles);
      WORD_REACH_TIMEOUT: local_rdata = REG_DATA_W'(reach_timeout_cycles);
      WORD_AGE_OUT: local_rdata = REG_DATA_W'(age_out_cycles);
      WORD_QUIET: local_rdata = REG_DATA_W'(quiet_cycles);
      WORD_PACK_HOLD: local_rdata = REG_DATA_W'(pack_hold_cycles);
      WORD_IDLE_FORFEIT: local_rdata = REG_DATA_W'(idle_forfeit);
      WORD_IRQ_STATUS0: local_rdata = irq_status0;
      WORD_IRQ_STATUS1: local_rdata = REG_DATA_W'(irq_status1);
      WORD_IRQ_MASK0: local_rdata = irq_mask0;
      WORD_IRQ_MASK1: local_rdata = REG_DATA_W'(irq_mask1);
      WORD_INJECT: local_rdata = REG_DATA_W'({inject_double, inject_target});
      default: local_rdata = '0;
    endcase
  end

  assign local_next = merge_bytes(local_rdata, wdata, byte_mask);

  // Serve one bridge request at a time
  logic local_write;
  logic irq_clear0_valid;
  logic irq_clear1_valid;

  assign local_write = (state == CORE_DECODE) && req_sync && (window == WIN_CSR) && write;
  assign irq_clear0_valid = local_write && (word == WORD_IRQ_STATUS0);
  assign irq_clear1_valid = local_write && (word == WORD_IRQ_STATUS1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // Answer every request seen during the reset with an error
      state      <= CORE_IDLE;
      bridge_ack <= req_sync;
      unit_req   <= '0;
      unit_write <= 1'b0;
      timer      <= '0;
      merge      <= 1'b0;

      // Leave an answer already acknowledged as it is. The APB side samples it on pclk some
      // cycles after the acknowledge, so a change now could be caught half old and half new.
      if (!bridge_ack) begin
        bridge_error <= 1'b1;
        bridge_rdata <= '0;
      end
    end else if (!req_sync && (state != CORE_IDLE)) begin
      // Abandon the access when the APB side withdraws it (APB reset)
      state    <= CORE_IDLE;
      unit_req <= '0;
      merge    <= 1'b0;
    end else begin
      case (state)
        CORE_IDLE: begin
          if (!req_sync) begin
            bridge_ack <= 1'b0;
          end else if (!bridge_ack) begin
            state <= CORE_DECODE;
          end
        end
        CORE_DECODE: begin
          bridge_error <= 1'b0;
          bridge_rdata <= '0;
          if (window == WIN_CSR) begin
            state        <= CORE_IDLE;
            bridge_ack   <= 1'b1;
            bridge_rdata <= write ? '0 : local_rdata;
          end else if ((window > WIN_ESCHED) || (write && (strb == '0))) begin
            state      <= CORE_IDLE;
            bridge_ack <= 1'b1;
          end else begin
            state          <= CORE_UNIT;
            unit_req[unit] <= 1'b1;
            unit_write     <= write && (strb == '1);
            merge          <= write && (strb != '1);
            timer          <= '0;
          end
        end
        CORE_UNIT: begin
          if (unit_ack[unit]) begin
            unit_req <= '0;
            if (merge) begin
              state      <= CORE_REISSUE;
              merge      <= 1'b0;
              unit_write <= 1'b1;
            end else begin
              state        <= CORE_IDLE;
              bridge_ack   <= 1'b1;
              bridge_rdata <= unit_write ? '0 : unit_rdata[unit];
            end
          end else if (timer == ($clog2(TIMEOUT_CYCLES))'(TIMEOUT_CYCLES - 1)) begin
            state        <= CORE_IDLE;
            unit_req     <= '0;
            bridge_ack   <= 1'b1;
            bridge_error <= 1'b1;
          end else begin
            timer <= timer + 1'b1;
          end
        end
        CORE_REISSUE: begin
          state          <= CORE_UNIT;
          unit_req[unit] <= 1'b1;
          timer          <= '0;
        end
        default: state <= CORE_IDLE;
      endcase
    end
  end

  // Capture the request and build merged write data for partial writes to a unit
  always_ff @(posedge clk) begin
    if (state == CORE_IDLE && req_sync && !bridge_ack) begin
      addr  <= bridge_addr;
      write <= bridge_write;
      wdata <= bridge_wdata;
      strb  <= bridge_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (state == CORE_DECODE) begin
      unit_addr  <= REG_ADDR_W'(word);
      unit_wdata <= wdata;
    end else if (state == CORE_UNIT && merge && unit_ack[unit]) begin
      unit_wdata <= merge_bytes(unit_rdata[unit], wdata, byte_mask);
    end
  end

  // Mode and timer registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable               <= 1'b0;
      mesh_mode            <= 1'b0;
      adapter_id           <= '0;
      system_size          <= (ADAPTER_W + 1)'(2);
      active_links         <= MAX_LINKS'((1 << SZ.links) - 1);
      plane_count          <= 3'd1;
      class_count          <= 4'd8;
      refresh_cycles       <= 16'd425;
      gap_timeout_cycles   <= 16'd1700;
      open_timeout_cycles  <= 20'd27200;
      skew_hold_cycles     <= 16'd1275;
      link_up_cycles       <= 20'd4250;
      reach_timeout_cycles <= 20'd4250;
      age_out_cycles       <= 24'd42500;
      quiet_cycles         <= 20'd1700;
      pack_hold_cycles     <= 4'd2;
      idle_forfeit         <= 8'd8;
      irq_mask0            <= '0;
      irq_mask1            <= '0;
      inject_target        <= INJECT_NONE;
      inject_double        <= 1'b0;
    end else if (local_write) begin
      case (word)
        WORD_CONTROL: {mesh_mode, enable} <= local_next[1:0];
        WORD_ADAPTER: {system_size, adapter_id} <= local_next[16:0];
        WORD_ACTIVE_LINKS: active_links <= local_next[MAX_LINKS-1:0];
        WORD_PLANES: begin
          plane_count <= local_next[2:0];
          class_count <= local_next[11:8];
        end
        WORD_REFRESH: refresh_cycles <= local_next[15:0];
        WORD_GAP_TIMEOUT: gap_timeout_cycles <= local_next[15:0];
        WORD_OPEN_TIMEOUT: open_timeout_cycles <= local_next[19:0];
        WORD_SKEW_HOLD: skew_hold_cycles <= local_next[15:0];
        WORD_LINK_UP: link_up_cycles <= local_next[19:0];
        WORD_REACH_TIMEOUT: reach_timeout_cycles <= local_next[19:0];
        WORD_AGE_OUT: age_out_cycles <= local_next[23:0];
        WORD_QUIET: quiet_cycles <= local_next[19:0];
        WORD_PACK_HOLD: pack_hold_cycles <= local_next[3:0];
        WORD_IDLE_FORFEIT: idle_forfeit <= local_next[7:0];
        WORD_IRQ_MASK0: irq_mask0 <= local_next;
        WORD_IRQ_MASK1: irq_mask1 <= local_next[STATUS1_W-1:0];
        WORD_INJECT: {inject_double, inject_target} <= local_next[3:0];
        default: ;
      endcase
    end
  end

  // Latch unit events, a new event wins over a clear in the same cycle
  logic [REG_DATA_W-1:0] events0;
  logic [ STATUS1_W-1:0] events1;

  assign events0 = unit_events[STATUS0_WINDOWS-1:0];
  assign events1 = unit_events[UNIT_WINDOWS-1:STATUS0_WINDOWS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status0 <= '0;
      irq_status1 <= '0;
      irq         <= 1'b0;
    end else begin
      irq_status0 <= (irq_status0 & ~(irq_clear0_valid ? (wdata & byte_mask) : '0)) | events0;
      irq_status1 <= (irq_status1 & ~(irq_clear1_valid ? STATUS1_W'(wdata & byte_mask) : '0)) |
          events1;
      irq <= |(irq_status0 & irq_mask0) || |(irq_status1 & irq_mask1);
    end
  end

  // Start traffic once enabled and quiet for the configured time after a reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_count <= '0;
      quiet_done  <= 1'b0;
    end else if (enable && !quiet_done) begin
      if (quiet_count >= quiet_cycles) quiet_done <= 1'b1;
      else quiet_count <= quiet_count + 1'b1;
    end
  end

  // Take the session as the core leaves reset, one past the APB value that is counted up then
  always_ff @(posedge clk) begin
    if (!rst_n) core_session <= session_sync + 1'b1;
  end

  // Present the configuration
  logic running;
  logic inject_arm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running    <= 1'b0;
      inject_arm <= 1'b0;
    end else begin
      running    <= enable && quiet_done;
      inject_arm <= local_write && (word == WORD_INJECT) && strb[0] && wdata[4];
    end
  end

  always_comb begin
    cfg.enable               = enable;
    cfg.running              = running;
    cfg.mesh_mode            = mesh_mode;
    cfg.adapter_id           = adapter_id;
    cfg.system_size          = system_size;
    cfg.active_links         = active_links;
    cfg.plane_count          = plane_count;
    cfg.class_count          = class_count;
    cfg.session              = core_session;
    cfg.refresh_cycles       = refresh_cycles;
    cfg.gap_timeout_cycles   = gap_timeout_cycles;
    cfg.open_timeout_cycles  = open_timeout_cycles;
    cfg.skew_hold_cycles     = skew_hold_cycles;
    cfg.link_up_cycles       = link_up_cycles;
    cfg.reach_timeout_cycles = reach_timeout_cycles;
    cfg.age_out_cycles       = age_out_cycles;
    cfg.pack_hold_cycles     = pack_hold_cycles;
    cfg.idle_forfeit         = idle_forfeit;
    inject.arm               = inject_arm;
    inject.target            = afa_inject_target_e'(inject_target);
    inject.double_bit        = inject_double;
  end

endmodule
