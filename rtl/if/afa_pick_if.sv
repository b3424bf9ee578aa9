// Link reservation between afa_isched and afa_spray

interface afa_pick_if;
  import afa_pkg::*;

  // Eligibility, registered in afa_spray
  logic [        255:0]             dest_ok;  // a free eligible link reaches the destination
  logic [MAX_LINKS-1:0]             link_ok;  // up, active and with a free slot
  logic [         63:0][LINK_W-1:0] mc_bucket_link;  // multicast flow-hash table

  // Pick, answered in the same cycle with the reserved link
  logic                             valid;
  logic                             mcast;
  logic [ADAPTER_W-1:0]             dest;
  logic [   LINK_W-1:0]             mc_link;
  logic [   LINK_W-1:0]             link;

  modport scheduler(
      input dest_ok,
      input link_ok,
      input mc_bucket_link,
      input link,
      output valid,
      output mcast,
      output dest,
      output mc_link
  );
  modport spray(
      output dest_ok,
      output link_ok,
      output mc_bucket_link,
      output link,
      input valid,
      input mcast,
      input dest,
      input mc_link
  );
endinterface
