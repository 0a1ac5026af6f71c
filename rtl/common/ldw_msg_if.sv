// Parsed message from ingress to dispatch
interface ldw_msg_if;
  import ldw_pkg::*;

  logic        valid;
  logic        ready;
  parsed_msg_t msg;

  modport source(output valid, output msg, input ready);
  modport sink(input valid, input msg, output ready);
  modport monitor(input valid, input ready);
endinterface
