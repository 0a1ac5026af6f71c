// Level-delta producer port
interface ldw_dlt_if;
  import ldw_pkg::*;

  logic   valid;
  logic   ready;
  delta_t delta;

  modport producer(output valid, output delta, input ready);
  modport consumer(input valid, input delta, output ready);
endinterface
