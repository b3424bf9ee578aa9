// Aged-out destinations from afa_isched

interface afa_aged_if;
  logic [255:0] dest;  // unreachable past the age-out time

  modport scheduler(output dest);
  modport admission(input dest);
endinterface
