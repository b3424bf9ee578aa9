// Age-out agreement between admission and scheduler

module afa_age_check #(
    parameter int unsigned ADAPTERS = 256
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ADAPTERS-1:0] admission_aged,
    input logic [ADAPTERS-1:0] scheduler_aged
);

  // Both copies of the age timer see the same reachability
  assert property (@(posedge clk) disable iff (!rst_n) admission_aged == scheduler_aged)
  else $error("admission and scheduler disagree on the aged-out destinations");

endmodule

bind afa_top afa_age_check #(
    .ADAPTERS(SZ.adapters)
) u_age_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .admission_aged(u_pkt_in.dest_aged),
    .scheduler_aged(u_isched.dest_aged[SZ.adapters-1:0])
);
