// Sweep hand-off from update to walk and its return
interface ldw_walk_if;
  import ldw_pkg::*;

  logic      cmd_valid;
  logic      cmd_ready;
  walk_cmd_t cmd;

  logic      rsp_valid;
  logic      rsp_ready;
  walk_rsp_t rsp;

  modport update(
      output cmd_valid,
      output cmd,
      input cmd_ready,
      input rsp_valid,
      input rsp,
      output rsp_ready
  );
  modport walk(
      input cmd_valid,
      input cmd,
      output cmd_ready,
      output rsp_valid,
      output rsp,
      input rsp_ready
  );
endinterface
