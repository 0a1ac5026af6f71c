// Sweep engine: two walk contexts, each with its own bucket port and command
// port, sharing the level, order-ID delete, record and delta ports. A context
// sweeps one crossing aggressor across the opposite side and answers with the
// remaining quantity once every record, delta, write and delete of the sweep
// has been taken. The level port tags requests with the context number and
// its responses are steered back by that tag.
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

  localparam int LEVEL_REQ_W = $bits(level_req_t);
  localparam int DEL_ROW_W = $bits(oid_delete_row_t);
  localparam int REC_BEAT_W = $bits(rec_beat_t);
  localparam int DELTA_BITS = $bits(delta_t);

  ldw_level_if lvl_ctx0 ();
  ldw_level_if lvl_ctx1 ();
  ldw_oid_del_if del_ctx0 ();
  ldw_oid_del_if del_ctx1 ();
  ldw_rec_if rec_ctx0 ();
  ldw_rec_if rec_ctx1 ();
  ldw_dlt_if dlt_ctx0 ();
  ldw_dlt_if dlt_ctx1 ();

  logic [LEVEL_REQ_W-1:0] lvl_data  [2];
  logic [  DEL_ROW_W-1:0] del_data  [2];
  logic [ REC_BEAT_W-1:0] rec_data  [2];
  logic [ DELTA_BITS-1:0] dlt_data  [2];
  logic [LEVEL_REQ_W-1:0] lvl_out;
  logic [  DEL_ROW_W-1:0] del_out;
  logic [ REC_BEAT_W-1:0] rec_out;
  logic [ DELTA_BITS-1:0] dlt_out;
  logic [            1:0] lvl_ready;
  logic [            1:0] del_ready;
  logic [            1:0] rec_ready;
  logic [            1:0] dlt_ready;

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
  assign lvl_data[0] = lvl_ctx0.req;
  assign lvl_data[1] = lvl_ctx1.req;
  assign lvl_ctx0.req_ready = lvl_ready[0];
  assign lvl_ctx1.req_ready = lvl_ready[1];
  assign lvl.req = level_req_t'(lvl_out);

  ldw_walk_arbiter #(
      .WIDTH(LEVEL_REQ_W)
  ) u_lvl_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({lvl_ctx1.req_valid, lvl_ctx0.req_valid}),
      .in_ready (lvl_ready),
      .in_data  (lvl_data),
      .out_valid(lvl.req_valid),
      .out_ready(lvl.req_ready),
      .out_data (lvl_out)
  );

  // Level responses go back by tag
  assign lvl_ctx0.rsp = lvl.rsp;
  assign lvl_ctx1.rsp = lvl.rsp;
  assign lvl_ctx0.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(0);
  assign lvl_ctx1.rsp_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(1);
  assign lvl.rsp_ready = (lvl.rsp.tag == tag_t'(1)) ? lvl_ctx1.rsp_ready : lvl_ctx0.rsp_ready;

  // Order-ID deletes
  assign del_data[0] = del_ctx0.row;
  assign del_data[1] = del_ctx1.row;
  assign del_ctx0.ready = del_ready[0];
  assign del_ctx1.ready = del_ready[1];
  assign del.row = oid_delete_row_t'(del_out);

  ldw_walk_arbiter #(
      .WIDTH(DEL_ROW_W)
  ) u_del_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({del_ctx1.valid, del_ctx0.valid}),
      .in_ready (del_ready),
      .in_data  (del_data),
      .out_valid(del.valid),
      .out_ready(del.ready),
      .out_data (del_out)
  );

  // Records
  assign rec_data[0] = rec_ctx0.beat;
  assign rec_data[1] = rec_ctx1.beat;
  assign rec_ctx0.ready = rec_ready[0];
  assign rec_ctx1.ready = rec_ready[1];
  assign rec.beat = rec_beat_t'(rec_out);

  ldw_walk_arbiter #(
      .WIDTH(REC_BEAT_W)
  ) u_rec_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({rec_ctx1.valid, rec_ctx0.valid}),
      .in_ready (rec_ready),
      .in_data  (rec_data),
      .out_valid(rec.valid),
      .out_ready(rec.ready),
      .out_data (rec_out)
  );

  // Deltas
  assign dlt_data[0] = dlt_ctx0.delta;
  assign dlt_data[1] = dlt_ctx1.delta;
  assign dlt_ctx0.ready = dlt_ready[0];
  assign dlt_ctx1.ready = dlt_ready[1];
  assign dlt.delta = delta_t'(dlt_out);

  ldw_walk_arbiter #(
      .WIDTH(DELTA_BITS)
  ) u_dlt_arbiter (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid ({dlt_ctx1.valid, dlt_ctx0.valid}),
      .in_ready (dlt_ready),
      .in_data  (dlt_data),
      .out_valid(dlt.valid),
      .out_ready(dlt.ready),
      .out_data (dlt_out)
  );

endmodule
