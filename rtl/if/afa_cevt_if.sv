// Credit count events from afa_isched to afa_req

interface afa_cevt_if;
  import afa_pkg::*;

  logic               valid;
  logic [  VOQ_W-1:0] voq;
  logic [COUNT_W-1:0] credit;  // new cumulative C
  logic [COUNT_W-1:0] forfeited;  // cumulative units forfeited, F
  logic               flushed;  // the VOQ was flushed, Q set to E

  modport source(output valid, output voq, output credit, output forfeited, output flushed);
  modport sink(input valid, input voq, input credit, input forfeited, input flushed);
endinterface
