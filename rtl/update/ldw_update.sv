// Message executor. Every dispatch tag owns one entry of a context table, and
// one shared step engine moves a settled context to its next phase each
// cycle, with a token load taking the engine first. Requests wait compact in
// their context and are widened once per port after round-robin arbitration,
// while records and deltas wait in two short queues. A crossing order takes
// whichever walk port is free.
module ldw_update
  import ldw_pkg::*;
  import ldw_update_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2,
    parameter int FREE_DEPTH  = 4
) (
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

    input  filter_t                 filters[FILTER_COUNT],
    output logic    [TAG_COUNT-1:0] busy
);

  // Context table
  state_e           [TAG_COUNT-1:0] ctx_state;
  token_t           [TAG_COUNT-1:0] ctx_tok;
  order_t           [TAG_COUNT-1:0] ctx_order;
  kept_t            [TAG_COUNT-1:0] ctx_kept;
  logic             [TAG_COUNT-1:0] ctx_fault_seen;
  logic             [TAG_COUNT-1:0] ctx_idle;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [TAG_COUNT-1:0] ctx_settled;
  /* verilator lint_on UNUSEDSIGNAL */
  pending_t         [TAG_COUNT-1:0] ctx_pending;
  logic             [TAG_COUNT-1:0] ctx_lvl_second;
  logic             [TAG_COUNT-1:0] ctx_settling;
  logic             [TAG_COUNT-1:0] ctx_load;
  logic             [TAG_COUNT-1:0] ctx_step;

  logic             [TAG_COUNT-1:0] ctx_oid_valid;
  oid_cmd_t         [TAG_COUNT-1:0] ctx_oid_cmd;
  logic             [TAG_COUNT-1:0] ctx_oid_accept;
  logic             [TAG_COUNT-1:0] ctx_oid_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_lvl_valid;
  level_cmd_t       [TAG_COUNT-1:0] ctx_lvl_cmd;
  logic             [TAG_COUNT-1:0] ctx_lvl_accept;
  logic             [TAG_COUNT-1:0] ctx_lvl_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_bkt_valid;
  bucket_cmd_t      [TAG_COUNT-1:0] ctx_bkt_cmd;
  logic             [TAG_COUNT-1:0] ctx_bkt_accept;
  logic             [TAG_COUNT-1:0] ctx_bkt_rsp_valid;

  logic             [TAG_COUNT-1:0] ctx_free_valid;
  chain_t           [TAG_COUNT-1:0] ctx_free_chain;
  logic             [TAG_COUNT-1:0] ctx_free_accept;
  instr_t           [TAG_COUNT-1:0] ctx_instrument;
  logic             [TAG_COUNT-1:0] ctx_bkt_wait;

  logic             [TAG_COUNT-1:0] ctx_walk_request;
  logic             [TAG_COUNT-1:0] ctx_walk_grant;
  logic             [TAG_COUNT-1:0] ctx_walk_rsp_valid;
  walk_rsp_t        [TAG_COUNT-1:0] ctx_walk_rsp;

  logic             [TAG_COUNT-1:0] ctx_rec_accept;
  logic             [TAG_COUNT-1:0] ctx_dlt_accept;

  logic             [TAG_COUNT-1:0] ctx_reanchor_valid;
  reanchor_result_e [TAG_COUNT-1:0] ctx_reanchor_result;
  logic             [TAG_COUNT-1:0] ctx_reanchor_accept;

  logic             [TAG_COUNT-1:0] ctx_release_request;
  logic             [TAG_COUNT-1:0] ctx_release_grant;

  // Records and deltas leave through two short queues, which every step
  // needs room in
  logic                             queues_open;

  // Token intake. Dispatch names only idle contexts (the checker holds it to
  // that), so ready leaves the tag out and has no path from the token. A load
  // waits while the record of the last one is going to its queue.
  logic                             token_load;
  logic                             start_rec_valid;
  tag_t                             start_rec_tag;
  rec_beat_t                        start_rec;

  assign token.ready = queues_open && !start_rec_valid;
  assign token_load  = token.valid && token.ready;

  // A free in flight at the bucket store. Its answer comes back on the tag it
  // was sent with, which may belong to a new message by then.
  logic         free_busy;
  tag_t         free_tag;

  // Bucket responses keep the slot their step reads
  bucket_kept_t bkt_kept;
  logic         bkt_fault;

  assign bkt_kept = bucket_keep(
      bucket.rsp,
      ctx_state[bucket.rsp.tag] == ST_CHECK_BUCKET,
      ctx_order[bucket.rsp.tag].target_handle.slot
  );
  assign bkt_fault = (bucket.rsp.status == BKT_FAULT) || (bucket.rsp.uncorrectable != '0);

  // Step engine, one settled context per cycle. The next one is picked a
  // cycle ahead among the contexts that will have settled by then, and the
  // engine takes its copy with the responses that arrive for it now. The
  // context stepped now is left out because its new phase is not known yet.
  logic                     pick_valid;
  tag_t                     pick_tag;
  logic     [TAG_COUNT-1:0] pick_onehot;
  context_t                 pick_context;
  logic                     engine_free;
  logic                     engine_take;
  logic                     engine_valid;
  tag_t                     engine_tag;
  logic     [TAG_COUNT-1:0] engine_onehot;
  logic                     engine_go;
  state_e                   engine_state;
  order_t                   engine_order;
  phase_t                   engine_phase;
  state_e                   start_state;
  order_t                   start_order;
  phase_t                   start_phase;
  state_e                   step_state;
  order_t                   step_order;
  phase_t                   step_phase;

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_settling
    assign ctx_settling[t] = ctx_pending[t].quiet
        && (!ctx_pending[t].oid_wait || ctx_oid_rsp_valid[t])
        && ((ctx_pending[t].lvl_wait == 2'd0)
            || ((ctx_pending[t].lvl_wait == 2'd1) && ctx_lvl_rsp_valid[t]))
        && (!ctx_pending[t].bkt_wait || ctx_bkt_rsp_valid[t])
        && !ctx_pending[t].free_wait
        && (!ctx_pending[t].free_valid || ctx_free_accept[t])
        && (!ctx_pending[t].walk_wait || ctx_walk_rsp_valid[t])
        && (!ctx_pending[t].rec_valid || ctx_rec_accept[t])
        && (!ctx_pending[t].dlt_valid || ctx_dlt_accept[t])
        && (!ctx_pending[t].reanchor_valid || ctx_reanchor_accept[t])
        && !(engine_valid && engine_onehot[t]);
  end

  assign engine_free = !engine_valid || engine_go;
  assign engine_take = engine_free && pick_valid;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_engine_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_settling),
      .accept      (engine_take),
      .grant_valid (pick_valid),
      .grant_index (pick_tag),
      .grant_onehot(pick_onehot)
  );

  always_comb begin
    pick_context.state = ctx_state[pick_tag];
    pick_context.tok = ctx_tok[pick_tag];
    pick_context.order = ctx_order[pick_tag];
    pick_context.kept = kept_after(
      ctx_kept[pick_tag],
      ctx_oid_rsp_valid[pick_tag],
      oid.rsp,
      ctx_lvl_rsp_valid[pick_tag],
      ctx_lvl_second[pick_tag],
      level.rsp,
      ctx_bkt_rsp_valid[pick_tag],
      bkt_kept,
      ctx_walk_rsp_valid[pick_tag],
      ctx_walk_rsp[pick_tag]
    );
    pick_context.fault_seen = fault_after(
      ctx_fault_seen[pick_tag],
      ctx_oid_rsp_valid[pick_tag],
      oid.rsp,
      ctx_lvl_rsp_valid[pick_tag],
      level.rsp,
      ctx_bkt_rsp_valid[pick_tag],
      bkt_fault,
      ctx_walk_rsp_valid[pick_tag],
      ctx_walk_rsp[pick_tag]
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_valid <= 1'b0;
    end else if (engine_free) begin
      engine_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_free) begin
      engine_tag <= pick_tag;
      engine_onehot <= pick_onehot;
    end
  end

  // A load takes the engine first, and the engine keeps its context for the next cycle
  assign engine_go = engine_valid && !token_load && !start_rec_valid && queues_open;
  assign ctx_step  = engine_go ? engine_onehot : '0;

  ldw_update_engine u_engine (
      .clk       (clk),
      .take      (engine_take),
      .taken     (pick_context),
      .filters   (filters),
      .state_next(engine_state),
      .next      (engine_order),
      .phase     (engine_phase)
  );

  // First phase of a loaded token. Its record leaves from the load step.
  ldw_update_first u_first (
      .token     (token.token),
      .state_next(start_state),
      .next      (start_order),
      .phase     (start_phase)
  );

  ldw_update_start u_start (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (token_load),
      .tag            (token.token.tag),
      .first_rec_valid(start_phase.rec_valid),
      .first_rec      (start_phase.rec),
      .rec_valid      (start_rec_valid),
      .rec_tag        (start_rec_tag),
      .rec            (start_rec)
  );

  assign step_state = token_load ? start_state : engine_state;
  assign step_order = token_load ? start_order : engine_order;
  assign step_phase = token_load ? start_phase : engine_phase;

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_context
    assign ctx_idle[t] = ctx_state[t] == ST_IDLE;
    assign ctx_load[t] = token_load && (token.token.tag == TAG_W'(t));
    assign ctx_release_request[t] = ctx_state[t] == ST_RELEASE;
    assign ctx_oid_rsp_valid[t] = oid.rsp_valid && (oid.rsp.tag == TAG_W'(t));
    assign ctx_lvl_rsp_valid[t] = level.rsp_valid && (level.rsp.tag == TAG_W'(t));
    assign ctx_bkt_rsp_valid[t] = bucket.rsp_valid && (bucket.rsp.tag == TAG_W'(t))
        && !(free_busy && (free_tag == TAG_W'(t)));

    ldw_update_context u_context (
        .clk            (clk),
        .rst_n          (rst_n),
        .load           (ctx_load[t]),
        .token          (token.token),
        .step           (ctx_step[t]),
        .step_state     (step_state),
        .step_order     (step_order),
        .step_phase     (step_phase),
        .release_grant  (ctx_release_grant[t]),
        .state          (ctx_state[t]),
        .tok            (ctx_tok[t]),
        .order          (ctx_order[t]),
        .kept           (ctx_kept[t]),
        .fault_seen     (ctx_fault_seen[t]),
        .settled        (ctx_settled[t]),
        .pending        (ctx_pending[t]),
        .lvl_second     (ctx_lvl_second[t]),
        .oid_valid      (ctx_oid_valid[t]),
        .oid_cmd        (ctx_oid_cmd[t]),
        .oid_accept     (ctx_oid_accept[t]),
        .oid_rsp_valid  (ctx_oid_rsp_valid[t]),
        .oid_rsp        (oid.rsp),
        .lvl_valid      (ctx_lvl_valid[t]),
        .lvl_cmd        (ctx_lvl_cmd[t]),
        .lvl_accept     (ctx_lvl_accept[t]),
        .lvl_rsp_valid  (ctx_lvl_rsp_valid[t]),
        .lvl_rsp        (level.rsp),
        .bkt_valid      (ctx_bkt_valid[t]),
        .bkt_cmd        (ctx_bkt_cmd[t]),
        .bkt_accept     (ctx_bkt_accept[t]),
        .bkt_rsp_valid  (ctx_bkt_rsp_valid[t]),
        .bkt_rsp        (bkt_kept),
        .bkt_fault      (bkt_fault),
        .free_valid     (ctx_free_valid[t]),
        .free_chain     (ctx_free_chain[t]),
        .free_accept    (ctx_free_accept[t]),
        .walk_request   (ctx_walk_request[t]),
        .walk_grant     (ctx_walk_grant[t]),
        .walk_rsp_valid (ctx_walk_rsp_valid[t]),
        .walk_rsp       (ctx_walk_rsp[t]),
        .rec_accept     (ctx_rec_accept[t]),
        .dlt_accept     (ctx_dlt_accept[t]),
        .reanchor_valid (ctx_reanchor_valid[t]),
        .reanchor_result(ctx_reanchor_result[t]),
        .reanchor_accept(ctx_reanchor_accept[t])
    );
  end

  // Order-ID port
  logic                 oid_grant_valid;
  tag_t                 oid_grant;
  logic [TAG_COUNT-1:0] oid_onehot;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_oid_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_oid_valid),
      .accept      (oid_grant_valid && oid.req_ready),
      .grant_valid (oid_grant_valid),
      .grant_index (oid_grant),
      .grant_onehot(oid_onehot)
  );

  assign oid.req_valid = oid_grant_valid;
  assign oid.req = oid_wide(ctx_oid_cmd[oid_grant], oid_grant);
  assign oid.rsp_ready = 1'b1;
  assign ctx_oid_accept = oid.req_ready ? oid_onehot : '0;

  // Level port
  logic                 lvl_grant_valid;
  tag_t                 lvl_grant;
  logic [TAG_COUNT-1:0] lvl_onehot;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_level_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_lvl_valid),
      .accept      (lvl_grant_valid && level.req_ready),
      .grant_valid (lvl_grant_valid),
      .grant_index (lvl_grant),
      .grant_onehot(lvl_onehot)
  );

  assign level.req_valid = lvl_grant_valid;
  assign level.req = level_wide(ctx_lvl_cmd[lvl_grant], lvl_grant);
  assign level.rsp_ready = 1'b1;
  assign ctx_lvl_accept = level.req_ready ? lvl_onehot : '0;

  // Pending frees and bucket port
  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_bucket_port
    assign ctx_instrument[t] = ctx_tok[t].msg.instrument;
    assign ctx_bkt_wait[t]   = ctx_pending[t].bkt_wait;
  end

  ldw_update_bucket_port #(
      .FREE_DEPTH(FREE_DEPTH)
  ) u_bucket_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .bucket         (bucket),
      .ctx_free_valid (ctx_free_valid),
      .ctx_free_chain (ctx_free_chain),
      .ctx_instrument (ctx_instrument),
      .ctx_free_accept(ctx_free_accept),
      .ctx_bkt_valid  (ctx_bkt_valid),
      .ctx_bkt_cmd    (ctx_bkt_cmd),
      .ctx_bkt_wait   (ctx_bkt_wait),
      .ctx_bkt_accept (ctx_bkt_accept),
      .free_busy      (free_busy),
      .free_tag       (free_tag)
  );

  // Record queue
  typedef struct packed {
    tag_t      tag;
    rec_beat_t beat;
  } rec_entry_t;

  logic rec_room;
  rec_entry_t rec_head;
  // Room is read from s_ready, so the fill levels are left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QUEUE_DEPTH+1)-1:0] rec_count;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] dlt_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ldw_fifo_flop #(
      .WIDTH($bits(rec_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_rec_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start_rec_valid || (engine_go && engine_phase.rec_valid)),
      .s_ready(rec_room),
      .s_data (start_rec_valid ? {start_rec_tag, start_rec} : {engine_tag, engine_phase.rec}),
      .m_valid(rec.valid),
      .m_ready(rec.ready),
      .m_data (rec_head),
      .count  (rec_count)
  );

  assign rec.beat = rec_head.beat;
  assign ctx_rec_accept = (rec.valid && rec.ready) ? TAG_COUNT'(1) << rec_head.tag : '0;

  // Delta queue. A step can send two deltas, which share one entry and leave
  // one after the other.
  typedef struct packed {
    tag_t   tag;
    logic   two;
    delta_t first;
    delta_t second;
  } dlt_entry_t;

  logic       dlt_room;
  dlt_entry_t dlt_head;
  logic       dlt_head_valid;
  logic       dlt_on_second;
  logic       dlt_pop;

  ldw_fifo_flop #(
      .WIDTH($bits(dlt_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_dlt_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(engine_go && engine_phase.dlt_valid),
      .s_ready(dlt_room),
      .s_data ({engine_tag, engine_phase.dlt_next_valid, engine_phase.dlt, engine_phase.dlt_next}),
      .m_valid(dlt_head_valid),
      .m_ready(dlt_pop),
      .m_data (dlt_head),
      .count  (dlt_count)
  );

  assign dlt.valid = dlt_head_valid;
  assign dlt.delta = dlt_on_second ? dlt_head.second : dlt_head.first;
  assign dlt_pop = dlt.valid && dlt.ready && (!dlt_head.two || dlt_on_second);
  assign ctx_dlt_accept = dlt_pop ? TAG_COUNT'(1) << dlt_head.tag : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dlt_on_second <= 1'b0;
    end else if (dlt.valid && dlt.ready) begin
      dlt_on_second <= dlt_head.two && !dlt_on_second;
    end
  end

  assign queues_open = rec_room && dlt_room;

  // Re-anchor result, a pulse
  logic reanchor_grant_valid;
  tag_t reanchor_grant;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_reanchor_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_reanchor_valid),
      .accept      (reanchor_grant_valid),
      .grant_valid (reanchor_grant_valid),
      .grant_index (reanchor_grant),
      .grant_onehot(ctx_reanchor_accept)
  );

  assign reanchor.result_valid = reanchor_grant_valid;
  assign reanchor.result = ctx_reanchor_result[reanchor_grant];

  // Tag release, a pulse
  logic release_grant_valid;
  tag_t release_grant;

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_release_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_release_request),
      .accept      (release_grant_valid),
      .grant_valid (release_grant_valid),
      .grant_index (release_grant),
      .grant_onehot(ctx_release_grant)
  );

  assign token.release_valid = release_grant_valid;
  assign token.release_tag   = release_grant;

  // Contexts in use, a cycle late, for the purge's MASS_DONE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= ~ctx_idle;
    end
  end

  // Walk ports
  ldw_update_walk_port u_walk_port (
      .clk               (clk),
      .rst_n             (rst_n),
      .walk0             (walk0),
      .walk1             (walk1),
      .ctx_walk_request  (ctx_walk_request),
      .ctx_tok           (ctx_tok),
      .ctx_order         (ctx_order),
      .ctx_walk_grant    (ctx_walk_grant),
      .ctx_walk_rsp_valid(ctx_walk_rsp_valid),
      .ctx_walk_rsp      (ctx_walk_rsp)
  );

endmodule
