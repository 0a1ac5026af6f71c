// Message executor. Every dispatch tag owns one context, which runs its
// message (add, cancel, modify, mass-cancel acknowledgment, re-anchor) as a
// chain of storage-server operations. Small round-robin arbiters share each
// server port, record port and delta port among the contexts, and responses
// go back to the context named by their tag. A crossing order takes whichever
// walk context is free.
module ldw_update
  import ldw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ldw_token_if.sink      token,
    ldw_oid_if.client      oid,
    ldw_level_if.client    level,
    ldw_bucket_if.client   bucket,
    ldw_walk_if.update     walk0,
    ldw_walk_if.update     walk1,
    ldw_rec_if.producer    rec,
    ldw_dlt_if.producer    dlt,
    ldw_reanchor_if.update reanchor,

    input filter_t filters[FILTER_COUNT]
);

  // Context signals
  logic             [TAG_COUNT-1:0] ctx_idle;
  logic             [TAG_COUNT-1:0] ctx_load;

  logic             [TAG_COUNT-1:0] ctx_oid_valid;
  oid_req_t         [TAG_COUNT-1:0] ctx_oid_req;
  logic             [TAG_COUNT-1:0] ctx_oid_accept;
  logic             [TAG_COUNT-1:0] ctx_oid_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_lvl_valid;
  level_req_t       [TAG_COUNT-1:0] ctx_lvl_req;
  logic             [TAG_COUNT-1:0] ctx_lvl_accept;
  logic             [TAG_COUNT-1:0] ctx_lvl_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_bkt_valid;
  bucket_req_t      [TAG_COUNT-1:0] ctx_bkt_req;
  logic             [TAG_COUNT-1:0] ctx_bkt_accept;
  logic             [TAG_COUNT-1:0] ctx_bkt_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_walk_request;
  walk_cmd_t        [TAG_COUNT-1:0] ctx_walk_cmd;
  logic             [TAG_COUNT-1:0] ctx_walk_grant;
  logic             [TAG_COUNT-1:0] ctx_walk_rsp_valid;
  walk_rsp_t        [TAG_COUNT-1:0] ctx_walk_rsp;

  logic             [TAG_COUNT-1:0] ctx_rec_valid;
  rec_beat_t        [TAG_COUNT-1:0] ctx_rec_beat;
  logic             [TAG_COUNT-1:0] ctx_rec_accept;

  logic             [TAG_COUNT-1:0] ctx_dlt_valid;
  delta_t           [TAG_COUNT-1:0] ctx_dlt;
  logic             [TAG_COUNT-1:0] ctx_dlt_accept;

  logic             [TAG_COUNT-1:0] ctx_reanchor_valid;
  reanchor_result_e [TAG_COUNT-1:0] ctx_reanchor_result;
  logic             [TAG_COUNT-1:0] ctx_reanchor_accept;

  logic             [TAG_COUNT-1:0] ctx_release_request;
  logic             [TAG_COUNT-1:0] ctx_release_grant;

  // Token intake: the tag names an idle context
  assign token.ready = ctx_idle[token.token.tag];

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_context
    assign ctx_load[t] = token.valid && token.ready && (token.token.tag == TAG_W'(t));
    assign ctx_oid_rsp_valid[t] = oid.rsp_valid && (oid.rsp.tag == TAG_W'(t));
    assign ctx_lvl_rsp_valid[t] = level.rsp_valid && (level.rsp.tag == TAG_W'(t));
    assign ctx_bkt_rsp_valid[t] = bucket.rsp_valid && (bucket.rsp.tag == TAG_W'(t));

    ldw_update_context #(
        .TAG(TAG_W'(t))
    ) u_context (
        .clk            (clk),
        .rst_n          (rst_n),
        .load           (ctx_load[t]),
        .token          (token.token),
        .idle           (ctx_idle[t]),
        .filters        (filters),
        .oid_req_valid  (ctx_oid_valid[t]),
        .oid_req        (ctx_oid_req[t]),
        .oid_req_accept (ctx_oid_accept[t]),
        .oid_rsp_valid  (ctx_oid_rsp_valid[t]),
        .oid_rsp        (oid.rsp),
        .lvl_req_valid  (ctx_lvl_valid[t]),
        .lvl_req        (ctx_lvl_req[t]),
        .lvl_req_accept (ctx_lvl_accept[t]),
        .lvl_rsp_valid  (ctx_lvl_rsp_valid[t]),
        .lvl_rsp        (level.rsp),
        .bkt_req_valid  (ctx_bkt_valid[t]),
        .bkt_req        (ctx_bkt_req[t]),
        .bkt_req_accept (ctx_bkt_accept[t]),
        .bkt_rsp_valid  (ctx_bkt_rsp_valid[t]),
        .bkt_rsp        (bucket.rsp),
        .walk_request   (ctx_walk_request[t]),
        .walk_cmd       (ctx_walk_cmd[t]),
        .walk_grant     (ctx_walk_grant[t]),
        .walk_rsp_valid (ctx_walk_rsp_valid[t]),
        .walk_rsp       (ctx_walk_rsp[t]),
        .rec_valid      (ctx_rec_valid[t]),
        .rec_beat       (ctx_rec_beat[t]),
        .rec_accept     (ctx_rec_accept[t]),
        .dlt_valid      (ctx_dlt_valid[t]),
        .dlt            (ctx_dlt[t]),
        .dlt_accept     (ctx_dlt_accept[t]),
        .reanchor_valid (ctx_reanchor_valid[t]),
        .reanchor_result(ctx_reanchor_result[t]),
        .reanchor_accept(ctx_reanchor_accept[t]),
        .release_request(ctx_release_request[t]),
        .release_grant  (ctx_release_grant[t])
    );
  end

  // Order-ID port
  logic oid_grant_valid;
  tag_t oid_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_oid_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_oid_valid),
      .accept     (oid.req_ready),
      .grant_valid(oid_grant_valid),
      .grant_index(oid_grant)
  );

  assign oid.req_valid = oid_grant_valid;
  assign oid.req = ctx_oid_req[oid_grant];
  assign oid.rsp_ready = 1'b1;
  assign ctx_oid_accept = (oid_grant_valid && oid.req_ready) ? TAG_COUNT'(1) << oid_grant : '0;

  // Level port
  logic lvl_grant_valid;
  tag_t lvl_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_level_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_lvl_valid),
      .accept     (level.req_ready),
      .grant_valid(lvl_grant_valid),
      .grant_index(lvl_grant)
  );

  assign level.req_valid = lvl_grant_valid;
  assign level.req = ctx_lvl_req[lvl_grant];
  assign level.rsp_ready = 1'b1;
  assign ctx_lvl_accept = (lvl_grant_valid && level.req_ready) ? TAG_COUNT'(1) << lvl_grant : '0;

  // Bucket port
  logic bkt_grant_valid;
  tag_t bkt_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_bucket_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_bkt_valid),
      .accept     (bucket.req_ready),
      .grant_valid(bkt_grant_valid),
      .grant_index(bkt_grant)
  );

  assign bucket.req_valid = bkt_grant_valid;
  assign bucket.req = ctx_bkt_req[bkt_grant];
  assign bucket.rsp_ready = 1'b1;
  assign ctx_bkt_accept = (bkt_grant_valid && bucket.req_ready) ? TAG_COUNT'(1) << bkt_grant : '0;

  // Record port
  logic rec_grant_valid;
  tag_t rec_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_rec_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_rec_valid),
      .accept     (rec.ready),
      .grant_valid(rec_grant_valid),
      .grant_index(rec_grant)
  );

  assign rec.valid = rec_grant_valid;
  assign rec.beat = ctx_rec_beat[rec_grant];
  assign ctx_rec_accept = (rec_grant_valid && rec.ready) ? TAG_COUNT'(1) << rec_grant : '0;

  // Delta port
  logic dlt_grant_valid;
  tag_t dlt_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_dlt_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_dlt_valid),
      .accept     (dlt.ready),
      .grant_valid(dlt_grant_valid),
      .grant_index(dlt_grant)
  );

  assign dlt.valid = dlt_grant_valid;
  assign dlt.delta = ctx_dlt[dlt_grant];
  assign ctx_dlt_accept = (dlt_grant_valid && dlt.ready) ? TAG_COUNT'(1) << dlt_grant : '0;

  // Re-anchor result, a pulse
  logic reanchor_grant_valid;
  tag_t reanchor_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_reanchor_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_reanchor_valid),
      .accept     (1'b1),
      .grant_valid(reanchor_grant_valid),
      .grant_index(reanchor_grant)
  );

  assign reanchor.result_valid = reanchor_grant_valid;
  assign reanchor.result = ctx_reanchor_result[reanchor_grant];
  assign ctx_reanchor_accept = reanchor_grant_valid ? TAG_COUNT'(1) << reanchor_grant : '0;

  // Tag release, a pulse
  logic release_grant_valid;
  tag_t release_grant;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_release_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_release_request),
      .accept     (1'b1),
      .grant_valid(release_grant_valid),
      .grant_index(release_grant)
  );

  assign token.release_valid = release_grant_valid;
  assign token.release_tag   = release_grant;
  assign ctx_release_grant   = release_grant_valid ? TAG_COUNT'(1) << release_grant : '0;

  // Walk contexts. A granted context is bound to one walk port until its
  // response returns, and the command stays on the port until taken.
  logic                  walk_grant_valid;
  tag_t                  walk_grant;
  logic                  walk_assign;
  logic                  walk_to_second;
  logic [WALK_COUNT-1:0] walk_busy;
  logic [WALK_COUNT-1:0] walk_pending;
  tag_t [WALK_COUNT-1:0] walk_owner;
  logic [WALK_COUNT-1:0] walk_cmd_taken;
  logic [WALK_COUNT-1:0] walk_rsp_taken;

  ldw_update_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_walk_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ctx_walk_request),
      .accept     (walk_assign),
      .grant_valid(walk_grant_valid),
      .grant_index(walk_grant)
  );

  assign walk_assign = walk_grant_valid && (walk_busy != '1);
  assign walk_to_second = walk_busy[0];
  assign ctx_walk_grant = walk_assign ? TAG_COUNT'(1) << walk_grant : '0;

  assign walk0.cmd_valid = walk_pending[0];
  assign walk0.cmd = ctx_walk_cmd[walk_owner[0]];
  assign walk0.rsp_ready = 1'b1;
  assign walk1.cmd_valid = walk_pending[1];
  assign walk1.cmd = ctx_walk_cmd[walk_owner[1]];
  assign walk1.rsp_ready = 1'b1;

  assign walk_cmd_taken = {walk1.cmd_valid && walk1.cmd_ready, walk0.cmd_valid && walk0.cmd_ready};
  assign walk_rsp_taken = {walk1.rsp_valid && walk_busy[1], walk0.rsp_valid && walk_busy[0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= '0;
      walk_pending <= '0;
      walk_owner <= '0;
    end else begin
      for (int w = 0; w < WALK_COUNT; w++) begin
        if (walk_cmd_taken[w]) walk_pending[w] <= 1'b0;
        if (walk_rsp_taken[w]) walk_busy[w] <= 1'b0;
      end
      if (walk_assign) begin
        walk_busy[walk_to_second] <= 1'b1;
        walk_pending[walk_to_second] <= 1'b1;
        walk_owner[walk_to_second] <= walk_grant;
      end
    end
  end

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_walk_return
    assign ctx_walk_rsp_valid[t] = (walk_rsp_taken[0] && walk_owner[0] == TAG_W'(t))
        || (walk_rsp_taken[1] && walk_owner[1] == TAG_W'(t));
    assign ctx_walk_rsp[t] = (walk_rsp_taken[1] && walk_owner[1] == TAG_W'(t))
        ? walk1.rsp : walk0.rsp;
  end

endmodule
