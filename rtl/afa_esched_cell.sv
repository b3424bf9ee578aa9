// Credit cell builder

module afa_esched_cell
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter int unsigned SOURCES = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               running,
    input  logic               [ADAPTER_W-1:0] adapter_id,
    input  logic                               epoch,
    input  logic                               bundle_valid,
    input  afa_credit_bundle_t                 bundle,
    input  logic               [  SOURCES-1:0] reachable,
    output logic                               cell_room,
           afa_ctl_if.source                   credit_tx,
    output logic                               cell_sent,
    output logic                               cell_dropped
);

  localparam int unsigned HOLD_CYCLES = 2;
  localparam int unsigned QUEUE_DEPTH = CELL_QUEUE_DEPTH;
  localparam int unsigned IN_FLIGHT = 5;

  logic open_valid;
  afa_credit_bundle_t open;
  logic [1:0] open_age;
  logic merge;
  logic emit;
  afa_credit_bundle_t joined;

  logic queued;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  afa_credit_bundle_t queue_head;
  logic load;
  logic drop;
  logic head_reachable;
  afa_credit_payload_t payload;
  logic [31:0] crc;

  // Join entries for the same source while their positions are free
  assign merge = open_valid && bundle_valid && open.source == bundle.source &&
      open.session == bundle.session && (open.valid & bundle.valid) == '0;
  assign emit = open_valid && !merge &&
      (bundle_valid || (&open.valid) || open_age == 2'(HOLD_CYCLES));

  always_comb begin
    joined = open;
    joined.valid = open.valid | bundle.valid;
    for (int i = 0; i < BANKS; i++) begin
      if (bundle.valid[i]) begin
        joined.voq[i] = bundle.voq[i];
        joined.granted[i] = bundle.granted[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_age   <= '0;
    end else if (merge) begin
      open_valid <= 1'b1;
      open_age   <= '0;
    end else if (bundle_valid) begin
      open_valid <= 1'b1;
      open_age   <= '0;
    end else if (emit) begin
      open_valid <= 1'b0;
    end else if (open_valid) begin
      open_age <= open_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (merge) open <= joined;
    else if (bundle_valid) open <= bundle;
  end

  afa_ebuf_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(afa_credit_bundle_t))
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (emit),
      .wdata(open),
      .pop  (load || drop),
      .valid(queued),
      .rdata(queue_head),
      .count(queue_count)
  );

  // Keep room for every entry that can still arrive after cell_room falls. Besides the open entry
  // and the bundle at the port, at most three fired picks or taken statuses are then in flight,
  // because no status is taken in the two cycles after a pick fires.
  assign cell_room = queue_count <= ($bits(queue_count))'(QUEUE_DEPTH - IN_FLIGHT);

  // Lay out the payload and its CRC-32
  always_comb begin
    payload = '0;
    payload.session = queue_head.session;
    payload.valid = queue_head.valid;
    for (int i = 0; i < BANKS; i++) begin
      if (queue_head.valid[i]) begin
        payload.entry[i].voq = queue_head.voq[i];
        payload.entry[i].granted = queue_head.granted[i];
      end
    end
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < CTRL_PAYLOAD_W / WORD_W; w++) begin
      crc = crc32_update(crc, payload[WORD_W*w+:WORD_W]);
    end
    crc = ~crc;
  end

  // Drop a cell whose source became unreachable after its grant rather than block the lane
  // with it. Its flows still await the credit, so a later status has it resent.
  assign head_reachable = 32'(queue_head.source) < SOURCES && reachable[queue_head.source];
  assign drop = queued && running && !head_reachable;

  // Nothing leaves while the adapter is not running
  assign load = queued && running && head_reachable && (!credit_tx.valid || credit_tx.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) credit_tx.valid <= 1'b0;
    else if (load) credit_tx.valid <= 1'b1;
    else if (credit_tx.ready) credit_tx.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      credit_tx.payload <= payload;
      credit_tx.link <= '0;
      credit_tx.header <= '{
          cell_type: CELL_CREDIT,
          source: adapter_id,
          dest: DEST_W'(queue_head.source),
          tclass: '0,
          seq: '0,
          epoch: epoch,
          sop: 1'b1,
          eop: 1'b1,
          poison: 1'b0,
          fc: '0,
          length: LEN_W'(CTRL_PAYLOAD_W / 8),
          port: '0,
          offset2: '0,
          offset3: '0,
          reserved: 1'b0,
          crc32: crc,
          crc16: '0
      };
    end
  end

  assign cell_sent = credit_tx.valid && credit_tx.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) cell_dropped <= 1'b0;
    else cell_dropped <= drop;
  end

endmodule
