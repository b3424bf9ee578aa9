// Egress credit scheduler

module afa_esched
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter afa_size_t SZ = SIZE_FULL
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the timing and identity fields of the mode registers are used here
    input afa_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_ctl_if.sink status_rx,
    afa_ctl_if.source credit_tx,
    input logic [31:0] port_full,
    input logic out_beat,
    input logic out_last,
    input logic [CELL_BYTES-1:0] out_keep,
    input afa_m_tuser_t out_user,
    /* verilator lint_off UNUSEDSIGNAL */
    // A peer reset reaches every flow through the session carried in its status
    afa_peer_if.user peer,
    // Only reachability is used, not the link masks
    afa_reach_if.user reach,
    /* verilator lint_on UNUSEDSIGNAL */
    afa_police_if.source police,
    afa_reg_if.unit regs,
    output logic [EVENT_W-1:0] events
);

  localparam int unsigned PORT_INDEX_W = (SZ.ports > 1) ? $clog2(SZ.ports) : 1;
  localparam int unsigned LIST_W = $clog2(SZ.ports * SZ.classes);

  logic [STAMP_W-1:0] stamp;
  logic [15:0] step_phase;
  logic [15:0] step_length;
  logic [255:0] reach_self;
  logic [SZ.adapters-1:0] reachable;
  logic [STAMP_W-1:0] resend_wait;
  logic cell_dropped;
  logic status_valid;
  logic status_ready;
  logic intake_push;
  afa_status_cell_t intake_cell;
  afa_status_cell_t status_cell;
  logic [$clog2(STATUS_QUEUE_DEPTH+1)-1:0] intake_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits and the source VOQ are not needed, the flows are named by first_flow
  afa_status_payload_t status_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sweep_done;
  logic lane_room;
  logic cell_room;

  logic [BANKS-1:0] lane_push;
  logic [BANKS-1:0][FLOW_W-1:0] lane_flow;
  logic [BANKS-1:0][LIST_W-1:0] lane_list;
  logic reappend;
  logic [FLOW_W-1:0] reappend_flow;
  logic [LIST_W-1:0] reappend_list;
  logic [SZ.ports-1:0] credit;
  logic consume;
  logic [PORT_INDEX_W-1:0] consume_port;
  logic pick_valid;
  logic [FLOW_W-1:0] pick_flow;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the port of a picked list is needed here
  logic [LIST_W-1:0] pick_list;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PORT_INDEX_W-1:0] decide_port;
  logic [PORT_INDEX_W-1:0] grant_port;
  logic refund_valid;
  logic [5:0] refund_units;
  logic [BANKS-1:0] charge_valid;
  logic [BANKS-1:0][PORT_W-1:0] charge_port;
  logic [BANKS-1:0][PORT_INDEX_W-1:0] charge_index;
  logic [BANKS-1:0][CHARGE_W-1:0] charge_units;
  logic return_valid;
  logic [PORT_W-1:0] return_port;
  logic [5:0] return_bytes;
  logic [SZ.ports-1:0][TOKEN_W-1:0] cut_tokens;
  logic cut_grant;
  logic held;
  logic cut_pending;
  logic cut_allowed;

  logic bundle_valid;
  logic resend_backlog;
  afa_credit_bundle_t bundle;
  logic [IDLE_W-1:0] idle_budget;
  logic [31:0] class_weight;
  logic [SZ.ports-1:0][15:0] shaper_rate;
  logic [3:0] adoptions;
  logic [3:0] resends;
  logic granted;
  logic cut;
  logic [IDLE_W-1:0] idle_level;
  logic cell_sent;
  logic flow_start;
  logic flow_write;
  logic [FLOW_W-1:0] flow_index;
  /* verilator lint_off UNUSEDSIGNAL */
  // FLOW has 28 defined bits
  logic [31:0] flow_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flow_done;
  logic [31:0] flow_rdata;

  // Count time in eighths of a refresh period, rounded up so eight steps cover a whole period
  assign step_length = (cfg.refresh_cycles < 16'd8) ? 16'd1 :
      16'((17'(cfg.refresh_cycles) + 17'd7) >> 3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= '0;
      step_phase <= '0;
    end else if (step_phase + 1'b1 >= step_length) begin
      stamp <= stamp + 1'b1;
      step_phase <= '0;
    end else begin
      step_phase <= step_phase + 1'b1;
    end
  end

  // In mesh mode the adapter reaches itself through the loopback lane
  assign reach_self = reach.reachable | ((cfg.mesh_mode ? 256'(1) : 256'(0)) << cfg.adapter_id);
  assign reachable = reach_self[SZ.adapters-1:0];

  // Queue every status cell as it arrives. Only status cells are expected here, anything else
  // is taken and dropped.
  assign status_payload = afa_status_payload_t'(status_rx.payload);
  assign status_rx.ready = intake_count < ($bits(intake_count))'(STATUS_QUEUE_DEPTH);
  assign intake_push = status_rx.valid && status_rx.ready &&
      status_rx.header.cell_type == CELL_STATUS;
  assign intake_cell = '{
          source: status_rx.header.source,
          session: status_payload.session,
          first_flow: status_payload.first_flow,
          entry: status_payload.entry
      };

  afa_ebuf_fifo #(
      .DEPTH(STATUS_QUEUE_DEPTH),
      .WIDTH($bits(afa_status_cell_t))
  ) u_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .push (intake_push),
      .wdata(intake_cell),
      .pop  (status_valid && status_ready),
      .valid(status_valid),
      .rdata(status_cell),
      .count(intake_count)
  );

  // Carry the port of a pick to its grant, where the unused part of its credit is returned
  always_ff @(posedge clk) begin
    decide_port <= pick_list[LIST_W-1:CLASS_W];
    grant_port  <= decide_port;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_charge_port
    assign charge_index[b] = PORT_INDEX_W'(charge_port[b]);
  end

  // A cut grant of the same port one stage ahead has not yet taken its token
  assign cut_pending = cut_grant && grant_port == decide_port;
  assign cut_allowed = cut_tokens[decide_port] > (cut_pending ? TOKEN_W'(1) : TOKEN_W'(0));

  afa_esched_return u_return (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_beat    (out_beat),
      .out_last    (out_last),
      .out_keep    (out_keep),
      .out_user    (out_user),
      .return_valid(return_valid),
      .return_port (return_port),
      .return_bytes(return_bytes)
  );

  afa_esched_shaper #(
      .PORTS(SZ.ports),
      .LANES(BANKS)
  ) u_shaper (
      .clk         (clk),
      .rst_n       (rst_n),
      .running     (cfg.running),
      .rate        (shaper_rate),
      .port_full   (port_full[SZ.ports-1:0]),
      .consume     (consume),
      .consume_port(consume_port),
      .refund_valid(refund_valid),
      .refund_port (grant_port),
      .refund_units(refund_units),
      .charge_valid(charge_valid),
      .charge_port (charge_index),
      .charge_units(charge_units),
      .return_valid(return_valid && 32'(return_port) < SZ.ports),
      .return_port (PORT_INDEX_W'(return_port)),
      .return_bytes(return_bytes),
      .cut_take    (cut_grant),
      .cut_port    (grant_port),
      .hold        (held),
      .credit      (credit),
      .cut_tokens  (cut_tokens)
  );

  afa_esched_list #(
      .SZ(SZ)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_push    (lane_push),
      .lane_flow    (lane_flow),
      .lane_list    (lane_list),
      .lane_room    (lane_room),
      .reappend     (reappend),
      .reappend_flow(reappend_flow),
      .reappend_list(reappend_list),
      .credit       (credit),
      .class_weight (class_weight),
      .fire_enable  (sweep_done && cfg.running && cell_room && !resend_backlog),
      .consume      (consume),
      .consume_port (consume_port),
      .pick_valid   (pick_valid),
      .pick_flow    (pick_flow),
      .pick_list    (pick_list)
  );

  afa_esched_flow #(
      .SZ(SZ)
  ) u_flow (
      .clk           (clk),
      .rst_n         (rst_n),
      .idle_budget   (idle_budget),
      .stamp         (stamp),
      .resend_wait   (resend_wait),
      .reachable     (reachable),
      .status_valid  (status_valid),
      .status_ready  (status_ready),
      .status_cell   (status_cell),
      .lane_room     (lane_room),
      .cell_room     (cell_room),
      .pick_valid    (pick_valid),
      .pick_flow     (pick_flow),
      .lane_push     (lane_push),
      .lane_flow     (lane_flow),
      .lane_list     (lane_list),
      .reappend      (reappend),
      .reappend_flow (reappend_flow),
      .reappend_list (reappend_list),
      .bundle_valid  (bundle_valid),
      .resend_backlog(resend_backlog),
      .bundle        (bundle),
      .sweep_done    (sweep_done),
      .adoptions     (adoptions),
      .resends       (resends),
      .granted       (granted),
      .police        (police),
      .cut           (cut),
      .cut_allowed   (cut_allowed),
      .cut_grant     (cut_grant),
      .held          (held),
      .idle_level    (idle_level),
      .refund_valid  (refund_valid),
      .refund_units  (refund_units),
      .charge_valid  (charge_valid),
      .charge_port   (charge_port),
      .charge_units  (charge_units),
      .flow_start    (flow_start),
      .flow_write    (flow_write),
      .flow_index    (flow_index),
      .flow_wdata    (flow_wdata[27:0]),
      .flow_done     (flow_done),
      .flow_rdata    (flow_rdata)
  );

  afa_esched_cell #(
      .SOURCES(SZ.adapters)
  ) u_cell (
      .clk         (clk),
      .rst_n       (rst_n),
      .running     (cfg.running),
      .adapter_id  (cfg.adapter_id),
      .epoch       (cfg.session[0]),
      .bundle_valid(bundle_valid),
      .bundle      (bundle),
      .reachable   (reachable),
      .cell_room   (cell_room),
      .credit_tx   (credit_tx),
      .cell_sent   (cell_sent),
      .cell_dropped(cell_dropped)
  );

  afa_esched_regs #(
      .SZ(SZ)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .regs        (regs),
      .adoptions   (adoptions),
      .resends     (resends),
      .granted     (granted),
      .cut         (cut),
      .idle_level  (idle_level),
      .cell_sent   (cell_sent),
      .cell_dropped(cell_dropped),
      .idle_budget (idle_budget),
      .resend_wait (resend_wait),
      .class_weight(class_weight),
      .shaper_rate (shaper_rate),
      .flow_start  (flow_start),
      .flow_write  (flow_write),
      .flow_index  (flow_index),
      .flow_wdata  (flow_wdata),
      .flow_done   (flow_done),
      .flow_rdata  (flow_rdata),
      .events      (events)
  );

endmodule
