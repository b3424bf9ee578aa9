// Issue choice between the slot table and the dequeue lane of afa_isched

interface afa_issue_if #(
    parameter int unsigned VOQ_IW = 11,
    parameter int unsigned EOPS_W = 16
);
  import afa_pkg::*;
  import afa_isched_pkg::*;

  // What the slots can do
  logic   [    SLOTS-1:0]              send_ok;
  logic   [    SLOTS-1:0][CLASS_W-1:0] send_class;
  logic   [    SLOTS-1:0]              dest_ok_now;  // this cycle's dest_ok at the slot's dest
  logic                                kill_found;
  logic   [  SLOT_IW-1:0]              kill_index;
  logic                                free_found;
  logic   [  SLOT_IW-1:0]              free_index;
  logic                                flush_conflict;  // a slot holds the VOQ of the held flush

  // Operation of this cycle and its slot
  issue_e                              op;
  logic   [  SLOT_IW-1:0]              index;
  logic   [   VOQ_IW-1:0]              voq;
  logic   [ADAPTER_W-1:0]              dest;
  logic   [  COUNT_W-1:0]              dequeued;
  logic   [   EOPS_W-1:0]              deq_eops;
  logic   [  COUNT_W-1:0]              next_dequeued;  // Q after the slot's next cell
  logic   [   EOPS_W-1:0]              next_deq_eops;

  // Flush held or on its way through the ingress buffer
  logic                                flush_waiting;
  logic   [   VOQ_IW-1:0]              flush_voq;

  modport slots(
      output send_ok,
      output send_class,
      output dest_ok_now,
      output kill_found,
      output kill_index,
      output free_found,
      output free_index,
      output flush_conflict,
      output voq,
      output dest,
      output dequeued,
      output deq_eops,
      output next_dequeued,
      output next_deq_eops,
      input op,
      input index,
      input flush_waiting,
      input flush_voq
  );
  modport issue(
      input send_ok,
      input send_class,
      input dest_ok_now,
      input kill_found,
      input kill_index,
      input free_found,
      input free_index,
      input flush_conflict,
      input voq,
      input dest,
      input dequeued,
      input deq_eops,
      input next_dequeued,
      input next_deq_eops,
      output op,
      output index,
      output flush_waiting,
      output flush_voq
  );
endinterface
