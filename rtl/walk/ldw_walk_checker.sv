// Walk context assertions, with the context's traffic through the shared ports
module ldw_walk_checker
  import ldw_pkg::*;
#(
    parameter int CONTEXT = 0,
    parameter int PROGRESS_BOUND = 64,
    parameter int CHAIN_LIMIT = 2,
    parameter int SHORT_MAX = 24,
    parameter int LONG_MAX = 27,
    parameter int PORT_STALL = 5,
    parameter int RECORD_STALL = 7,
    parameter int WRITE_STALL = 1,
    parameter int READ_STALL = 7,
    parameter int RESPONSE_LIMIT = 110,
    parameter int BUCKET_TIME = 32,
    parameter int LEVEL_TIME = 80,
    parameter int STEP_LIMIT = 14,
    parameter int OWN_START = 4,
    parameter int OWN_BUCKET = 8,
    parameter int OWN_LEVEL = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cmd_valid,
    input logic                   cmd_ready,
    input logic                   rsp_valid,
    input logic                   rsp_ready,
    input walk_rsp_t              rsp,
    input logic                   busy,
    input logic                   dry,
    input logic                   bkt_valid,
    input logic                   bkt_ready,
    input bucket_walk_req_t       bkt_req,
    input logic                   bkt_rsp_valid,
    input logic                   level_enter,
    input logic                   lvl_valid,
    input logic                   lvl_ready,
    input level_req_t             lvl_req,
    input logic                   lvl_rsp_valid,
    input logic                   lvl_rsp_ready,
    input logic                   expect_valid,
    input logic                   del_valid,
    input logic                   del_ready,
    input oid_delete_row_t        del_row,
    input logic                   rec_valid,
    input logic                   rec_ready,
    input rec_beat_t              rec_beat,
    input logic                   dlt_valid,
    input logic                   dlt_ready,
    input delta_t                 dlt_delta,
    input logic                   token_valid,
    input logic                   token_count,
    input logic                   drained,
    input logic                   local_drained,
    input logic                   shares_idle,
    input logic             [3:0] share_valid,
    input logic             [3:0] share_ready,
    input logic             [3:0] share_full,
    input logic             [3:0] share_grant,
    input logic                   server_lvl_valid,
    input logic                   server_lvl_ready,
    input level_req_t             server_lvl_req,
    input logic                   server_del_valid,
    input logic                   server_del_ready,
    input oid_delete_row_t        server_del_row,
    input logic                   server_rec_valid,
    input logic                   server_rec_ready,
    input rec_beat_t              server_rec_beat,
    input logic                   server_dlt_valid,
    input logic                   server_dlt_ready,
    input delta_t                 server_dlt_delta
);

  logic       bkt_read_fire;
  logic       progress;
  logic       waiting;
  int         quiet_cycles;
  logic [3:0] share_wait;
  logic [3:0] share_sent;
  logic       share_drain;
  logic       lvl_sent;

  assign bkt_read_fire = bkt_valid && bkt_ready && bkt_req.op == BW_READ;

  // The shared ports take the context's level requests, deletes, records and
  // deltas into skids (bits 3 to 0 in that order) and hand them to the
  // servers later. A skid head that a server refuses is a port wait of the
  // context, as a refusal at the context's own port is, and a head that a
  // server takes is a handshake. Once the context is drained but for its
  // entries in the skids, it waits on the servers.
  assign share_wait = share_valid & ~share_ready;
  assign share_sent = share_valid & share_ready;
  assign share_drain = local_drained && !shares_idle;
  assign lvl_sent = share_sent[3];

  // Ports quiet in reset
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !rsp_valid && !lvl_valid
                   && !del_valid && !rec_valid && !dlt_valid);
  assert property (@(posedge clk) !rst_n |-> !(bkt_valid && bkt_ready));

  // Requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && !bkt_ready |=> bkt_valid && $stable(
      bkt_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      del_valid && !del_ready |=> del_valid && $stable(
      del_row
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_valid && !dlt_ready |=> dlt_valid && $stable(
      dlt_delta
  ));

  // One command at a time, answered only when everything it sent was taken
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> busy);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rsp_valid) |-> busy && drained);

  // Read answers come one cycle after the grant and always find room
  assert property (@(posedge clk) disable iff (!rst_n) bkt_rsp_valid |-> $past(bkt_read_fire));
  assert property (@(posedge clk) disable iff (!rst_n) token_valid |-> token_count == 1'b0);

  // Level answers belong to a request of this context, and every answer is
  // taken, because the level server's ready is tied high
  assert property (@(posedge clk) disable iff (!rst_n) lvl_rsp_valid |-> expect_valid);
  assert property (@(posedge clk) disable iff (!rst_n) lvl_rsp_ready);
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> lvl_req.tag == tag_t'(CONTEXT));

  // What the walk may send
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && bkt_req.op == BW_WRITE |-> bkt_req.enable.attr == '0
          && (bkt_req.enable.link || bkt_req.enable.status != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && bkt_req.op == BW_FREE_CHAIN |-> bkt_req.count != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid |-> lvl_req.op inside {LVL_READ, LVL_NEXT, LVL_WRITE, LVL_DELETE});
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_beat.count inside {2'd1, 2'd2});
  assert property (@(posedge clk) disable iff (!rst_n)
      del_valid |-> del_row[0].valid || del_row[1].valid || del_row[2].valid || del_row[3].valid);

  // A dry pass changes nothing
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && dry |-> !(bkt_valid && bkt_req.op != BW_READ) && !rec_valid && !dlt_valid
          && !del_valid && !(lvl_valid && lvl_req.op inside {LVL_WRITE, LVL_DELETE}));

  // Shared ports
  logic [3:0] server_valid;
  logic [3:0] server_fire;
  logic [3:0] context_fire;
  logic [3:0] context_ready;
  logic [3:0] stable_data;
  level_req_t last_lvl_req;
  oid_delete_row_t last_del_row;
  rec_beat_t last_rec_beat;
  delta_t last_dlt_delta;

  assign server_valid = {server_lvl_valid, server_del_valid, server_rec_valid, server_dlt_valid};
  assign server_fire = server_valid
      & {server_lvl_ready, server_del_ready, server_rec_ready, server_dlt_ready};
  assign context_ready = {lvl_ready, del_ready, rec_ready, dlt_ready};
  assign context_fire = {lvl_valid, del_valid, rec_valid, dlt_valid} & context_ready;

  always_ff @(posedge clk) begin
    last_lvl_req   <= server_lvl_req;
    last_del_row   <= server_del_row;
    last_rec_beat  <= server_rec_beat;
    last_dlt_delta <= server_dlt_delta;
  end

  assign stable_data = {
    server_lvl_req == last_lvl_req,
    server_del_row == last_del_row,
    server_rec_beat == last_rec_beat,
    server_dlt_delta == last_dlt_delta
  };

  assert property (@(posedge clk) !rst_n |-> server_valid == '0 && context_ready == '0);

  for (genvar p = 0; p < 4; p++) begin : g_share
    // The context's ready is its skid's registered room, so a skid of one
    // entry still takes a beat every cycle
    assert property (@(posedge clk) disable iff (!rst_n) context_ready[p] == !share_full[p]);

    // A head is shown whenever one waits, a shown head stays with its data
    // until taken, and it goes next after the other context's turn
    assert property (@(posedge clk) disable iff (!rst_n) share_valid[p] |-> server_valid[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        share_sent[p] |-> share_grant[p] && server_fire[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        share_grant[p] && !server_fire[p] |=> share_grant[p] && stable_data[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        share_valid[p] && server_fire[p] && !share_grant[p] |=> share_grant[p]);
  end

  // Every entry the context hands over reaches its server once, in order and
  // unchanged, and the context is idle in the shares exactly when none is
  // left. Its response waits for that, so that nothing of its sweep is still
  // on the way when update sends the next record or delta of the instrument.
  level_req_t      kept_lvl[$];
  oid_delete_row_t kept_del[$];
  rec_beat_t       kept_rec[$];
  delta_t          kept_dlt[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_lvl.delete();
      kept_del.delete();
      kept_rec.delete();
      kept_dlt.delete();
    end else begin
      a_share_idle :
      assert (shares_idle == (kept_lvl.size() == 0 && kept_del.size() == 0
          && kept_rec.size() == 0 && kept_dlt.size() == 0))
      else
        $error(
            "context %0d idle in the shares is %0d, with %0d, %0d, %0d and %0d kept",
            CONTEXT,
            shares_idle,
            kept_lvl.size(),
            kept_del.size(),
            kept_rec.size(),
            kept_dlt.size()
        );

      if (share_sent[3]) begin
        a_share_lvl :
        assert (kept_lvl.size() != 0 && kept_lvl[0] == server_lvl_req)
        else $error("context %0d level request reached the server out of order", CONTEXT);
        if (kept_lvl.size() != 0) void'(kept_lvl.pop_front());
      end
      if (share_sent[2]) begin
        a_share_del :
        assert (kept_del.size() != 0 && kept_del[0] == server_del_row)
        else $error("context %0d delete row reached the server out of order", CONTEXT);
        if (kept_del.size() != 0) void'(kept_del.pop_front());
      end
      if (share_sent[1]) begin
        a_share_rec :
        assert (kept_rec.size() != 0 && kept_rec[0] == server_rec_beat)
        else $error("context %0d record beat reached the server out of order", CONTEXT);
        if (kept_rec.size() != 0) void'(kept_rec.pop_front());
      end
      if (share_sent[0]) begin
        a_share_dlt :
        assert (kept_dlt.size() != 0 && kept_dlt[0] == server_dlt_delta)
        else $error("context %0d delta reached the server out of order", CONTEXT);
        if (kept_dlt.size() != 0) void'(kept_dlt.pop_front());
      end

      if (rsp_valid && !$past(rsp_valid)) begin
        a_share_answer :
        assert (kept_lvl.size() == 0 && kept_del.size() == 0 && kept_rec.size() == 0
            && kept_dlt.size() == 0)
        else $error("context %0d answered with entries still in the shares", CONTEXT);
      end

      if (context_fire[3]) kept_lvl.push_back(lvl_req);
      if (context_fire[2]) kept_del.push_back(del_row);
      if (context_fire[1]) kept_rec.push_back(rec_beat);
      if (context_fire[0]) kept_dlt.push_back(dlt_delta);
    end
  end

  // Progress: a busy context that waits on no port does something within
  // PROGRESS_BOUND cycles
  assign progress = bkt_valid && bkt_ready || lvl_valid && lvl_ready || lvl_rsp_valid
      || del_valid && del_ready || rec_valid && rec_ready || dlt_valid && dlt_ready || rsp_valid
      || share_sent != '0;
  assign waiting = bkt_valid && !bkt_ready || lvl_valid && !lvl_ready || expect_valid
      || del_valid && !del_ready || rec_valid && !rec_ready || dlt_valid && !dlt_ready
      || share_wait != '0 || share_drain;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy || progress || waiting) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) quiet_cycles < PROGRESS_BOUND);

  // Step time. A cycle of a pending command is the context's own when no
  // level request of the context is unanswered and no port refuses it. Every
  // handshake or answer starts a new step, and at most STEP_LIMIT own cycles
  // pass before the next one. The walk proof makes the same count.
  logic        step_pending;
  logic        step_refused;
  logic        step_event;
  logic        step_own;
  int unsigned step_cycles;

  assign step_pending = busy && !cmd_ready && !rsp_valid;
  assign step_refused = bkt_valid && !bkt_ready || lvl_valid && !lvl_ready
      || del_valid && !del_ready || rec_valid && !rec_ready || dlt_valid && !dlt_ready
      || share_wait != '0 || share_drain;
  assign step_event = bkt_valid && bkt_ready || bkt_rsp_valid || lvl_valid && lvl_ready
      || lvl_rsp_valid || del_valid && del_ready || rec_valid && rec_ready
      || dlt_valid && dlt_ready || share_sent != '0;
  assign step_own = step_pending && !expect_valid && !step_refused;

  always_ff @(posedge clk) begin
    if (!rst_n || !step_pending || step_event) begin
      step_cycles <= 0;
    end else if (step_own) begin
      step_cycles <= step_cycles + 1;
    end
  end

  a_step_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_own && !step_event |-> step_cycles < STEP_LIMIT)
  else $error("walk step took %0d own cycles, limit %0d", step_cycles + 1, STEP_LIMIT);

  // Own time. A command may spend OWN_START own cycles, and OWN_BUCKET more
  // for every bucket read answer and OWN_LEVEL for every level answer.
  int own_credit;
  int own_credit_after;

  assign own_credit_after = own_credit - (step_own ? 1 : 0) + (bkt_rsp_valid ? OWN_BUCKET : 0)
      + (lvl_rsp_valid ? OWN_LEVEL : 0);

  always_ff @(posedge clk) begin
    if (!rst_n || !step_pending) begin
      own_credit <= OWN_START;
    end else begin
      own_credit <= own_credit_after;
    end
  end

  a_own_time :
  assert property (@(posedge clk) disable iff (!rst_n) step_pending |-> own_credit_after >= 0)
  else $error("walk command ran out of own cycles");

  // Response time. RESPONSE_LIMIT covers a sweep of at most one level of
  // CHAIN_LIMIT buckets, with level answers inside an earlier, narrower
  // window and every port wait inside its stall limit. It came from a proof
  // that is no longer run, so this check stands on simulation alone. Each
  // further bucket read adds BUCKET_TIME and each further level LEVEL_TIME.
  // Cycles in which a port wait runs past its limit, or a level answer is
  // later than the window allows, are not counted.
  int unsigned       cycle;
  int unsigned       level_taken    [$];
  level_op_e         level_ops      [$];
  int unsigned       port_wait      [5];
  logic        [4:0] waiting_now;
  int unsigned       wait_limit     [5];
  logic              stall_over;
  logic              answer_late;
  int unsigned       bucket_reads;
  int unsigned       levels_entered;
  int unsigned       response_age;
  int unsigned       response_bound;
  logic              pending;
  // Read by the unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic              checked;
  /* verilator lint_on UNUSEDSIGNAL */

  assign waiting_now = {
    bkt_valid && !bkt_ready,
    lvl_valid && !lvl_ready || share_wait[3],
    del_valid && !del_ready || share_wait[2],
    rec_valid && !rec_ready || share_wait[1],
    dlt_valid && !dlt_ready || share_wait[0]
  };

  always_comb begin
    wait_limit[4] = (bkt_req.op == BW_READ) ? READ_STALL : WRITE_STALL;
    wait_limit[3] = PORT_STALL;
    wait_limit[2] = PORT_STALL;
    wait_limit[1] = RECORD_STALL;
    wait_limit[0] = PORT_STALL;
  end

  always_comb begin
    stall_over = 1'b0;
    for (int p = 0; p < 5; p++) begin
      if (waiting_now[p] && port_wait[p] >= wait_limit[p]) begin
        stall_over = 1'b1;
      end
    end
  end

  always_comb begin
    answer_late = 1'b0;
    if (level_taken.size() != 0) begin
      answer_late = !lvl_rsp_valid && cycle - level_taken[0]
          >= ((level_ops[0] inside {LVL_NEXT, LVL_DELETE}) ? LONG_MAX : SHORT_MAX);
    end
  end

  always_comb begin
    response_bound = RESPONSE_LIMIT + LEVEL_TIME * ((levels_entered > 1) ? levels_entered - 1 : 0)
        + BUCKET_TIME * ((bucket_reads > CHAIN_LIMIT) ? bucket_reads - CHAIN_LIMIT : 0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      level_taken.delete();
      level_ops.delete();
      bucket_reads <= 0;
      levels_entered <= 0;
      response_age <= 0;
      pending <= 1'b0;
      for (int p = 0; p < 5; p++) begin
        port_wait[p] <= 0;
      end
    end else begin
      cycle <= cycle + 1;
      for (int p = 0; p < 5; p++) begin
        port_wait[p] <= waiting_now[p] ? port_wait[p] + 1 : 0;
      end

      // Level answers in order, timed from the level server's handshake
      if (lvl_sent) begin
        level_taken.push_back(cycle);
        level_ops.push_back(lvl_req.op);
      end
      if (lvl_rsp_valid && level_taken.size() != 0) begin
        void'(level_taken.pop_front());
        void'(level_ops.pop_front());
      end

      if (cmd_valid && cmd_ready) begin
        pending <= 1'b1;
        bucket_reads <= 0;
        levels_entered <= 0;
        response_age <= 0;
      end else if (pending) begin
        if (bkt_read_fire) begin
          bucket_reads <= bucket_reads + 1;
        end
        if (level_enter) begin
          levels_entered <= levels_entered + 1;
        end
        if (!stall_over && !answer_late) begin
          response_age <= response_age + 1;
        end
      end
      if (rsp_valid) begin
        pending <= 1'b0;
      end
    end
  end

  // Pulses once for every command answered, so a test can count them
  assign checked = pending && rsp_valid;

  a_response_time :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> response_age < response_bound)
  else $error("command pending for %0d counted cycles, bound %0d", response_age, response_bound);

endmodule

bind ldw_walk ldw_walk_checker #(
    .CONTEXT(0)
) u_walk_checker0 (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd0.cmd_valid),
    .cmd_ready(cmd0.cmd_ready),
    .rsp_valid(cmd0.rsp_valid),
    .rsp_ready(cmd0.rsp_ready),
    .rsp(cmd0.rsp),
    .busy(u_context0.busy),
    .dry(u_context0.command.dry),
    .bkt_valid(bkt0.req_valid),
    .bkt_ready(bkt0.req_ready),
    .bkt_req(bkt0.req),
    .bkt_rsp_valid(bkt0.rsp_valid),
    .level_enter(u_context0.u_front.enter),
    .lvl_valid(lvl_ctx0.req_valid),
    .lvl_ready(lvl_ctx0.req_ready),
    .lvl_req(lvl_ctx0.req),
    .lvl_rsp_valid(u_context0.u_ports.answer_valid),
    .lvl_rsp_ready(lvl_ctx0.rsp_ready),
    .expect_valid(u_context0.u_ports.expect_valid),
    .del_valid(del_ctx0.valid),
    .del_ready(del_ctx0.ready),
    .del_row(del_ctx0.row),
    .rec_valid(rec_ctx0.valid),
    .rec_ready(rec_ctx0.ready),
    .rec_beat(rec_ctx0.beat),
    .dlt_valid(dlt_ctx0.valid),
    .dlt_ready(dlt_ctx0.ready),
    .dlt_delta(dlt_ctx0.delta),
    .token_valid(u_context0.token_valid),
    .token_count(u_context0.token_count),
    .drained(u_context0.drained),
    .local_drained(u_context0.local_drained),
    .shares_idle(shares_idle[0]),
    .share_valid({
      u_shares.u_lvl_share.head_valid[0],
      u_shares.u_del_share.head_valid[0],
      u_shares.u_rec_share.head_valid[0],
      u_shares.u_dlt_share.head_valid[0]
    }),
    .share_ready({
      u_shares.u_lvl_share.head_ready[0],
      u_shares.u_del_share.head_ready[0],
      u_shares.u_rec_share.head_ready[0],
      u_shares.u_dlt_share.head_ready[0]
    }),
    .share_full({
      u_shares.u_lvl_share.skid_count[0] == 2'd2,
      u_shares.u_del_share.skid_count[0] == 2'd2,
      u_shares.u_rec_share.skid_count[0] == 2'd2,
      u_shares.u_dlt_share.skid_count[0] == 2'd2
    }),
    .share_grant({
      u_shares.u_lvl_share.grant_onehot[0],
      u_shares.u_del_share.grant_onehot[0],
      u_shares.u_rec_share.grant_onehot[0],
      u_shares.u_dlt_share.grant_onehot[0]
    }),
    .server_lvl_valid(lvl.req_valid),
    .server_lvl_ready(lvl.req_ready),
    .server_lvl_req(lvl.req),
    .server_del_valid(del.valid),
    .server_del_ready(del.ready),
    .server_del_row(del.row),
    .server_rec_valid(rec.valid),
    .server_rec_ready(rec.ready),
    .server_rec_beat(rec.beat),
    .server_dlt_valid(dlt.valid),
    .server_dlt_ready(dlt.ready),
    .server_dlt_delta(dlt.delta)
);

bind ldw_walk ldw_walk_checker #(
    .CONTEXT(1)
) u_walk_checker1 (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_valid(cmd1.cmd_valid),
    .cmd_ready(cmd1.cmd_ready),
    .rsp_valid(cmd1.rsp_valid),
    .rsp_ready(cmd1.rsp_ready),
    .rsp(cmd1.rsp),
    .busy(u_context1.busy),
    .dry(u_context1.command.dry),
    .bkt_valid(bkt1.req_valid),
    .bkt_ready(bkt1.req_ready),
    .bkt_req(bkt1.req),
    .bkt_rsp_valid(bkt1.rsp_valid),
    .level_enter(u_context1.u_front.enter),
    .lvl_valid(lvl_ctx1.req_valid),
    .lvl_ready(lvl_ctx1.req_ready),
    .lvl_req(lvl_ctx1.req),
    .lvl_rsp_valid(u_context1.u_ports.answer_valid),
    .lvl_rsp_ready(lvl_ctx1.rsp_ready),
    .expect_valid(u_context1.u_ports.expect_valid),
    .del_valid(del_ctx1.valid),
    .del_ready(del_ctx1.ready),
    .del_row(del_ctx1.row),
    .rec_valid(rec_ctx1.valid),
    .rec_ready(rec_ctx1.ready),
    .rec_beat(rec_ctx1.beat),
    .dlt_valid(dlt_ctx1.valid),
    .dlt_ready(dlt_ctx1.ready),
    .dlt_delta(dlt_ctx1.delta),
    .token_valid(u_context1.token_valid),
    .token_count(u_context1.token_count),
    .drained(u_context1.drained),
    .local_drained(u_context1.local_drained),
    .shares_idle(shares_idle[1]),
    .share_valid({
      u_shares.u_lvl_share.head_valid[1],
      u_shares.u_del_share.head_valid[1],
      u_shares.u_rec_share.head_valid[1],
      u_shares.u_dlt_share.head_valid[1]
    }),
    .share_ready({
      u_shares.u_lvl_share.head_ready[1],
      u_shares.u_del_share.head_ready[1],
      u_shares.u_rec_share.head_ready[1],
      u_shares.u_dlt_share.head_ready[1]
    }),
    .share_full({
      u_shares.u_lvl_share.skid_count[1] == 2'd2,
      u_shares.u_del_share.skid_count[1] == 2'd2,
      u_shares.u_rec_share.skid_count[1] == 2'd2,
      u_shares.u_dlt_share.skid_count[1] == 2'd2
    }),
    .share_grant({
      u_shares.u_lvl_share.grant_onehot[1],
      u_shares.u_del_share.grant_onehot[1],
      u_shares.u_rec_share.grant_onehot[1],
      u_shares.u_dlt_share.grant_onehot[1]
    }),
    .server_lvl_valid(lvl.req_valid),
    .server_lvl_ready(lvl.req_ready),
    .server_lvl_req(lvl.req),
    .server_del_valid(del.valid),
    .server_del_ready(del.ready),
    .server_del_row(del.row),
    .server_rec_valid(rec.valid),
    .server_rec_ready(rec.ready),
    .server_rec_beat(rec.beat),
    .server_dlt_valid(dlt.valid),
    .server_dlt_ready(dlt.ready),
    .server_dlt_delta(dlt.delta)
);

