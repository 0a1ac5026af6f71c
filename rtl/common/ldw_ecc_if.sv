// ECC event from a storage unit to the error log
interface ldw_ecc_if;
  import ldw_pkg::*;

  logic       valid;
  ecc_event_t ecc;

  modport source(output valid, output ecc);
  modport sink(input valid, input ecc);
endinterface
