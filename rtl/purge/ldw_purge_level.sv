// Purge worker. A level that may hold covered orders, or may be compacted, is
// taken under its instrument's hazard, re-read and walked bucket by bucket to
// remove covered orders, unlink all-hole buckets and merge neighbours. The
// level is then rewritten or deleted and the instrument released. The chain
// of a deleted level is freed only once the delete is answered LVL_OK, and on
// any other answer the level is rewritten to name the buckets it still has.
// A recovery pass also deletes levels whose body was lost and has the level
// server mark records whose identity was lost. A level whose chain an
// ordinary pass cuts is held until the recovery of its instrument, which
// deletes it as usual or, if it already left the book, releases its record.
module ldw_purge_level
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        head_valid,
    input  scan_entry_t head,
    output logic        head_pop,

    input filter_t      filters     [FILTER_COUNT],
    input filter_mask_t joined,
    input filter_age_t  older,
    input filter_mask_t recovery,
    input logic         compact,
    input logic         may_merge,
    input epoch_t       active_epoch,

    output logic         idle,
    output logic         level_quiet,
    output logic         level_done,
    output level_t       level_done_index,
    output filter_mask_t level_done_mask,

    output logic   grant_req,
    output instr_t grant_instrument,
    input  logic   grant,
    output logic   release_valid,

    output logic       lvl_req_valid,
    input  logic       lvl_req_ready,
    output level_req_t lvl_req,
    input  logic       lvl_rsp_valid,
    input  level_rsp_t lvl_rsp,

    ldw_bucket_if.client  bkt,
    ldw_oid_if.client     oid,
    ldw_oid_del_if.client del,
    ldw_dlt_if.producer   dlt,

    output logic      rec_valid,
    input  logic      rec_ready,
    output rec_beat_t rec_beat,

    output logic                     lost_valid,
    output logic [CHAIN_COUNT_W-1:0] lost_buckets,
    output logic [LEVEL_COUNT_W-1:0] lost_orders
);

  localparam int OUT_W = 3;

  typedef enum logic [3:0] {
    S_IDLE,
    S_GRANT,
    S_READ_LEVEL,
    S_WAIT_LEVEL,
    S_READ_BUCKET,
    S_WAIT_BUCKET,
    S_CLASSIFY,
    S_PLAN,
    S_APPLY,
    S_TOTALS,
    S_LEVEL,
    S_DRAIN,
    S_MARK,
    S_MARK_WAIT
  } state_e;

  state_e                                         state;

  // Level under work
  level_t                                         level_index;
  filter_mask_t                                   level_mask;
  instr_t                                         level_instrument;
  logic                                           level_compact;
  logic                                           level_purge;
  logic                                           level_recovery;
  logic                                           level_body;
  logic                                           level_held;
  logic                                           level_release;
  filter_mask_t                                   level_hit;
  level_rec_t                                     record;

  // Bucket under work
  bucket_t                                        current;
  bucket_word_t                                   word;
  slot_mask_t                                     damaged;
  slot_mask_t                                     attr_bad;
  logic                                           link_bad;
  slot_mask_t                                     covered;
  slot_mask_t                                     slot_hit;
  logic         [   SLOT_COUNT-1:0][FILTER_W-1:0] slot_filter;
  logic         [   SLOT_COUNT-1:0][FILTER_W-1:0] cover_filter;
  bucket_plan_t                                   plan_d;
  bucket_plan_t                                   plan;

  // Chain so far
  logic                                           prev_valid;
  bucket_t                                        prev;
  bucket_link_t                                   prev_link;
  slot_mask_t                                     prev_live;
  logic                                           more;
  bucket_t                                        next;
  bucket_t                                        head_new;
  bucket_t                                        tail_new;
  slot_mask_t                                     tail_free_new;
  logic         [CHAIN_COUNT_W-1:0]               bucket_count;
  logic         [CHAIN_COUNT_W-1:0]               reached;
  logic                                           changed;
  logic                                           chain_cut;
  epoch_t                                         delta_epoch;

  // Hand-off progress
  logic         [              1:0]               bkt_sent;
  logic         [        OUT_W-1:0]               bkt_outstanding;
  logic         [        OUT_W-1:0]               lvl_outstanding;
  logic         [        OUT_W-1:0]               oid_outstanding;

  logic                                           purge_need;
  logic                                           compact_need;
  logic                                           body_need;
  logic                                           mark_need;
  logic                                           release_need;
  logic                                           recovery_need;
  filter_mask_t                                   head_hit;
  filter_mask_t                                   head_mask;
  epoch_t                                         head_epoch;
  epoch_t                                         level_epoch;
  logic         [              1:0]               bkt_ops;
  logic                                           apply_done;
  logic                                           level_finish;
  logic                                           drained;
  logic                                           bkt_fire;
  logic                                           free_valid;
  logic                                           lvl_fire;
  logic                                           oid_fire;
  logic                                           body_lost;

  assign head_hit = head.hit;

  // Scan head decision. A mass-cancel pass that loses orders only to damaged
  // status words sends no record, so its delta takes the epoch of the oldest
  // filter that brought the level in. A faulted read is acted on only in a
  // recovery pass: a lost body by the recovery that covers its owner, and a
  // lost identity by any recovery, because the owner is unknown. A held
  // record that has left the book is released by the recovery of its owner,
  // whether or not its body decodes.
  always_comb begin
    filter_mask_t applies;
    head_mask = head.mask & joined;
    applies = head_mask & head_hit;
    recovery_need = (applies & recovery) != '0;
    purge_need = applies != '0 && head.record.valid && !head.fault;
    body_need = recovery_need && head.record.valid && head.fault;
    mark_need = (head_mask & recovery) != '0 && !head.record.valid && head.fault && !head.held;
    release_need = recovery_need && head.held && !head.record.valid;
    head_epoch = '0;
    for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
      if (applies[f] && (applies & older[f]) == '0) head_epoch = filters[f].epoch;
    end
    compact_need = compact && may_merge && head.record.valid && !head.fault
        && head.record.bucket_count > 1
        && head.record.order_count <= {head.record.bucket_count - 1'b1, 2'b00};
  end

  assign idle = state == S_IDLE;
  assign level_quiet = !lvl_req_valid && lvl_outstanding == '0;
  assign head_pop = idle && head_valid;

  assign drained = state == S_DRAIN && bkt_outstanding == '0 && lvl_outstanding == '0
      && oid_outstanding == '0;

  always_comb begin
    level_done = 1'b0;
    level_done_index = level_index;
    level_done_mask = level_mask;
    if (idle && head_valid && !purge_need && !compact_need && !body_need && !mark_need
        && !release_need) begin
      level_done = 1'b1;
      level_done_index = head.index;
      level_done_mask = head_mask;
    end else if (drained || (state == S_MARK_WAIT && lvl_rsp_valid)) begin
      level_done = 1'b1;
    end
  end

  // The release is taken from the drain alone, not from level_done, to keep
  // the scan head's decision off the hazard port
  assign release_valid = drained;
  assign grant_req = state == S_GRANT;
  assign grant_instrument = level_instrument;

  ldw_purge_plan u_plan (
      .filters      (filters),
      .older        (older),
      .level_mask   (level_mask),
      .level_hit    (level_hit),
      .level_compact(level_compact),
      .tail         (record.tail),
      .current      (current),
      .word         (word),
      .damaged      (damaged),
      .attr_bad     (attr_bad),
      .link_bad     (link_bad),
      .covered      (covered),
      .cover_filter (cover_filter),
      .prev_valid   (prev_valid),
      .prev         (prev),
      .prev_link    (prev_link),
      .prev_live    (prev_live),
      .slot_hit     (slot_hit),
      .slot_filter  (slot_filter),
      .plan         (plan_d)
  );

  // Worker state
  assign lvl_fire = lvl_req_valid && lvl_req_ready;
  assign oid_fire = oid.req_valid && oid.req_ready;

  // A body that does not decode under a known owner, met in a recovery pass.
  // Its chain cannot be walked, so the level goes straight to its delete and
  // the counts in the answer are taken as lost.
  assign body_lost = level_recovery && lvl_rsp.status == LVL_FAULT && lvl_rsp.record.valid
      && lvl_rsp.record.instrument == level_instrument;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      bkt_outstanding <= '0;
      lvl_outstanding <= '0;
      oid_outstanding <= '0;
    end else begin
      bkt_outstanding <= bkt_outstanding + OUT_W'(bkt_fire) - OUT_W'(bkt.rsp_valid);
      lvl_outstanding <= lvl_outstanding + OUT_W'(lvl_fire) - OUT_W'(lvl_rsp_valid);
      oid_outstanding <= oid_outstanding + OUT_W'(oid_fire) - OUT_W'(oid.rsp_valid);

      unique case (state)
        S_IDLE: begin
          if (head_valid && (mark_need || release_need)) begin
            state <= S_MARK;
          end else if (head_valid && (purge_need || compact_need || body_need)) begin
            state <= S_GRANT;
          end
        end
        S_GRANT: begin
          if (grant) state <= S_READ_LEVEL;
        end
        S_READ_LEVEL: begin
          if (lvl_fire) state <= S_WAIT_LEVEL;
        end
        S_WAIT_LEVEL: begin
          if (lvl_rsp_valid) begin
            if (lvl_rsp.status == LVL_OK && lvl_rsp.record.valid
                && lvl_rsp.record.instrument == level_instrument) begin
              state <= (lvl_rsp.record.bucket_count == '0) ? S_TOTALS : S_READ_BUCKET;
            end else if (body_lost) begin
              state <= S_TOTALS;
            end else begin
              state <= S_DRAIN;
            end
          end
        end
        S_READ_BUCKET: begin
          if (bkt_fire) state <= S_WAIT_BUCKET;
        end
        S_WAIT_BUCKET: begin
          if (bkt.rsp_valid) state <= S_CLASSIFY;
        end
        S_CLASSIFY: state <= S_PLAN;
        S_PLAN: state <= S_APPLY;
        S_APPLY: begin
          if (apply_done) state <= more ? S_READ_BUCKET : S_TOTALS;
        end
        S_TOTALS: begin
          state <= S_LEVEL;
        end
        S_LEVEL: begin
          if (level_finish) state <= S_DRAIN;
        end
        S_DRAIN: begin
          if (level_done) state <= S_IDLE;
        end
        S_MARK: begin
          if (lvl_fire) state <= S_MARK_WAIT;
        end
        S_MARK_WAIT: begin
          if (lvl_rsp_valid) state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // Level capture
  always_ff @(posedge clk) begin
    if (idle && head_valid) begin
      level_index <= head.index;
      level_mask <= head_mask;
      level_instrument <= head.record.instrument;
      level_compact <= compact_need;
      level_purge <= purge_need;
      level_recovery <= recovery_need;
      level_hit <= head_hit;
      level_epoch <= head_epoch;
      level_release <= release_need;
    end
    if (state == S_WAIT_LEVEL && lvl_rsp_valid) begin
      level_body <= body_lost;
      level_held <= lvl_rsp.held;
    end
    if (state == S_WAIT_LEVEL && lvl_rsp_valid) begin
      record  <= lvl_rsp.record;
      current <= lvl_rsp.record.head;
    end else if (state == S_APPLY && apply_done) begin
      current <= next;
    end
    if (state == S_WAIT_BUCKET && bkt.rsp_valid) begin
      word <= bkt.rsp.word;
      damaged <= bkt.rsp.uncorrectable.status;
      attr_bad <= bkt.rsp.uncorrectable.attr;
      link_bad <= bkt.rsp.uncorrectable.link;
    end
    if (state == S_CLASSIFY) begin
      covered <= slot_hit;
      cover_filter <= slot_filter;
    end
    if (state == S_PLAN) begin
      plan <= plan_d;
    end
  end

  // Chain bookkeeping
  always_ff @(posedge clk) begin
    if (state == S_WAIT_LEVEL && lvl_rsp_valid) begin
      prev_valid <= 1'b0;
      prev_live <= '0;
      head_new <= lvl_rsp.record.head;
      tail_new <= lvl_rsp.record.tail;
      tail_free_new <= lvl_rsp.record.tail_free;
      bucket_count <= '0;
      reached <= '0;
      changed <= 1'b0;
      chain_cut <= body_lost;
      delta_epoch <= level_epoch;
    end else if (state == S_PLAN) begin
      more <= !link_bad && word.link.has_next && !plan_d.is_tail;
      next <= word.link.next;
      chain_cut <= chain_cut || link_bad;
      reached <= reached + 1'b1;
      if (plan_d.record_count != '0) delta_epoch <= filters[plan_d.last_filter].epoch;
      if (plan_d.action != ACT_KEEP) changed <= 1'b1;
      unique case (plan_d.action)
        ACT_UNLINK: begin
          if (prev_valid) begin
            prev_link <= plan_d.prev_link;
          end else begin
            head_new <= word.link.next;
          end
        end
        ACT_MERGE: begin
          prev_link <= plan_d.prev_link;
          prev_live <= prev_live | plan_d.move_mask;
          if (plan_d.is_tail) begin
            tail_new <= prev;
            tail_free_new <= ~(prev_live | plan_d.move_mask);
            changed <= 1'b1;
          end
        end
        default: begin
          prev_valid <= 1'b1;
          prev <= current;
          prev_link <= word.link;
          prev_live <= plan_d.live;
          bucket_count <= bucket_count + 1'b1;
          if (plan_d.is_tail) begin
            tail_new <= current;
            tail_free_new <= ~plan_d.live;
          end
        end
      endcase
    end else if (state == S_TOTALS && !level_purge) begin
      // A compaction pass has no snapshot, so its delta takes the active
      // epoch here, one cycle before the delta is offered, and keeps it while
      // the delta port stalls.
      delta_epoch <= active_epoch;
    end
  end


  // Hand-offs of the bucket under work
  ldw_purge_apply u_apply (
      .clk             (clk),
      .planning        (state == S_PLAN),
      .applying        (state == S_APPLY),
      .plan            (plan),
      .word            (word),
      .cover_filter    (cover_filter),
      .filters         (filters),
      .record          (record),
      .level_instrument(level_instrument),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_beat        (rec_beat),
      .del             (del),
      .oid             (oid),
      .bkt_fire        (bkt_fire),
      .bkt_sent        (bkt_sent),
      .bkt_ops         (bkt_ops),
      .apply_done      (apply_done)
  );

  // Bucket port
  ldw_purge_bucket_req #(
      .OUT_W(OUT_W)
  ) u_bucket_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .reading         (state == S_READ_BUCKET),
      .applying        (state == S_APPLY),
      .finishing       (state == S_LEVEL),
      .bkt_outstanding (bkt_outstanding),
      .level_instrument(level_instrument),
      .level_index     (level_index),
      .current         (current),
      .plan            (plan),
      .word            (word),
      .bkt_sent        (bkt_sent),
      .bkt_ops         (bkt_ops),
      .free_valid      (free_valid),
      .head_new        (head_new),
      .tail_new        (tail_new),
      .bucket_count    (bucket_count),
      .bkt_fire        (bkt_fire),
      .bkt             (bkt)
  );

  // Level record, delta and loss counts
  ldw_purge_writeback u_writeback (
      .clk             (clk),
      .rst_n           (rst_n),
      .level_read      (state == S_READ_LEVEL),
      .marking         (state == S_MARK),
      .releasing       (level_release),
      .retry           (level_recovery),
      .body_lost       (level_body),
      .held            (level_held),
      .level_wait      (state == S_WAIT_LEVEL),
      .totals          (state == S_TOTALS),
      .finishing       (state == S_LEVEL),
      .level_index     (level_index),
      .level_instrument(level_instrument),
      .record          (record),
      .plan            (plan),
      .apply_done      (apply_done),
      .head_new        (head_new),
      .tail_new        (tail_new),
      .tail_free_new   (tail_free_new),
      .bucket_count    (bucket_count),
      .reached         (reached),
      .changed         (changed),
      .chain_cut       (chain_cut),
      .delta_epoch     (delta_epoch),
      .lvl_req_valid   (lvl_req_valid),
      .lvl_req_ready   (lvl_req_ready),
      .lvl_req         (lvl_req),
      .lvl_rsp_valid   (lvl_rsp_valid),
      .lvl_rsp_status  (lvl_rsp.status),
      .bkt_fire        (bkt_fire),
      .free_valid      (free_valid),
      .dlt             (dlt),
      .level_finish    (level_finish),
      .lost_valid      (lost_valid),
      .lost_buckets    (lost_buckets),
      .lost_orders     (lost_orders)
  );

  // Only the payload of a level re-read and of a bucket read is used
  logic unused_rsp;
  assign unused_rsp = ^{lvl_rsp.tag, lvl_rsp.level, lvl_rsp.price, lvl_rsp.anchor, lvl_rsp.low,
      lvl_rsp.high, bkt.rsp.tag, bkt.rsp.status, bkt.rsp.bucket, bkt.rsp.slot,
      bkt.rsp.corrected, oid.rsp, plan.live, plan.last_filter,
      plan.is_tail};

endmodule
