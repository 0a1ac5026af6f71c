// Types of the message executor, and the helpers its contexts and ports use
package ldw_update_pkg;
  import ldw_pkg::*;

  // The helpers take whole records and words and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Target check purpose
  typedef enum logic [1:0] {
    PURPOSE_CANCEL    = 2'd0,
    PURPOSE_MODIFY    = 2'd1,
    PURPOSE_DUPLICATE = 2'd2
  } purpose_e;

  typedef struct packed {
    logic  found;
    slot_t slot;
  } slot_pick_t;

  // Step engine states
  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PROBE,
    ST_TARGET_LOOKUP,
    ST_TARGET_READ,
    ST_TARGET_LEVEL,
    ST_CHECK_LEVEL,
    ST_CHECK_BUCKET,
    ST_COVERED,
    ST_CROSS_PROBE,
    ST_CLEAR,
    ST_ACK,
    ST_WALK,
    ST_MOVE_OUT,
    ST_REST_LOOKUP,
    ST_REST_CREATE,
    ST_REST_PLACE,
    ST_REANCHOR_RANGE,
    ST_REANCHOR_SET,
    ST_HELD_CHECK,
    ST_FINISH,
    ST_RELEASE
  } state_e;

  // Server operations as a context keeps them, without the tag
  typedef struct packed {
    oid_op_e   op;
    instr_t    instrument;
    order_id_t order_id;
    handle_t   handle;
  } oid_cmd_t;

  typedef struct packed {
    level_op_e  op;
    instr_t     instrument;
    side_e      side;
    price_t     price;
    level_t     level;
    level_rec_t record;
  } level_cmd_t;

  // A bucket operation of the executor writes at most one slot
  typedef struct packed {
    bucket_op_e               op;
    instr_t                   instrument;
    bucket_t                  bucket;
    slot_t                    slot;
    logic                     write_status;
    slot_attr_t               attr;
    slot_status_t             status;
    level_t                   level;
    logic                     prev_valid;
    bucket_t                  prev;
    bucket_t                  tail;
    logic [CHAIN_COUNT_W-1:0] count;
  } bucket_cmd_t;

  // Everything one phase of a context asks for
  typedef struct packed {
    logic             oid_valid;
    oid_cmd_t         oid;
    logic             lvl_valid;
    level_cmd_t       lvl;
    logic             lvl_next_valid;
    level_cmd_t       lvl_next;
    logic             bkt_valid;
    bucket_cmd_t      bkt;
    logic             free_valid;
    chain_t           free;
    logic             walk;
    logic             rec_valid;
    rec_beat_t        rec;
    logic             dlt_valid;
    delta_t           dlt;
    logic             dlt_next_valid;
    delta_t           dlt_next;
    logic             reanchor_valid;
    reanchor_result_e reanchor_result;
  } phase_t;

  // Message state of one context, apart from its token
  typedef struct packed {
    purpose_e   purpose;
    side_e      order_side;
    qty_t       quantity;
    logic       probe_insert;
    logic       owns_entry;
    handle_t    entry_handle;
    logic       acked;
    logic       resting;
    logic       moved_out;
    logic       dry;
    logic       cross_probe;
    logic       walked;
    logic       fault_sent;
    reject_e    check_code;
    logic       held_valid;
    delta_t     held_delta;
    logic       target_pending;
    price_t     best_price;
    level_t     best_level;
    level_t     own_level;
    logic       own_second;
    logic       created;
    logic       placed_alloc;
    handle_t    target_handle;
    slot_attr_t target_attr;
    qty_t       target_quantity;
    level_t     target_level;
    level_rec_t target_rec;
    bucket_t    victim_bucket;
  } order_t;

  // Response fields that a later step reads
  typedef struct packed {
    oid_status_e status;
    handle_t     handle;
  } oid_kept_t;

  typedef struct packed {
    level_status_e status;
    level_t        level;
    level_rec_t    record;
    price_t        price;
    price_t        low;
    price_t        high;
  } level_first_t;

  typedef struct packed {
    level_status_e status;
    level_t        level;
    level_rec_t    record;
    price_t        anchor;
  } level_second_t;

  typedef struct packed {
    bucket_status_e status;
    bucket_t        bucket;
    slot_t          slot;
    level_t         link_level;
    logic           has_next;
    bucket_t        next;
    logic           found;
    slot_t          pick;
    slot_attr_t     attr;
    slot_status_t   slot_status;
  } bucket_kept_t;

  typedef struct packed {
    qty_t remaining;
    logic aggressor_ended;
    logic fillable;
  } walk_kept_t;

  typedef struct packed {
    oid_kept_t     oid;
    level_first_t  first;
    level_second_t second;
    bucket_kept_t  bucket;
    walk_kept_t    walk;
  } kept_t;

  // What the engine reads of one context
  typedef struct packed {
    state_e state;
    token_t tok;
    order_t order;
    kept_t  kept;
    logic   fault_seen;
  } context_t;

  // What still holds a context's phase open. Quiet means the context is busy
  // and every request of its phase has been taken.
  typedef struct packed {
    logic       quiet;
    logic       oid_wait;
    logic [1:0] lvl_wait;
    logic       bkt_wait;
    logic       free_wait;
    logic       free_valid;
    logic       walk_wait;
    logic       rec_valid;
    logic       dlt_valid;
    logic       reanchor_valid;
  } pending_t;

  // Oldest live slot in the bucket's time order (position 0 is the oldest)
  function automatic slot_pick_t oldest_live(bucket_word_t word);
    slot_pick_t pick;
    pick = '0;
    for (int p = SLOT_COUNT - 1; p >= 0; p--) begin
      if (word.status[word.link.order[p]].valid) begin
        pick.found = 1'b1;
        pick.slot  = word.link.order[p];
      end
    end
    return pick;
  endfunction

  // Server requests as they leave the executor
  function automatic oid_req_t oid_wide(oid_cmd_t cmd, tag_t tag);
    oid_req_t req;
    req.op = cmd.op;
    req.tag = tag;
    req.instrument = cmd.instrument;
    req.order_id = cmd.order_id;
    req.handle = cmd.handle;
    return req;
  endfunction

  function automatic level_req_t level_wide(level_cmd_t cmd, tag_t tag);
    level_req_t req;
    req.op = cmd.op;
    req.tag = tag;
    req.instrument = cmd.instrument;
    req.side = cmd.side;
    req.price = cmd.price;
    req.level = cmd.level;
    req.record = cmd.record;
    return req;
  endfunction

  // Every slot of the word carries the one slot's fields, and only that slot's
  // status is enabled, so the widening costs no logic.
  function automatic bucket_req_t bucket_wide(bucket_cmd_t cmd, tag_t tag);
    bucket_req_t req;
    req = '0;
    req.op = cmd.op;
    req.tag = tag;
    req.instrument = cmd.instrument;
    req.bucket = cmd.bucket;
    req.slot = cmd.slot;
    req.enable.status[cmd.slot] = cmd.write_status;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      req.word.attr[s]   = cmd.attr;
      req.word.status[s] = cmd.status;
    end
    req.level = cmd.level;
    req.prev_valid = cmd.prev_valid;
    req.prev = cmd.prev;
    req.tail = cmd.tail;
    req.count = cmd.count;
    return req;
  endfunction

  // Fields of a bucket response that a later step reads. A covered-order
  // check keeps the oldest live slot, every other step the slot it named.
  function automatic bucket_kept_t bucket_keep(bucket_rsp_t rsp, logic check, slot_t slot);
    bucket_kept_t kept;
    slot_pick_t pick;
    slot_t chosen;
    pick = oldest_live(rsp.word);
    chosen = check ? pick.slot : slot;
    kept.status = rsp.status;
    kept.bucket = rsp.bucket;
    kept.slot = rsp.slot;
    kept.link_level = rsp.word.link.level;
    kept.has_next = rsp.word.link.has_next;
    kept.next = rsp.word.link.next;
    kept.found = pick.found;
    kept.pick = pick.slot;
    kept.attr = rsp.word.attr[chosen];
    kept.slot_status = rsp.word.status[chosen];
    return kept;
  endfunction

  // Kept fields after this cycle's responses. The first level response of a
  // phase goes to the first slot, the one after it to the second.
  function automatic kept_t kept_after(kept_t kept, logic oid_valid, oid_rsp_t oid_rsp,
                                       logic lvl_valid, logic lvl_second, level_rsp_t lvl_rsp,
                                       logic bkt_valid, bucket_kept_t bkt_rsp, logic walk_valid,
                                       walk_rsp_t walk_rsp);
    kept_t after;
    after = kept;
    if (oid_valid) begin
      after.oid.status = oid_rsp.status;
      after.oid.handle = oid_rsp.handle;
    end
    if (lvl_valid && !lvl_second) begin
      after.first.status = lvl_rsp.status;
      after.first.level  = lvl_rsp.level;
      after.first.record = lvl_rsp.record;
      after.first.price  = lvl_rsp.price;
      after.first.low    = lvl_rsp.low;
      after.first.high   = lvl_rsp.high;
    end
    if (lvl_valid && lvl_second) begin
      after.second.status = lvl_rsp.status;
      after.second.level  = lvl_rsp.level;
      after.second.record = lvl_rsp.record;
      after.second.anchor = lvl_rsp.anchor;
    end
    if (bkt_valid) after.bucket = bkt_rsp;
    if (walk_valid) begin
      after.walk.remaining = walk_rsp.remaining;
      after.walk.aggressor_ended = walk_rsp.aggressor_ended;
      after.walk.fillable = walk_rsp.fillable;
    end
    return after;
  endfunction

  // Uncorrectable data in any response of this cycle
  function automatic logic fault_after(logic fault_seen, logic oid_valid, oid_rsp_t oid_rsp,
                                       logic lvl_valid, level_rsp_t lvl_rsp, logic bkt_valid,
                                       logic bkt_fault, logic walk_valid, walk_rsp_t walk_rsp);
    return fault_seen || (oid_valid && oid_rsp.status == OID_FAULT)
        || (lvl_valid && lvl_rsp.status == LVL_FAULT) || (bkt_valid && bkt_fault)
        || (walk_valid && walk_rsp.fault);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
