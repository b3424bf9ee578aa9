// Reorder slice proof harness

module afa_reorder_slice_formal
  import afa_pkg::*;
  import afa_reorder_pkg::*;
#(
    // Two contexts in the slice, two store rows of two ways and four stash entries, so that the
    // clearing sweeps end three cycles after reset and the first delivery falls within the depth
    parameter afa_size_t SZ = '{
        links: 8,
        adapters: 16,
        ports: 4,
        classes: 8,
        voqs: 128,
        ibufs: 512,
        ebufs: 512,
        contexts: 4,
        flows: 128,
        sysports: 512,
        reorder_sets: 16,
        reorder_ways: 2,
        stash_entries: 4,
        mc_groups: 64,
        rx_fifo_words: 256
    }
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            15:0] gap_timeout,
    input logic [            19:0] open_timeout,
    input logic [            15:0] skew_hold,
    input logic [GENERATION_W-1:0] generation,
    input logic                    arrival_valid,
    input logic                    arrival_second,
    input logic [             2:0] arrival_offset,
    input logic                    arrival_sop,
    input logic                    arrival_eop,
    input logic                    release_pop
);

  logic started = 1'b0;
  logic [TIME_W-1:0] now;
  logic [EBUF_W-1:0] arrival_buffer;
  afa_rx_meta_t arrival_meta;
  logic arrival_take;
  logic release_valid;
  afa_release_t release_head;
  logic [255:0][GENERATION_W-1:0] peer_generation;
  logic [SEQ_W-1:0] seq_base;
  logic [SEQ_W-1:0] arrival_seq;

  always_ff @(posedge clk) started <= 1'b1;

  // Count time from reset as the engine top does
  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Number the buffers in arrival order, so no buffer is held twice
  always_ff @(posedge clk) begin
    if (!rst_n) arrival_buffer <= '0;
    else if (arrival_take) arrival_buffer <= arrival_buffer + 1'b1;
  end

  // Draw sequence numbers from eight after a base, any base, so the wrap is reached as well
  always_ff @(posedge clk) seq_base <= seq_base;

  assign arrival_seq = seq_base + SEQ_W'(arrival_offset);

  // Offer unicast cells of contexts 1 and 2 (source 0, classes 1 and 2), both in slice 1
  always_comb begin
    arrival_meta = '0;
    arrival_meta.tclass = arrival_second ? CLASS_W'(2) : CLASS_W'(1);
    arrival_meta.seq = arrival_seq;
    arrival_meta.sop = arrival_sop;
    arrival_meta.eop = arrival_eop;
    arrival_meta.length = LEN_W'(CELL_BYTES);
    peer_generation = '0;
    peer_generation[0] = generation;
  end

  // Start in reset, keep the configuration while running, and hold an offer until it is taken
  always_ff @(posedge clk) begin
    if (!started) assume (!rst_n);
    if (started) assume (rst_n);
    if (started && rst_n && $past(rst_n)) begin
      assume (gap_timeout == $past(gap_timeout));
      assume (open_timeout == $past(open_timeout));
      assume (skew_hold == $past(skew_hold));
      if ($past(arrival_valid && !arrival_take)) begin
        assume (arrival_valid);
        assume (arrival_second == $past(arrival_second));
        assume (arrival_offset == $past(arrival_offset));
        assume (arrival_sop == $past(arrival_sop));
        assume (arrival_eop == $past(arrival_eop));
      end
    end
  end

  always_comb begin
    if (release_pop) assume (release_valid);
  end

`ifdef PROGRESS
  // Keep both limits at a cycle or less, the peer generation fixed and every release popped, so
  // that a held cell can reach its limit within the depth
  always_comb begin
    assume (gap_timeout <= 16'd1);
    assume (skew_hold <= 16'd1);
    assume (release_pop == release_valid);
  end

  always_ff @(posedge clk) begin
    if (started) assume (generation == $past(generation));
  end
`endif

`ifdef EXPIRY
  // Keep every timer limit at a cycle or less, so that several expiries fall within the depth
  always_comb begin
    assume (gap_timeout <= 16'd1);
    assume (open_timeout <= 20'd1);
    assume (skew_hold <= 16'd1);
  end
`endif

`ifdef REACH
  // Search the covers with one context, a cell offered in every cycle, every release popped at once
  // and, for the order covers, every timeout at its largest value. A trace found so is also a trace
  // of the proof, and the search is faster.
  always_comb begin
    assume (!arrival_second);
    assume (arrival_valid);
    assume (release_pop == release_valid);
`ifndef PROGRESS
    assume (gap_timeout == '1 && open_timeout == '1 && skew_hold == '1);
`endif
  end
`endif

  // Follow the deliveries and the cells released from the store
  logic delivery;
  logic held_delivered;

  assign delivery = release_valid && release_pop && (release_head.op == REL_DELIVER);
  assign held_delivered = u_slice.s2_unicast
      && ((u_slice.push_valid & u_slice.remove & u_slice.decision.lane_deliver) != '0);

  c_held_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) held_delivered);

`ifdef PROGRESS
  c_resync :
  cover property (@(posedge clk) disable iff (!rst_n) u_slice.count_resync_pulse);

  c_gap_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_slice.s2_unicast && u_slice.count_gap_timeout);
`else
  // A cell that continues a packet can only be delivered after the start of its packet, so this
  // also shows a second delivery of one context
  c_packet_continued :
  cover property (@(posedge clk) disable iff (!rst_n) delivery && !release_head.meta.sop);
`endif

  afa_reorder_slice #(
      .SZ   (SZ),
      .SLICE(1)
  ) u_slice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .now                     (now),
      .gap_timeout             (gap_timeout),
      .open_timeout            (open_timeout),
      .skew_hold               (skew_hold),
      .gap_timeout_next        (gap_timeout),
      .open_timeout_next       (open_timeout),
      .skew_hold_next          (skew_hold),
      .peer_generation         (peer_generation),
      .ready                   (),
      .arrival_valid           (arrival_valid),
      .arrival_buffer          (arrival_buffer),
      .arrival_meta            (arrival_meta),
      .arrival_take            (arrival_take),
      .release_valid           (release_valid),
      .release_head            (release_head),
      .release_pop             (release_pop),
      .hold                    (),
      .stash_used              (),
      .count_duplicate_pulse   (),
      .count_gap_timeout_pulse (),
      .count_open_timeout_pulse(),
      .count_resync_pulse      (),
      .mc_table_drop_pulse     ()
  );

endmodule
