// Status cell builder

module afa_req_build
  import afa_pkg::*;
#(
    parameter  afa_size_t   SZ       = SIZE_FULL,
    localparam int unsigned VOQ_IW   = $clog2(SZ.voqs),
    localparam int unsigned GROUPS   = SZ.voqs / 8,
    localparam int unsigned GROUP_IW = (GROUPS > 1) ? $clog2(GROUPS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ADAPTER_W-1:0] adapter_id,
    input logic [SESSION_W-1:0] session,
    input logic running,

    // Count writes, one of each a cycle
    input logic               enqueued_write,
    input logic [ VOQ_IW-1:0] enqueued_voq,
    input logic [COUNT_W-1:0] enqueued_value,
    input logic               credit_write,
    input logic [ VOQ_IW-1:0] credit_voq,
    input logic [COUNT_W-1:0] credit_value,
    input logic [COUNT_W-1:0] forfeited_value,

    // Build request, taken only while there is room for the cell
    input  logic                 build_valid,
    input  logic [ GROUP_IW-1:0] build_group,
    input  logic [ADAPTER_W-1:0] build_dest,
    output logic                 build_room,

    // First flow of the group, read from the group table in the cycle after the request
    input logic [FLOW_W-1:0] stage1_first_flow,

    // Outstanding credit of the group just read, with E and the surplus for forfeits
    output logic                             build_done,
    output logic [GROUP_IW-1:0]              build_done_group,
    output logic [         7:0]              build_outstanding,
    output logic [         7:0][COUNT_W-1:0] build_enqueued,
    output logic [         7:0]              build_surplus,

    afa_ctl_if.source status_tx,
    output logic status_sent
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_IW = $clog2(FIFO_DEPTH);

  // Count banks, one per VOQ of a group, so a group reads in one cycle
  logic [7:0][COUNT_W-1:0] enqueued_rdata;
  logic [7:0][COUNT_W-1:0] credit_rdata;
  logic [7:0][COUNT_W-1:0] forfeited_rdata;
  logic [SZ.voqs-1:0] enqueued_written;
  logic [SZ.voqs-1:0] credit_written;
  logic [7:0] enqueued_valid_rdata;
  logic [7:0] credit_valid_rdata;

  logic last_enqueued_write;
  logic [VOQ_IW-1:0] last_enqueued_voq;
  logic [COUNT_W-1:0] last_enqueued_value;
  logic last_credit_write;
  logic [VOQ_IW-1:0] last_credit_voq;
  logic [COUNT_W-1:0] last_credit_value;
  logic [COUNT_W-1:0] last_forfeited_value;

  // Pipeline
  logic stage1_valid;
  logic [GROUP_IW-1:0] stage1_group;
  logic [ADAPTER_W-1:0] stage1_dest;
  logic [7:0][COUNT_W-1:0] stage1_enqueued;
  logic [7:0][COUNT_W-1:0] stage1_credit;
  logic [7:0][COUNT_W-1:0] stage1_forfeited;
  logic [7:0][COUNT_W-1:0] stage1_reported;
  logic [7:0][COUNT_W-1:0] stage1_ahead;
  afa_status_payload_t stage1_payload;

  logic stage2_valid;
  logic [ADAPTER_W-1:0] stage2_dest;
  logic [CTRL_PAYLOAD_W-1:0] stage2_payload;
  logic [31:0] stage2_crc;

  logic stage3_valid;
  logic [ADAPTER_W-1:0] stage3_dest;
  logic [CTRL_PAYLOAD_W-1:0] stage3_payload;
  logic [31:0] stage3_crc;
  afa_header_t stage3_header;

  afa_header_t [FIFO_DEPTH-1:0] fifo_header;
  logic [FIFO_DEPTH-1:0][CTRL_PAYLOAD_W-1:0] fifo_payload;
  logic [FIFO_IW-1:0] fifo_read;
  logic [FIFO_IW-1:0] fifo_write;
  logic [FIFO_IW:0] fifo_count;
  logic fifo_pop;

  for (genvar i = 0; i < 8; i++) begin : g_bank
    afa_ram_1r1w #(
        .DEPTH(GROUPS),
        .WIDTH(COUNT_W),
        .COLLISION("DISCARD")
    ) u_enqueued (
        .clk  (clk),
        .read (build_valid),
        .raddr(build_group),
        .rdata(enqueued_rdata[i]),
        .write(enqueued_write && enqueued_voq[2:0] == 3'(i)),
        .waddr(GROUP_IW'(enqueued_voq[VOQ_IW-1:3])),
        .wdata(enqueued_value)
    );

    afa_ram_1r1w #(
        .DEPTH(GROUPS),
        .WIDTH(COUNT_W),
        .COLLISION("DISCARD")
    ) u_credit (
        .clk  (clk),
        .read (build_valid),
        .raddr(build_group),
        .rdata(credit_rdata[i]),
        .write(credit_write && credit_voq[2:0] == 3'(i)),
        .waddr(GROUP_IW'(credit_voq[VOQ_IW-1:3])),
        .wdata(credit_value)
    );

    afa_ram_1r1w #(
        .DEPTH(GROUPS),
        .WIDTH(COUNT_W),
        .COLLISION("DISCARD")
    ) u_forfeited (
        .clk  (clk),
        .read (build_valid),
        .raddr(build_group),
        .rdata(forfeited_rdata[i]),
        .write(credit_write && credit_voq[2:0] == 3'(i)),
        .waddr(GROUP_IW'(credit_voq[VOQ_IW-1:3])),
        .wdata(forfeited_value)
    );
  end

  // RAM contents are unknown after reset, so entries never written read as zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueued_written <= '0;
      credit_written   <= '0;
    end else begin
      if (enqueued_write) enqueued_written[enqueued_voq] <= 1'b1;
      if (credit_write) credit_written[credit_voq] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (build_valid) begin
      enqueued_valid_rdata <= enqueued_written[8*build_group+:8];
      credit_valid_rdata   <= credit_written[8*build_group+:8];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_enqueued_write <= 1'b0;
      last_credit_write   <= 1'b0;
    end else begin
      last_enqueued_write <= enqueued_write;
      last_credit_write   <= credit_write;
    end
  end

  always_ff @(posedge clk) begin
    last_enqueued_voq <= enqueued_voq;
    last_enqueued_value <= enqueued_value;
    last_credit_voq <= credit_voq;
    last_credit_value <= credit_value;
    last_forfeited_value <= forfeited_value;
  end

  // Merge the writes made in the read cycle
  always_ff @(posedge clk) begin
    if (!rst_n) stage1_valid <= 1'b0;
    else stage1_valid <= build_valid;
  end

  always_ff @(posedge clk) begin
    if (build_valid) begin
      stage1_group <= build_group;
      stage1_dest  <= build_dest;
    end
  end

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      stage1_enqueued[i] = enqueued_valid_rdata[i] ? enqueued_rdata[i] : '0;
      stage1_credit[i] = credit_valid_rdata[i] ? credit_rdata[i] : '0;
      stage1_forfeited[i] = credit_valid_rdata[i] ? forfeited_rdata[i] : '0;
      if (last_enqueued_write && last_enqueued_voq == VOQ_IW'({stage1_group, 3'(i)}))
        stage1_enqueued[i] = last_enqueued_value;
      if (last_credit_write && last_credit_voq == VOQ_IW'({stage1_group, 3'(i)})) begin
        stage1_credit[i] = last_credit_value;
        stage1_forfeited[i] = last_forfeited_value;
      end
      stage1_reported[i] = stage1_enqueued[i] + stage1_forfeited[i];
      stage1_ahead[i] = stage1_enqueued[i] + stage1_forfeited[i] - stage1_credit[i];
    end
  end

  always_comb begin
    stage1_payload = '0;
    stage1_payload.first_flow = stage1_first_flow;
    stage1_payload.first_voq = VOQ_W'({stage1_group, 3'b000});
    stage1_payload.session = session;
    for (int i = 0; i < 8; i++) begin
      stage1_payload.entry[i].enqueued = stage1_reported[i];
      stage1_payload.entry[i].credit = stage1_credit[i];
      // Compare E + F with C in one three-operand sum to keep the path to one adder
      build_outstanding[i] = stage1_ahead[i] != '0 && !stage1_ahead[i][COUNT_W-1];
      build_surplus[i] = stage1_ahead[i][COUNT_W-1] && stage1_ahead[i][COUNT_W-2:0] != '0;
    end
  end

  assign build_enqueued = stage1_enqueued;

  assign build_done = stage1_valid;
  assign build_done_group = stage1_group;

  // Run the payload CRC-32 over two words in each of two stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_dest <= stage1_dest;
    stage2_payload <= stage1_payload;
    stage2_crc <= crc32_update(
        crc32_update(32'hFFFF_FFFF, stage1_payload[127:0]), stage1_payload[255:128]
    );
    stage3_dest <= stage2_dest;
    stage3_payload <= stage2_payload;
    stage3_crc <= crc32_update(
        crc32_update(stage2_crc, stage2_payload[383:256]), stage2_payload[511:384]
    ) ^ 32'hFFFF_FFFF;
  end

  always_comb begin
    stage3_header = '0;
    stage3_header.cell_type = CELL_STATUS;
    stage3_header.source = adapter_id;
    stage3_header.dest = DEST_W'(stage3_dest);
    stage3_header.epoch = session[0];
    stage3_header.sop = 1'b1;
    stage3_header.eop = 1'b1;
    stage3_header.length = LEN_W'(64);
    stage3_header.crc32 = stage3_crc;
  end

  // Queue the cells, a build starts only with a place reserved here
  assign build_room = 32'(fifo_count) + 32'(stage1_valid) + 32'(stage2_valid)
      + 32'(stage3_valid) < FIFO_DEPTH;
  // Nothing leaves while the adapter is not running, except a cell already offered to the lane
  assign fifo_pop = running && fifo_count != '0 && (!status_tx.valid || status_tx.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_read  <= '0;
      fifo_write <= '0;
      fifo_count <= '0;
    end else begin
      if (stage3_valid) fifo_write <= fifo_write + FIFO_IW'(1);
      if (fifo_pop) fifo_read <= fifo_read + FIFO_IW'(1);
      fifo_count <= fifo_count + (FIFO_IW + 1)'(stage3_valid) - (FIFO_IW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      fifo_header[fifo_write]  <= stage3_header;
      fifo_payload[fifo_write] <= stage3_payload;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) status_tx.valid <= 1'b0;
    else if (fifo_pop) status_tx.valid <= 1'b1;
    else if (status_tx.ready) status_tx.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      status_tx.header  <= fifo_header[fifo_read];
      status_tx.payload <= fifo_payload[fifo_read];
    end
  end

  assign status_tx.link = '0;
  assign status_sent = status_tx.valid && status_tx.ready;

endmodule
