// Issued message token from dispatch to update, and tag release back
interface ldw_token_if;
  import ldw_pkg::*;

  logic   valid;
  logic   ready;
  token_t token;

  logic   release_valid;
  tag_t   release_tag;

  modport source(output valid, output token, input ready, input release_valid, input release_tag);
  modport sink(input valid, input token, output ready, output release_valid, output release_tag);
endinterface
