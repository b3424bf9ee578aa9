// APB slave and bridge, pclk side

module afa_csr_apb
  import afa_pkg::*;
(
    input  logic                  pclk,
    input  logic                  presetn,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are whole words, the byte offset bits are ignored
    input  logic [APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [REG_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic                  pready,
    output logic [REG_DATA_W-1:0] prdata,
    output logic                  pslverr,
    output logic                  bridge_req,
    output logic [APB_ADDR_W-1:2] bridge_addr,
    output logic                  bridge_write,
    output logic [REG_DATA_W-1:0] bridge_wdata,
    output logic [           3:0] bridge_strb,
    input  logic                  bridge_ack,
    input  logic [REG_DATA_W-1:0] bridge_rdata,
    input  logic                  bridge_error,
    input  logic                  core_rst_n,
    input  logic                  core_running,
    input  logic [ SESSION_W-1:0] core_session,
    output logic [ SESSION_W-1:0] session
);

  localparam logic [13:0] WORD_SESSION = 14'h005;
  localparam logic [13:0] WORD_STATUS = 14'h006;

  // After an APB reset, wait this long before starting a core access, so an access abandoned by
  // the reset has either been seen and answered by the core or not seen at all.
  localparam int unsigned DRAIN_CYCLES = 8;

  typedef enum logic [2:0] {
    APB_IDLE,
    APB_LOCAL,
    APB_LAUNCH,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e                              state;
  logic       [$clog2(DRAIN_CYCLES+1)-1:0] drain;
  logic                                    ack_sync;
  logic                                    core_rst_n_sync;
  logic                                    core_rst_n_last;
  logic                                    core_rst_n_seen;
  logic                                    core_up;
  logic       [             SESSION_W-1:0] core_session_sync;
  logic                                    running_sync;
  logic                                    local_access;
  logic       [                      13:0] word;
  logic       [            REG_DATA_W-1:0] local_rdata;

  // Synchronize the core side
  afa_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(bridge_ack),
      .sync_out(ack_sync)
  );

  // Keep these running through an APB reset, which loads SESSION from the core's session
  afa_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_rst_sync (
      .clk     (pclk),
      .rst_n   (1'b1),
      .async_in(core_rst_n),
      .sync_out(core_rst_n_sync)
  );

  afa_sync #(
      .WIDTH      (SESSION_W),
      .RESET_VALUE('0)
  ) u_session_sync (
      .clk     (pclk),
      .rst_n   (1'b1),
      .async_in(core_session),
      .sync_out(core_session_sync)
  );

  // Trust the session bus only once the core has been seen out of reset for two samples. It
  // changes only during a core reset, and the extra sample covers bits that settle a cycle apart.
  always_ff @(posedge pclk) core_rst_n_last <= core_rst_n_sync;

  assign core_up = core_rst_n_sync && core_rst_n_last;

  afa_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_running_sync (
      .clk     (pclk),
      .rst_n   (presetn),
      .async_in(core_running),
      .sync_out(running_sync)
  );

  // Decode the registers kept in the APB domain
  assign word = paddr[15:2];
  assign local_access = (paddr[19:16] == WIN_CSR) &&
      ((word == WORD_SESSION) || (word == WORD_STATUS));

  always_comb begin
    case (word)
      WORD_SESSION: local_rdata = REG_DATA_W'(session);
      WORD_STATUS: local_rdata = REG_DATA_W'({!core_rst_n_sync, running_sync});
      default: local_rdata = '0;
    endcase
  end

  // Run the APB transfer
  always_ff @(posedge pclk) begin
    if (!presetn) begin
      state           <= APB_IDLE;
      drain           <= ($clog2(DRAIN_CYCLES + 1))'(DRAIN_CYCLES);
      pready          <= 1'b0;
      prdata          <= '0;
      pslverr         <= 1'b0;
      bridge_req      <= 1'b0;
      core_rst_n_seen <= core_up;

      // Keep the session in use, or start again from 0 with the core in reset as at power-on
      session         <= core_up ? core_session_sync : '0;
    end else begin
      if (drain != '0) drain <= drain - 1'b1;
      core_rst_n_seen <= core_rst_n_sync;

      // Count every core reset exit, a software write in the same cycle wins
      if (core_rst_n_sync && !core_rst_n_seen) session <= session + 1'b1;

      case (state)
        APB_IDLE: begin
          if (psel && !penable) begin
            if (local_access) begin
              state   <= APB_LOCAL;
              pready  <= 1'b1;
              prdata  <= local_rdata;
              pslverr <= 1'b0;
            end else begin
              state <= APB_LAUNCH;
            end
          end
        end
        APB_LOCAL: begin
          if (psel && penable) begin
            state  <= APB_IDLE;
            pready <= 1'b0;
            if (pwrite && (word == WORD_SESSION) && pstrb[0]) session <= pwdata[SESSION_W-1:0];
          end
        end
        APB_LAUNCH: begin
          if (!ack_sync && (drain == '0)) begin
            state      <= APB_WAIT;
            bridge_req <= 1'b1;
          end
        end
        APB_WAIT: begin
          if (ack_sync) begin
            state      <= APB_DONE;
            bridge_req <= 1'b0;
            pready     <= 1'b1;
            prdata     <= bridge_rdata;
            pslverr    <= bridge_error;
          end
        end
        APB_DONE: begin
          state   <= APB_IDLE;
          pready  <= 1'b0;
          pslverr <= 1'b0;
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  // Hold the request fields for the core, they change only while no request is raised
  always_ff @(posedge pclk) begin
    if (state == APB_IDLE && psel && !penable && !local_access) begin
      bridge_addr  <= paddr[APB_ADDR_W-1:2];
      bridge_write <= pwrite;
      bridge_wdata <= pwdata;
      bridge_strb  <= pstrb;
    end
  end

endmodule
