// Bucket port of one walk context: read data one cycle after the grant, never held back
interface ldw_bucket_walk_if;
  import ldw_pkg::*;

  logic             req_valid;
  logic             req_ready;
  bucket_walk_req_t req;

  logic             rsp_valid;
  bucket_walk_rsp_t rsp;

  modport client(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport server(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
endinterface
