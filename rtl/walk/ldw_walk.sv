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
  ldw_walk_share #(
      .WIDTH($bits(level_req_t))
  ) u_lvl_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({lvl_ctx1.req_valid, lvl_ctx0.req_valid}),
      .in_ready ({lvl_ctx1.req_ready, lvl_ctx0.req_ready}),
      .in_data  ({lvl_ctx1.req, lvl_ctx0.req}),
      .out_valid(lvl.req_valid),
      .out_ready(lvl.req_ready),
      .out_data (lvl.req)
  );

  // Level responses go back by tag
  assign lvl_ctx0.rsp = lvl.rsp;
  assign lvl_ctx1.rsp = lvl.rsp;
  assign lvl_ctx0.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(0);
  assign lvl_ctx1.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(1);
  assign lvl.rsp_ready = (lvl.rsp.tag == tag_t'(1)) ? lvl_ctx1.rsp_ready : lvl_ctx0.rsp_ready;

  // Order-ID deletes
  ldw_walk_share #(
      .WIDTH($bits(oid_delete_row_t))
  ) u_del_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({del_ctx1.valid, del_ctx0.valid}),
      .in_ready ({del_ctx1.ready, del_ctx0.ready}),
      .in_data  ({del_ctx1.row, del_ctx0.row}),
      .out_valid(del.valid),
      .out_ready(del.ready),
      .out_data (del.row)
  );

  // Records
  ldw_walk_share #(
      .WIDTH($bits(rec_beat_t))
  ) u_rec_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({rec_ctx1.valid, rec_ctx0.valid}),
      .in_ready ({rec_ctx1.ready, rec_ctx0.ready}),
      .in_data  ({rec_ctx1.beat, rec_ctx0.beat}),
      .out_valid(rec.valid),
      .out_ready(rec.ready),
      .out_data (rec.beat)
  );

  // Deltas
  ldw_walk_share #(
      .WIDTH($bits(delta_t))
  ) u_dlt_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({dlt_ctx1.valid, dlt_ctx0.valid}),
      .in_ready ({dlt_ctx1.ready, dlt_ctx0.ready}),
      .in_data  ({dlt_ctx1.delta, dlt_ctx0.delta}),
      .out_valid(dlt.valid),
      .out_ready(dlt.ready),
      .out_data (dlt.delta)
  );

endmodule
