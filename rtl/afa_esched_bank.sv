// Flow state bank with two read and two write ports

module afa_esched_bank
  import afa_pkg::*;
  import afa_esched_pkg::*;
#(
    parameter  int unsigned ROWS  = 16,
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        status_read,
    input  logic            [ROW_W-1:0] status_raddr,
    output afa_flow_state_t             status_rdata,
    input  logic                        pick_read,
    input  logic            [ROW_W-1:0] pick_raddr,
    output afa_flow_state_t             pick_rdata,
    input  logic                        status_write,
    input  logic            [ROW_W-1:0] status_waddr,
    input  afa_flow_state_t             status_wdata,
    input  logic                        grant_write,
    input  logic            [ROW_W-1:0] grant_waddr,
    input  afa_flow_state_t             grant_wdata
);

  localparam int unsigned READERS = 2;
  localparam int unsigned STATUS_PORT = 0;
  localparam int unsigned PICK_PORT = 1;

  // A flag per row names the writer that holds the newest word. A status written beside a grant
  // of the same row already carries the grant, so the status copy wins.
  logic [ROWS-1:0] newest_grant;

  logic [READERS-1:0] read;
  logic [READERS-1:0][ROW_W-1:0] raddr;
  logic [READERS-1:0][ROW_W-1:0] raddr_held;
  logic [READERS-1:0] from_grant;
  logic [READERS-1:0] status_hit;
  logic [READERS-1:0] grant_hit;
  afa_flow_state_t [READERS-1:0] status_copy;
  afa_flow_state_t [READERS-1:0] grant_copy;
  afa_flow_state_t [READERS-1:0] rdata;
  afa_flow_state_t status_written;
  afa_flow_state_t grant_written;

  assign read[STATUS_PORT]  = status_read;
  assign raddr[STATUS_PORT] = status_raddr;
  assign read[PICK_PORT]    = pick_read;
  assign raddr[PICK_PORT]   = pick_raddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_grant <= '0;
    end else begin
      if (grant_write) newest_grant[grant_waddr] <= 1'b1;
      if (status_write) newest_grant[status_waddr] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    status_written <= status_wdata;
    grant_written  <= grant_wdata;
  end

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    logic [ROW_W-1:0] row;

    // One copy per writer for each reader
    afa_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(afa_flow_state_t)),
        .COLLISION("DISCARD")
    ) u_status_copy (
        .clk  (clk),
        .read (read[r]),
        .raddr(raddr[r]),
        .rdata(status_copy[r]),
        .write(status_write),
        .waddr(status_waddr),
        .wdata(status_wdata)
    );

    afa_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(afa_flow_state_t)),
        .COLLISION("DISCARD")
    ) u_grant_copy (
        .clk  (clk),
        .read (read[r]),
        .raddr(raddr[r]),
        .rdata(grant_copy[r]),
        .write(grant_write),
        .waddr(grant_waddr),
        .wdata(grant_wdata)
    );

    always_ff @(posedge clk) begin
      if (read[r]) raddr_held[r] <= raddr[r];
    end

    // Compare the rows in the read cycle, so the word select comes straight from flops
    assign row = read[r] ? raddr[r] : raddr_held[r];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        status_hit[r] <= 1'b0;
        grant_hit[r]  <= 1'b0;
        from_grant[r] <= 1'b0;
      end else begin
        status_hit[r] <= status_write && status_waddr == row;
        grant_hit[r]  <= grant_write && grant_waddr == row;
        if (read[r]) from_grant[r] <= newest_grant[raddr[r]];
      end
    end

    always_comb begin
      if (status_hit[r]) rdata[r] = status_written;
      else if (grant_hit[r]) rdata[r] = grant_written;
      else if (from_grant[r]) rdata[r] = grant_copy[r];
      else rdata[r] = status_copy[r];
    end
  end

  assign status_rdata = rdata[STATUS_PORT];
  assign pick_rdata   = rdata[PICK_PORT];

endmodule
