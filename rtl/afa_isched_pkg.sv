// Ingress scheduler types

package afa_isched_pkg;
  import afa_pkg::*;

  localparam int unsigned AHEAD_W = $clog2(HEAD_LOOKAHEAD);
  localparam int unsigned TAG_W = PKT_COUNT_W - AHEAD_W;

  // Packets in progress
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_IW = $clog2(SLOTS);

  // Cells a VOQ sends before it hands its stream to a standby slot, at the next packet boundary
  localparam int unsigned TURN_CELLS = 16;

  // Dequeue operation chosen each cycle
  typedef enum logic [2:0] {
    ISSUE_NONE,
    ISSUE_FLUSH,
    ISSUE_FLUSH_DONE,
    ISSUE_KILL,
    ISSUE_FREE,
    ISSUE_UNICAST,
    ISSUE_MCAST
  } issue_e;

  // Announced length of one packet, tagged with the upper bits of its packet number
  typedef struct packed {
    logic                   valid;
    logic [TAG_W-1:0]       tag;
    logic [PKT_UNITS_W-1:0] pkt_units;
  } afa_isched_ahead_t;

  // Announced lengths of a VOQ, by packet number modulo the lookahead
  typedef afa_isched_ahead_t [HEAD_LOOKAHEAD-1:0] afa_isched_ring_t;

  function automatic logic ring_hit(input afa_isched_ring_t ring,
                                    input logic [PKT_COUNT_W-1:0] number);
    return ring[number[AHEAD_W-1:0]].valid
        && ring[number[AHEAD_W-1:0]].tag == number[PKT_COUNT_W-1:AHEAD_W];
  endfunction

  function automatic logic [PKT_UNITS_W-1:0] ring_units(input afa_isched_ring_t ring,
                                                        input logic [AHEAD_W-1:0] index);
    return ring[index].pkt_units;
  endfunction

  function automatic afa_isched_ring_t ring_put(input afa_isched_ring_t ring,
                                                input logic [PKT_COUNT_W-1:0] number,
                                                input logic [PKT_UNITS_W-1:0] pkt_units);
    afa_isched_ring_t result;
    result = ring;
    result[number[AHEAD_W-1:0]] = '{
        valid: 1'b1,
        tag: number[PKT_COUNT_W-1:AHEAD_W],
        pkt_units: pkt_units
    };
    return result;
  endfunction

  // Take for each entry the arrived length of the packet due there, or else the announced one. The
  // packet due at entry i is the one numbered from first up to first + HEAD_LOOKAHEAD - 1.
  function automatic afa_isched_ring_t ring_merge(input afa_isched_ring_t arrived,
                                                  input afa_isched_ring_t announced,
                                                  input logic [PKT_COUNT_W-1:0] first);
    afa_isched_ring_t result;
    logic [TAG_W-1:0] tag;
    for (int i = 0; i < HEAD_LOOKAHEAD; i++) begin
      tag = first[PKT_COUNT_W-1:AHEAD_W] + TAG_W'(AHEAD_W'(i) < first[AHEAD_W-1:0]);
      result[i] = (arrived[i].valid && arrived[i].tag == tag) ? arrived[i] : announced[i];
    end
    return result;
  endfunction

endpackage
