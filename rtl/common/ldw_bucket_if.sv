// Bucket server operation port for update and purge
interface ldw_bucket_if;
  import ldw_pkg::*;

  logic        req_valid;
  logic        req_ready;
  bucket_req_t req;

  logic        rsp_valid;
  logic        rsp_ready;
  bucket_rsp_t rsp;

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
