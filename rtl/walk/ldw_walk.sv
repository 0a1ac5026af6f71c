// Sweep engine: two walk contexts, each with its own bucket port and command
// port, sharing the level, order-ID delete, record and delta ports round robin.
// The level port tags requests with the context number and its responses are
// steered back by that tag.
module ldw_walk
  import ldw_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          ldw_walk_if.walk          cmd0,
          ldw_walk_if.walk          cmd1,
          ldw_bucket_walk_if.client bkt0,
          ldw_bucket_walk_if.client bkt1,
          ldw_level_if.client       lvl,
          ldw_oid_del_if.client     del,
          ldw_rec_if.producer       rec,
          ldw_dlt_if.producer       dlt,
    input filter_t                  filters[FILTER_COUNT]
);

  ldw_level_if lvl_ctx0 ();
  ldw_level_if lvl_ctx1 ();
  ldw_oid_del_if del_ctx0 ();
  ldw_oid_del_if del_ctx1 ();
  ldw_rec_if rec_ctx0 ();
  ldw_rec_if rec_ctx1 ();
  ldw_dlt_if dlt_ctx0 ();
  ldw_dlt_if dlt_ctx1 ();

  logic       lvl_grant_valid;
  logic       lvl_grant;
  logic [1:0] lvl_onehot;
  logic       del_grant_valid;
  logic       del_grant;
  logic [1:0] del_onehot;
  logic       rec_grant_valid;
  logic       rec_grant;
  logic [1:0] rec_onehot;
  logic       dlt_grant_valid;
  logic       dlt_grant;
  logic [1:0] dlt_onehot;

  ldw_walk_context #(
      .CONTEXT(0)
  ) u_context0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd0),
      .bkt    (bkt0),
      .lvl    (lvl_ctx0.client),
      .del    (del_ctx0.client),
      .rec    (rec_ctx0.producer),
      .dlt    (dlt_ctx0.producer),
      .filters(filters)
  );

  ldw_walk_context #(
      .CONTEXT(1)
  ) u_context1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd    (cmd1),
      .bkt    (bkt1),
      .lvl    (lvl_ctx1.client),
      .del    (del_ctx1.client),
      .rec    (rec_ctx1.producer),
      .dlt    (dlt_ctx1.producer),
      .filters(filters)
  );

  // Level requests
  ldw_rr_arbiter #(
      .COUNT(2)
  ) u_lvl_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     ({lvl_ctx1.req_valid, lvl_ctx0.req_valid}),
      .accept      (lvl.req_ready && lvl_grant_valid),
      .grant_valid (lvl_grant_valid),
      .grant_index (lvl_grant),
      .grant_onehot(lvl_onehot)
  );

  assign lvl.req_valid = lvl_grant_valid;
  assign lvl.req = lvl_grant ? lvl_ctx1.req : lvl_ctx0.req;
  assign lvl_ctx0.req_ready = lvl.req_ready && lvl_onehot[0];
  assign lvl_ctx1.req_ready = lvl.req_ready && lvl_onehot[1];

  // Level responses go back by tag
  assign lvl_ctx0.rsp = lvl.rsp;
  assign lvl_ctx1.rsp = lvl.rsp;
  assign lvl_ctx0.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(0);
  assign lvl_ctx1.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(1);
  assign lvl.rsp_ready = (lvl.rsp.tag == tag_t'(1)) ? lvl_ctx1.rsp_ready : lvl_ctx0.rsp_ready;

  // Order-ID deletes
  ldw_rr_arbiter #(
      .COUNT(2)
  ) u_del_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     ({del_ctx1.valid, del_ctx0.valid}),
      .accept      (del.ready && del_grant_valid),
      .grant_valid (del_grant_valid),
      .grant_index (del_grant),
      .grant_onehot(del_onehot)
  );

  assign del.valid = del_grant_valid;
  assign del.row = del_grant ? del_ctx1.row : del_ctx0.row;
  assign del_ctx0.ready = del.ready && del_onehot[0];
  assign del_ctx1.ready = del.ready && del_onehot[1];

  // Records
  ldw_rr_arbiter #(
      .COUNT(2)
  ) u_rec_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     ({rec_ctx1.valid, rec_ctx0.valid}),
      .accept      (rec.ready && rec_grant_valid),
      .grant_valid (rec_grant_valid),
      .grant_index (rec_grant),
      .grant_onehot(rec_onehot)
  );

  assign rec.valid = rec_grant_valid;
  assign rec.beat = rec_grant ? rec_ctx1.beat : rec_ctx0.beat;
  assign rec_ctx0.ready = rec.ready && rec_onehot[0];
  assign rec_ctx1.ready = rec.ready && rec_onehot[1];

  // Deltas
  ldw_rr_arbiter #(
      .COUNT(2)
  ) u_dlt_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     ({dlt_ctx1.valid, dlt_ctx0.valid}),
      .accept      (dlt.ready && dlt_grant_valid),
      .grant_valid (dlt_grant_valid),
      .grant_index (dlt_grant),
      .grant_onehot(dlt_onehot)
  );

  assign dlt.valid = dlt_grant_valid;
  assign dlt.delta = dlt_grant ? dlt_ctx1.delta : dlt_ctx0.delta;
  assign dlt_ctx0.ready = dlt.ready && dlt_onehot[0];
  assign dlt_ctx1.ready = dlt.ready && dlt_onehot[1];

endmodule
