// Band re-anchor command from cfg to dispatch and its result from update
interface ldw_reanchor_if;
  import ldw_pkg::*;

  logic             cmd_valid;
  logic             cmd_ready;
  logic             sequenced;
  instr_t           cmd_instrument;
  reanchor_cmd_t    cmd;

  logic             result_valid;
  reanchor_result_e result;

  modport cfg(
      output cmd_valid,
      output cmd_instrument,
      output cmd,
      input cmd_ready,
      input sequenced,
      input result_valid,
      input result
  );
  modport dispatch(
      input cmd_valid,
      input cmd_instrument,
      input cmd,
      output cmd_ready,
      output sequenced
  );
  modport update(output result_valid, output result);
endinterface
