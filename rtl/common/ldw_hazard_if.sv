// Purge and dispatch: instrument hazard grants, filter opening and the generation watermark
interface ldw_hazard_if;
  import ldw_pkg::*;

  logic    grant_req;
  instr_t  grant_instrument;
  logic    grant;
  logic    release_valid;

  logic    open_valid;
  logic    open_ready;
  filter_t open_filter;

  logic    oldest_valid;
  gen_t    oldest_generation;

  modport purge(
      output grant_req,
      output grant_instrument,
      input grant,
      output release_valid,
      input open_valid,
      input open_filter,
      output open_ready,
      input oldest_valid,
      input oldest_generation
  );
  modport dispatch(
      input grant_req,
      input grant_instrument,
      output grant,
      input release_valid,
      output open_valid,
      output open_filter,
      input open_ready,
      output oldest_valid,
      output oldest_generation
  );
endinterface
