// Sweep engine: two walk contexts, each with its own bucket port and command
// port, sharing the level, order-ID delete, record and delta ports through
// the skids and arbiters of ldw_walk_shares. The level port tags requests
// with the context number, and both contexts see every level answer and take
// the ones with their own tag.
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
  logic [WALK_COUNT-1:0] shares_idle;

  ldw_walk_context #(
      .CONTEXT(0)
  ) u_context0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd        (cmd0),
      .bkt        (bkt0),
      .lvl        (lvl_ctx0.client),
      .del        (del_ctx0.client),
      .rec        (rec_ctx0.producer),
      .dlt        (dlt_ctx0.producer),
      .shares_idle(shares_idle[0]),
      .filters    (filters)
  );

  ldw_walk_context #(
      .CONTEXT(1)
  ) u_context1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd        (cmd1),
      .bkt        (bkt1),
      .lvl        (lvl_ctx1.client),
      .del        (del_ctx1.client),
      .rec        (rec_ctx1.producer),
      .dlt        (dlt_ctx1.producer),
      .shares_idle(shares_idle[1]),
      .filters    (filters)
  );

  ldw_walk_shares u_shares (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_lvl_valid({lvl_ctx1.req_valid, lvl_ctx0.req_valid}),
      .ctx_lvl_ready({lvl_ctx1.req_ready, lvl_ctx0.req_ready}),
      .ctx_lvl_req  ({lvl_ctx1.req, lvl_ctx0.req}),
      .ctx_del_valid({del_ctx1.valid, del_ctx0.valid}),
      .ctx_del_ready({del_ctx1.ready, del_ctx0.ready}),
      .ctx_del_row  ({del_ctx1.row, del_ctx0.row}),
      .ctx_rec_valid({rec_ctx1.valid, rec_ctx0.valid}),
      .ctx_rec_ready({rec_ctx1.ready, rec_ctx0.ready}),
      .ctx_rec_beat ({rec_ctx1.beat, rec_ctx0.beat}),
      .ctx_dlt_valid({dlt_ctx1.valid, dlt_ctx0.valid}),
      .ctx_dlt_ready({dlt_ctx1.ready, dlt_ctx0.ready}),
      .ctx_dlt_delta({dlt_ctx1.delta, dlt_ctx0.delta}),
      .ctx_idle     (shares_idle),
      .lvl_valid    (lvl.req_valid),
      .lvl_ready    (lvl.req_ready),
      .lvl_req      (lvl.req),
      .del_valid    (del.valid),
      .del_ready    (del.ready),
      .del_row      (del.row),
      .rec_valid    (rec.valid),
      .rec_ready    (rec.ready),
      .rec_beat     (rec.beat),
      .dlt_valid    (dlt.valid),
      .dlt_ready    (dlt.ready),
      .dlt_delta    (dlt.delta)
  );

  // Level answers go to both contexts as they come. Every context holds its
  // answer ready high, which the walk checker asserts, so the server's ready
  // is tied high rather than picked by tag.
  assign lvl_ctx0.rsp_valid = lvl.rsp_valid;
  assign lvl_ctx1.rsp_valid = lvl.rsp_valid;
  assign lvl_ctx0.rsp = lvl.rsp;
  assign lvl_ctx1.rsp = lvl.rsp;
  assign lvl.rsp_ready = 1'b1;

endmodule
