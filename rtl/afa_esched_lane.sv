// Status lane of one flow bank

module afa_esched_lane
  import afa_pkg::*;
  import afa_esched_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic              [  STAMP_W-1:0] stamp,
    input  logic                              lane_valid,
    input  afa_status_entry_t                 entry,
    input  logic              [SESSION_W-1:0] session,
    input  logic                              reachable,
    input  logic              [  STAMP_W-1:0] wait_steps,
    input  logic              [  STAMP_W-1:0] pending_steps,
    input  logic                              synced,
    input  logic                              listed,
    input  afa_flow_state_t                   current,
    input  logic              [   PORT_W-1:0] port,
    output logic                              adopt,
    output logic                              raise,
    output logic                              resend,
    output logic                              sample_seen,
    output logic              [   TRIP_W-1:0] sample_steps,
    output afa_flow_state_t                   applied,
    output logic                              push,
    output logic                              charge_valid,
    output logic              [   PORT_W-1:0] charge_port,
    output logic              [ CHARGE_W-1:0] charge_units
);

  logic [COUNT_W-1:0] enqueued;
  logic [COUNT_W-1:0] credit;
  logic unsynced;
  logic [STAMP_W-1:0] age;
  logic probe_shown;
  logic probe_missing;
  logic backlog;

  // Charge stage
  logic spend_valid;
  logic [PORT_W-1:0] spend_port;
  logic [COUNT_W-1:0] spend_step;
  logic [COUNT_W-1:0] spend_idle;
  logic step_newer;
  logic idle_newer;
  logic [COUNT_W-1:0] overlap;

  assign enqueued = entry.enqueued;
  assign credit = entry.credit;

  // Adopt when C is ahead of G. A C behind G is a credit in flight or a lost one, which the
  // resend rule handles, so it never rolls G back.
  assign unsynced = !synced || current.session != session || count_newer(credit, current.granted);

  // The probe is lost once a status that left the source a round trip after it still lacks it
  assign age = stamp - current.probe_time;
  assign probe_shown = current.armed && !count_newer(current.probe, credit);
  assign probe_missing = current.armed && count_newer(current.probe, credit);

  assign adopt = lane_valid && unsynced;
  assign raise = !unsynced && count_newer(enqueued, current.requested);
  assign resend = lane_valid && !unsynced && probe_missing && age > wait_steps &&
      age > pending_steps && reachable;

  // Time from the probe's credit to the first status that shows it
  assign sample_seen = lane_valid && !unsynced && probe_shown;
  assign sample_steps = (age > STAMP_W'({TRIP_W{1'b1}})) ? '1 : TRIP_W'(age);

  always_comb begin
    applied = current;
    if (unsynced) begin
      applied.requested = enqueued;
      applied.granted = credit;
      applied.session = session;
      applied.armed = 1'b0;
      applied.probe = credit;
    end else begin
      if (count_newer(enqueued, current.requested)) applied.requested = enqueued;

      // A resend becomes the probe. A probe that was shown hands over to the newest grant,
      // which has its own send time, while credit is still missing.
      if (resend) begin
        applied.probe = current.granted;
        applied.probe_time = stamp;
      end else if (probe_shown) begin
        applied.armed = count_newer(current.granted, credit);
        applied.probe = current.granted;
        applied.probe_time = current.grant_time;
      end
    end
  end

  // Work out the backlog from the inputs, not from the applied state, to keep the path short
  always_comb begin
    if (unsynced) backlog = count_newer(enqueued, credit);
    else if (count_newer(enqueued, current.requested))
      backlog = count_newer(enqueued, current.granted);
    else backlog = count_newer(current.requested, current.granted);
  end

  assign push = lane_valid && reachable && !listed && backlog;

  // Take the request growth and the idle credit, the charge is their overlap. An adoption of
  // any kind charges nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) spend_valid <= 1'b0;
    else spend_valid <= lane_valid && !unsynced;
  end

  always_ff @(posedge clk) begin
    spend_port <= port;
    spend_step <= enqueued - current.requested;
    spend_idle <= current.granted - current.requested;
  end

  assign step_newer = spend_step != '0 && !spend_step[COUNT_W-1];
  assign idle_newer = spend_idle != '0 && !spend_idle[COUNT_W-1];
  assign overlap = (spend_step < spend_idle) ? spend_step : spend_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) charge_valid <= 1'b0;
    else charge_valid <= spend_valid && step_newer && idle_newer;
  end

  always_ff @(posedge clk) begin
    charge_port  <= spend_port;
    charge_units <= (overlap > COUNT_W'({CHARGE_W{1'b1}})) ? '1 : overlap[CHARGE_W-1:0];
  end

endmodule
