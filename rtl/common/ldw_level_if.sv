// Level server operation port
interface ldw_level_if;
  import ldw_pkg::*;

  logic       req_valid;
  logic       req_ready;
  level_req_t req;

  logic       rsp_valid;
  logic       rsp_ready;
  level_rsp_t rsp;

  modport client(
      output req_valid,
      output req,
      input req_ready,
      input rsp_valid,
      input rsp,
      output rsp_ready
  );
  modport server(
      input req_valid,
      input req,
      output req_ready,
      output rsp_valid,
      output rsp,
      input rsp_ready
  );
endinterface
