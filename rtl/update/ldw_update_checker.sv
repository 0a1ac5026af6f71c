// Tag accounting and handshake checks for the update unit
module ldw_update_checker
  import ldw_pkg::*;
  import ldw_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       token_valid,
    input logic                       token_ready,
    input tag_t                       token_tag,
    input logic                       release_valid,
    input tag_t                       release_tag,
    input logic       [TAG_COUNT-1:0] ctx_idle,
    input logic       [TAG_COUNT-1:0] ctx_load,
    input logic       [TAG_COUNT-1:0] ctx_step,
    input logic       [TAG_COUNT-1:0] ctx_settled,
    input logic       [TAG_COUNT-1:0] ctx_port_event,
    input logic                       bkt_slice_valid,
    input tag_t                       bkt_slice_tag,
    input bucket_op_e                 bkt_slice_op,
    input logic                       free_busy,
    input tag_t                       free_tag,
    input logic                       start_rec_valid,
    input logic                       rec_room,

    input logic                      engine_go,
    input tag_t                      engine_tag,
    input context_t                  engine_held,
    input state_e    [TAG_COUNT-1:0] ctx_state,
    input token_t    [TAG_COUNT-1:0] ctx_tok,
    input order_t    [TAG_COUNT-1:0] ctx_order,
    input kept_t     [TAG_COUNT-1:0] ctx_kept,
    input logic      [TAG_COUNT-1:0] ctx_fault_seen,
    input logic                      engine_lvl_valid,
    input level_op_e                 engine_lvl_op,
    input level_t                    engine_lvl_level,
    input state_e                    engine_state,
    input logic                      engine_cross_filter,
    input logic                      engine_head_covered,

    input logic        oid_valid,
    input logic        oid_ready,
    input oid_req_t    oid_req,
    input logic        lvl_valid,
    input logic        lvl_ready,
    input level_req_t  lvl_req,
    input logic        lvl_rsp_valid,
    // Only the tag and status are read
    /* verilator lint_off UNUSEDSIGNAL */
    input level_rsp_t  lvl_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        bkt_valid,
    input logic        bkt_ready,
    input bucket_req_t bkt_req,
    input logic        rec_valid,
    input logic        rec_ready,
    input rec_beat_t   rec_beat,
    input logic        dlt_valid,
    input logic        dlt_ready,
    input delta_t      dlt_delta,

    input logic      walk0_valid,
    input logic      walk0_ready,
    input walk_cmd_t walk0_cmd,
    input logic      walk0_rsp_valid,
    input tag_t      walk0_rsp_tag,
    input logic      walk1_valid,
    input logic      walk1_ready,
    input walk_cmd_t walk1_cmd,
    input logic      walk1_rsp_valid,
    input tag_t      walk1_rsp_tag,

    input logic [WALK_COUNT-1:0] walk_busy,
    input tag_t [WALK_COUNT-1:0] walk_owner
);

  // Shadow of tags held by dispatch
  logic [TAG_COUNT-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (release_valid) held[release_tag] <= 1'b0;
      if (token_valid && token_ready) held[token_tag] <= 1'b1;
    end
  end

  // A token names a free tag, whose context is idle
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid |-> !held[token_tag] && ctx_idle[token_tag]);

  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> held[release_tag] && !ctx_idle[release_tag]);

  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && token_ready && release_valid |-> token_tag != release_tag);

  // A context is busy exactly while its tag is held
  assert property (@(posedge clk) disable iff (!rst_n) ctx_idle == ~held);

  // The engine steps one settled context at a time, never one being loaded
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_step));

  assert property (@(posedge clk) disable iff (!rst_n) (ctx_step & ~ctx_settled) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) (ctx_step & ctx_load) == '0);

  // A stepped context has nothing in flight, so no port touches it that cycle
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_step & ctx_port_event) == '0);

  // The engine's copy, taken a cycle ahead, is the stepped context as it stands
  assert property (@(posedge clk) disable iff (!rst_n) engine_go |-> engine_held == context_t
'{
      state: ctx_state[engine_tag],
      tok: ctx_tok[engine_tag],
      order: ctx_order[engine_tag],
      kept: ctx_kept[engine_tag],
      fault_seen: ctx_fault_seen[engine_tag]
  }
  );

  // A level the message created is deleted when its placement fails
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_held.state == ST_REST_PLACE && engine_held.order.created
      && (engine_held.fault_seen || engine_held.kept.bucket.status != BKT_OK)
      |-> engine_lvl_valid && engine_lvl_op == LVL_DELETE
      && engine_lvl_level == engine_held.order.own_level);

  // With a filter open, a crossing add or requeue is acknowledged only once a
  // walk or the covered-order check has met a live order
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_held.state == ST_PROBE && !engine_held.fault_seen
      && engine_cross_filter |-> !(engine_state inside {ST_ACK, ST_MOVE_OUT}));

  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_held.state == ST_CHECK_BUCKET && !engine_held.fault_seen
      && engine_state inside {ST_ACK, ST_MOVE_OUT}
      |-> engine_held.kept.bucket.found && !engine_head_covered);

  // The walk that clears covered orders meets no live order
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_held.state == ST_CLEAR && !engine_held.fault_seen
      |-> engine_held.kept.walk.remaining == engine_held.order.quantity
      && !engine_held.kept.walk.aggressor_ended);

  // A crossing requeue holds its old level's delta in a free slot, and only an
  // add that reused a covered order's ID parks one
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_state == ST_MOVE_OUT |-> !engine_held.order.held_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
      engine_go && engine_held.order.target_pending
      |-> engine_held.order.purpose == PURPOSE_DUPLICATE);

  // A load's record goes to its queue in the next cycle, and there is room for it
  assert property (@(posedge clk) disable iff (!rst_n) start_rec_valid |-> rec_room);

  // A tag goes back only once its own bucket request has left the slice. A
  // pending free keeps the tag it was pushed with after the release.
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> !(bkt_slice_valid && bkt_slice_op != BKT_FREE_CHAIN
      && bkt_slice_tag == release_tag));

  // While a free is at the store, no other request on its tag is, so its
  // answer is known by the tag alone
  assert property (@(posedge clk) disable iff (!rst_n)
      free_busy && bkt_slice_valid && bkt_slice_op != BKT_FREE_CHAIN |-> bkt_slice_tag != free_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_slice_valid && bkt_slice_op == BKT_FREE_CHAIN |-> free_busy && bkt_slice_tag == free_tag);

  // Chain frees follow level deletes answered OK. Each delete answered OK
  // allows one free of the chain it named, and nothing else does. At most
  // every context and every queue entry hold one such free, plus the slice.
  localparam int ALLOWED = TAG_COUNT + 8;

  logic    [TAG_COUNT-1:0] delete_open;
  bucket_t [TAG_COUNT-1:0] delete_head;
  logic    [TAG_COUNT-1:0] delete_chain;
  logic    [  ALLOWED-1:0] allowed_valid;
  bucket_t [  ALLOWED-1:0] allowed_head;
  logic                    free_sent;
  logic                    free_known;
  logic                    delete_freed;
  logic                    allowed_room;

  assign free_sent = bkt_valid && bkt_ready && bkt_req.op == BKT_FREE_CHAIN;
  assign delete_freed = lvl_rsp_valid && delete_open[lvl_rsp.tag] && lvl_rsp.status == LVL_OK
      && delete_chain[lvl_rsp.tag];

  always_comb begin
    free_known   = 1'b0;
    allowed_room = 1'b0;
    for (int a = 0; a < ALLOWED; a++) begin
      if (allowed_valid[a] && allowed_head[a] == bkt_req.bucket) free_known = 1'b1;
      if (!allowed_valid[a]) allowed_room = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delete_open   <= '0;
      allowed_valid <= '0;
    end else begin
      logic placed;
      logic taken;
      placed = !delete_freed;
      taken  = !free_sent;
      for (int a = 0; a < ALLOWED; a++) begin
        if (!taken && allowed_valid[a] && allowed_head[a] == bkt_req.bucket) begin
          allowed_valid[a] <= 1'b0;
          taken = 1'b1;
        end else if (!placed && !allowed_valid[a]) begin
          allowed_valid[a] <= 1'b1;
          allowed_head[a]  <= delete_head[lvl_rsp.tag];
          placed = 1'b1;
        end
      end
      if (lvl_rsp_valid && delete_open[lvl_rsp.tag]) delete_open[lvl_rsp.tag] <= 1'b0;
      if (lvl_valid && lvl_ready && lvl_req.op == LVL_DELETE) begin
        delete_open[lvl_req.tag]  <= 1'b1;
        delete_head[lvl_req.tag]  <= lvl_req.record.head;
        delete_chain[lvl_req.tag] <= lvl_req.record.bucket_count != '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && bkt_req.op == BKT_FREE_CHAIN |-> free_known && bkt_req.count != '0);

  assert property (@(posedge clk) disable iff (!rst_n) delete_freed |-> allowed_room);

  // A delete is the first level request of its phase
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && lvl_req.op == LVL_DELETE |-> !delete_open[lvl_req.tag]);

  // Requests hold still until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_valid && !oid_ready |=> oid_valid && $stable(
      oid_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && !bkt_ready |=> bkt_valid && $stable(
      bkt_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_beat
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_beat.count inside {2'd1, 2'd2});

  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_valid && !dlt_ready |=> dlt_valid && $stable(
      dlt_delta
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      walk0_valid && !walk0_ready |=> walk0_valid && $stable(
      walk0_cmd
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      walk1_valid && !walk1_ready |=> walk1_valid && $stable(
      walk1_cmd
  ));

  // Requests carry the tag of a held context
  assert property (@(posedge clk) disable iff (!rst_n) oid_valid |-> held[oid_req.tag]);

  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> held[lvl_req.tag]);

  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && bkt_req.op != BKT_FREE_CHAIN |-> held[bkt_req.tag]);

  // Walk ports: one owner each, responses only to a busy port with its owner's tag
  assert property (@(posedge clk) disable iff (!rst_n)
      walk0_valid |-> walk_busy[0] && walk0_cmd.tag == walk_owner[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      walk1_valid |-> walk_busy[1] && walk1_cmd.tag == walk_owner[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      walk0_rsp_valid |-> walk_busy[0] && !walk0_valid && walk0_rsp_tag == walk_owner[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      walk1_rsp_valid |-> walk_busy[1] && !walk1_valid && walk1_rsp_tag == walk_owner[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      walk_busy == '1 |-> walk_owner[0] != walk_owner[1]);

endmodule

bind ldw_update ldw_update_checker u_update_checker (
    .clk(clk),
    .rst_n(rst_n),
    .token_valid(token.valid),
    .token_ready(token.ready),
    .token_tag(token.token.tag),
    .release_valid(token.release_valid),
    .release_tag(token.release_tag),
    .ctx_idle(ctx_idle),
    .ctx_load(ctx_load),
    .ctx_step(ctx_step),
    .ctx_settled(ctx_settled),
    .ctx_port_event (ctx_oid_accept | ctx_lvl_accept | ctx_bkt_accept | ctx_free_accept | ctx_rec_accept
        | ctx_dlt_accept | ctx_reanchor_accept | ctx_walk_grant | ctx_oid_rsp_valid
        | ctx_lvl_rsp_valid | ctx_bkt_rsp_valid | ctx_walk_rsp_valid),
    .bkt_slice_valid(u_bucket_port.bkt_slice_valid),
    .bkt_slice_tag(u_bucket_port.bkt_slice_tag),
    .bkt_slice_op(u_bucket_port.bkt_slice_cmd.op),
    .free_busy(free_busy),
    .free_tag(free_tag),
    .start_rec_valid(start_rec_valid),
    .rec_room(rec_room),
    .engine_go(engine_go),
    .engine_tag(engine_tag),
    .engine_held(u_engine.held),
    .ctx_state(ctx_state),
    .ctx_tok(ctx_tok),
    .ctx_order(ctx_order),
    .ctx_kept(ctx_kept),
    .ctx_fault_seen(ctx_fault_seen),
    .engine_lvl_valid(engine_phase.lvl_valid),
    .engine_lvl_op(engine_phase.lvl.op),
    .engine_lvl_level(engine_phase.lvl.level),
    .engine_state(engine_state),
    .engine_cross_filter(u_engine.cross_filter),
    .engine_head_covered(u_engine.victim_cover.hit),
    .oid_valid(oid.req_valid),
    .oid_ready(oid.req_ready),
    .oid_req(oid.req),
    .lvl_valid(level.req_valid),
    .lvl_ready(level.req_ready),
    .lvl_req(level.req),
    .lvl_rsp_valid(level.rsp_valid),
    .lvl_rsp(level.rsp),
    .bkt_valid(bucket.req_valid),
    .bkt_ready(bucket.req_ready),
    .bkt_req(bucket.req),
    .rec_valid(rec.valid),
    .rec_ready(rec.ready),
    .rec_beat(rec.beat),
    .dlt_valid(dlt.valid),
    .dlt_ready(dlt.ready),
    .dlt_delta(dlt.delta),
    .walk0_valid(walk0.cmd_valid),
    .walk0_ready(walk0.cmd_ready),
    .walk0_cmd(walk0.cmd),
    .walk0_rsp_valid(walk0.rsp_valid),
    .walk0_rsp_tag(walk0.rsp.tag),
    .walk1_valid(walk1.cmd_valid),
    .walk1_ready(walk1.cmd_ready),
    .walk1_cmd(walk1.cmd),
    .walk1_rsp_valid(walk1.rsp_valid),
    .walk1_rsp_tag(walk1.rsp.tag),
    .walk_busy(u_walk_port.walk_busy),
    .walk_owner(u_walk_port.walk_owner)
);
