// Request, record and level helpers of the executor's steps
package ldw_update_step_pkg;
  import ldw_pkg::*;
  import ldw_update_pkg::*;

  // The helpers take whole tokens, records and words and read a few fields
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int SIDE_BYTE_W = 8;
  localparam int COUNT_SAT_W = 16;
  localparam logic [BAND_W-1:0] BAND_LAST = BAND_W'(BAND_TICKS - 1);

  // Oldest filter that covers an order
  typedef struct packed {
    logic hit;
    gen_t generation;
  } cover_t;

  // Level and bucket requests that take one order out of its level
  typedef struct packed {
    level_cmd_t  level_req;
    bucket_cmd_t bucket_req;
    chain_t      chain;
    level_rec_t  after;
    logic        emptied;
  } removal_t;

  // Bucket request of a new order, and whether it opens a new bucket
  typedef struct packed {
    bucket_cmd_t bkt;
    logic        alloc;
  } placement_t;

  // Rest at a level, or create the level first
  typedef struct packed {
    logic        bkt_valid;
    bucket_cmd_t bkt;
    logic        lvl_valid;
    level_cmd_t  lvl;
    logic        alloc;
    state_e      state;
  } rest_t;

  function automatic side_e opposite(side_e side);
    return (side == SIDE_BUY) ? SIDE_SELL : SIDE_BUY;
  endfunction

  function automatic logic in_band(price_t price, price_t anchor);
    logic [PRICE_W:0] last;
    last = {1'b0, anchor} + (PRICE_W + 1)'(BAND_LAST);
    return (price >= anchor) && ({1'b0, price} <= last);
  endfunction

  function automatic logic filter_applies(filter_t filter, gen_t message_generation);
    return filter.valid && !gen_older(message_generation, filter.generation);
  endfunction

  function automatic logic filter_covers(filter_t filter, slot_attr_t attr, instr_t instrument,
                                         gen_t message_generation);
    logic in_scope;
    unique case (filter.scope)
      MC_PARTICIPANT: in_scope = attr.participant == filter.value;
      MC_FIRM: in_scope = attr.firm == filter.value;
      MC_STP_KEY: in_scope = attr.stp_key == filter.value;
      MC_FAULTED: in_scope = 1'b0;
      default: in_scope = instrument == filter.instrument;
    endcase
    return filter_applies(
        filter, message_generation
    ) && in_scope && gen_older(
        attr.stamp, filter.generation
    );
  endfunction

  // Oldest covering filter. The pairwise compares run side by side so the
  // choice costs one subtract in depth, not a chain of four.
  function automatic cover_t pick_cover(filter_t filters[FILTER_COUNT], slot_attr_t attr,
                                        instr_t instrument, gen_t message_generation);
    logic [FILTER_COUNT-1:0] hit;
    logic [FILTER_COUNT-1:0] wins;
    cover_t result;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      hit[f] = filter_covers(filters[f], attr, instrument, message_generation);
    end
    for (int f = 0; f < FILTER_COUNT; f++) begin
      wins[f] = hit[f];
      for (int o = 0; o < FILTER_COUNT; o++) begin
        if (o < f && hit[o] && !gen_older(filters[f].generation, filters[o].generation)) begin
          wins[f] = 1'b0;
        end
        if (o > f && hit[o] && gen_older(filters[o].generation, filters[f].generation)) begin
          wins[f] = 1'b0;
        end
      end
    end
    result = '0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      if (wins[f]) begin
        result.hit = 1'b1;
        result.generation = filters[f].generation;
      end
    end
    return result;
  endfunction

  function automatic slot_t first_free(logic [SLOT_COUNT-1:0] free);
    slot_t slot;
    slot = '0;
    for (int s = SLOT_COUNT - 1; s >= 0; s--) begin
      if (free[s]) slot = SLOT_W'(s);
    end
    return slot;
  endfunction

  // Level record math
  function automatic level_rec_t fresh_level(instr_t instrument, side_e side, price_t price);
    level_rec_t record;
    record = '0;
    record.valid = 1'b1;
    record.instrument = instrument;
    record.side = side;
    record.price = price;
    return record;
  endfunction

  function automatic level_rec_t level_add(level_rec_t record, logic new_bucket, bucket_t bucket,
                                           slot_t slot, qty_t quantity);
    level_rec_t after;
    after = record;
    if (new_bucket) begin
      if (record.bucket_count == '0) after.head = bucket;
      after.tail = bucket;
      after.tail_free = '1;
      after.bucket_count = record.bucket_count + 1'b1;
    end
    after.tail_free[slot] = 1'b0;
    after.order_count = record.order_count + 1'b1;
    after.total_quantity = record.total_quantity + LEVEL_TOTAL_W'(quantity);
    return after;
  endfunction

  function automatic level_rec_t level_remove(level_rec_t record, handle_t handle, qty_t quantity);
    level_rec_t after;
    after = record;
    if (handle.bucket == record.tail) after.tail_free[handle.slot] = 1'b1;
    after.order_count = record.order_count - 1'b1;
    after.total_quantity = record.total_quantity - LEVEL_TOTAL_W'(quantity);
    return after;
  endfunction

  // Requests
  function automatic oid_cmd_t oid_request(oid_op_e op, instr_t instrument, order_id_t order_id,
                                           handle_t handle);
    oid_cmd_t req;
    req.op = op;
    req.instrument = instrument;
    req.order_id = order_id;
    req.handle = handle;
    return req;
  endfunction

  function automatic level_cmd_t level_request(level_op_e op, instr_t instrument, side_e side,
                                               price_t price, level_t level, level_rec_t record);
    level_cmd_t req;
    req.op = op;
    req.instrument = instrument;
    req.side = side;
    req.price = price;
    req.level = level;
    req.record = record;
    return req;
  endfunction

  function automatic bucket_cmd_t bucket_request(bucket_op_e op, instr_t instrument,
                                                 bucket_t bucket);
    bucket_cmd_t req;
    req = '0;
    req.op = op;
    req.instrument = instrument;
    req.bucket = bucket;
    return req;
  endfunction

  // Status-only write of one slot
  function automatic bucket_cmd_t status_write(instr_t instrument, handle_t handle,
                                               slot_status_t status);
    bucket_cmd_t req;
    req = bucket_request(BKT_WRITE, instrument, handle.bucket);
    req.slot = handle.slot;
    req.write_status = 1'b1;
    req.status = status;
    return req;
  endfunction

  // New order into a slot of the tail (BKT_INSERT) or of a fresh bucket (BKT_ALLOC)
  function automatic placement_t place_request(instr_t instrument, level_t level,
                                               level_rec_t record, logic level_exists,
                                               slot_attr_t attr, qty_t quantity);
    placement_t placement;
    logic       has_chain;
    has_chain = level_exists && (record.bucket_count != '0);
    placement.alloc = !has_chain || (record.tail_free == '0);
    if (placement.alloc) begin
      placement.bkt = bucket_request(BKT_ALLOC, instrument, '0);
      placement.bkt.prev_valid = has_chain;
      placement.bkt.prev = record.tail;
    end else begin
      placement.bkt = bucket_request(BKT_INSERT, instrument, record.tail);
      placement.bkt.slot = first_free(record.tail_free);
    end
    placement.bkt.level = level;
    placement.bkt.attr = attr;
    placement.bkt.status.valid = 1'b1;
    placement.bkt.status.quantity = quantity;
    return placement;
  endfunction

  // The order rests at the level it found, or the level is created first
  function automatic rest_t rest_step(logic found, level_t level, level_rec_t record,
                                      instr_t instrument, side_e side, price_t price,
                                      slot_attr_t attr, qty_t quantity);
    rest_t      rest;
    placement_t placement;
    rest = '0;
    if (found) begin
      placement = place_request(instrument, level, record, 1'b1, attr, quantity);
      rest.bkt_valid = 1'b1;
      rest.bkt = placement.bkt;
      rest.alloc = placement.alloc;
      rest.state = ST_REST_PLACE;
    end else begin
      rest.lvl_valid = 1'b1;
      rest.lvl = level_request(LVL_CREATE, instrument, side, price, '0,
                               fresh_level(instrument, side, price));
      rest.state = ST_REST_CREATE;
    end
    return rest;
  endfunction

  // Identity of the order being placed. A requeued modify keeps the resting
  // order's identity, and either way the stamp is the message's generation.
  function automatic slot_attr_t attr_of(token_t tok, order_t order);
    slot_attr_t attr;
    if (tok.msg.msg_type == MSG_MODIFY) begin
      attr = order.target_attr;
    end else begin
      attr.order_id = tok.msg.order_id;
      attr.participant = tok.msg.participant;
      attr.firm = tok.msg.firm;
      attr.stp_key = tok.msg.stp_key;
    end
    attr.stamp = tok.snapshot.generation;
    return attr;
  endfunction

  function automatic walk_cmd_t walk_command(tag_t tag, token_t tok, order_t order);
    walk_cmd_t  cmd;
    slot_attr_t attr;
    cmd = '0;
    cmd.tag = tag;
    cmd.dry = order.dry;
    cmd.seq_num = tok.msg.seq_num;
    cmd.epoch = tok.snapshot.epoch;
    cmd.generation = tok.snapshot.generation;
    cmd.instrument = tok.msg.instrument;
    cmd.side = order.order_side;
    cmd.order_type = (tok.msg.msg_type == MSG_ADD) ? tok.msg.order_type : ORD_LIMIT;
    attr = attr_of(tok, order);
    cmd.order_id = attr.order_id;
    cmd.participant = attr.participant;
    cmd.firm = attr.firm;
    cmd.stp_key = attr.stp_key;
    cmd.policy = (tok.msg.policy != POL_DEFAULT) ? tok.msg.policy : tok.snapshot.part_policy;
    cmd.scope = tok.snapshot.scope;
    cmd.limit_price = tok.msg.price;
    cmd.quantity = order.quantity;
    cmd.level = order.best_level;
    cmd.level_price = order.best_price;

    // A crossing probe of one lot with no own order: it is fillable exactly
    // when a live order within the limit is reached
    if (order.cross_probe) begin
      cmd.quantity = QTY_W'(1);
      cmd.scope = SCOPE_STP_GROUP;
      cmd.stp_key = '0;
    end
    return cmd;
  endfunction

  function automatic removal_t remove_order(level_t level, level_rec_t record, handle_t handle,
                                            qty_t quantity);
    removal_t removal;
    removal.after = level_remove(record, handle, quantity);
    removal.emptied = removal.after.order_count == '0;
    removal.chain = '{head: record.head, tail: record.tail, count: record.bucket_count};

    // The slot is cleared even when the level goes, because a delete that
    // faults keeps the chain, and the recovery pass must not find the order.
    removal.bucket_req = status_write(record.instrument, handle, '0);
    if (removal.emptied) begin
      removal.level_req =
          level_request(LVL_DELETE, record.instrument, record.side, record.price, level, record);
      removal.after.total_quantity = '0;
    end else begin
      removal.level_req = level_request(LVL_WRITE, record.instrument, record.side, record.price,
                                        level, removal.after);
    end
    return removal;
  endfunction

  // Records and deltas
  function automatic record_t message_record(rec_type_e rec_type, token_t token, side_e side,
                                             logic terminal);
    record_t record;
    record = '0;
    record.rec_type = rec_type;
    record.flags[FLAG_TERMINAL] = terminal;
    record.flags[FLAG_SIDE] = side;
    record.epoch = token.snapshot.epoch;
    record.instrument = token.msg.instrument;
    record.order_id = token.msg.order_id;
    record.other = token.msg.seq_num;
    record.price = token.msg.price;
    record.quantity = token.msg.quantity;
    return record;
  endfunction

  // Reject: no price, quantity or side
  function automatic record_t reject_record(token_t token, reject_e code);
    record_t record;
    record = message_record(REC_REJECT, token, SIDE_BUY, token.msg.msg_type == MSG_ADD);
    record.code = code;
    record.detail = token.msg.msg_type;
    record.price = '0;
    record.quantity = '0;
    return record;
  endfunction

  function automatic record_t expire_record(token_t token, side_e side, qty_t quantity,
                                            reject_e code);
    record_t record;
    record = message_record(REC_EXPIRE, token, side, 1'b1);
    record.code = code;
    record.price = '0;
    record.quantity = quantity;
    return record;
  endfunction

  function automatic record_t fault_record(token_t token, logic terminal);
    record_t record;
    record = message_record(REC_FAULT, token, SIDE_BUY, terminal);
    record.code = RJ_ENGINE_FAULT;
    record.price = '0;
    record.quantity = '0;
    return record;
  endfunction

  function automatic record_t resting_record(rec_type_e rec_type, token_t token, level_rec_t level,
                                             slot_attr_t attr, qty_t quantity);
    record_t record;
    record = message_record(rec_type, token, level.side, 1'b1);
    record.order_id = attr.order_id;
    record.price = level.price;
    record.quantity = quantity;
    return record;
  endfunction

  function automatic logic [COUNT_SAT_W-1:0] saturated_count(logic [LEVEL_COUNT_W-1:0] count);
    return (count > LEVEL_COUNT_W'({COUNT_SAT_W{1'b1}})) ? '1 : count[COUNT_SAT_W-1:0];
  endfunction

  function automatic delta_t level_delta(token_t token, level_rec_t level, logic emptied);
    delta_t delta;
    delta = '0;
    delta.side = SIDE_BYTE_W'(level.side);
    delta.instrument = token.msg.instrument;
    delta.epoch = token.snapshot.epoch;
    delta.price = level.price;
    if (!emptied) begin
      delta.total_quantity = level.total_quantity;
      delta.order_count = saturated_count(level.order_count);
    end
    return delta;
  endfunction

  function automatic logic same_level(delta_t first, delta_t second);
    return (first.side == second.side) && (first.price == second.price);
  endfunction

  function automatic rec_beat_t one_record(record_t record);
    rec_beat_t beat;
    beat = '0;
    beat.count = 2'd1;
    beat.records[0] = record;
    return beat;
  endfunction

  function automatic rec_beat_t two_records(record_t first, record_t second);
    rec_beat_t beat;
    beat.count = 2'd2;
    beat.records[0] = first;
    beat.records[1] = second;
    return beat;
  endfunction

  // No level or bucket left for a resting order. An order that was acked and
  // would have ended here expires, any other is rejected, and an order-ID
  // entry it owns is given back.
  function automatic phase_t capacity_end(token_t tok, order_t order, slot_attr_t attr,
                                          reject_e code);
    phase_t phase;
    logic   terminal;
    phase = '0;
    terminal = (tok.msg.msg_type == MSG_ADD) || order.moved_out;
    phase.rec_valid = 1'b1;
    if (order.acked && terminal) begin
      phase.rec = one_record(expire_record(tok, order.order_side, order.quantity, code));
    end else begin
      phase.rec = one_record(reject_record(tok, code));
    end
    if (order.owns_entry) begin
      phase.oid_valid = 1'b1;
      phase.oid = oid_request(OID_DELETE, tok.msg.instrument, attr.order_id, order.entry_handle);
    end
    return phase;
  endfunction

  // Delete the level a message created, once its order cannot rest there
  function automatic level_cmd_t created_level_delete(token_t tok, order_t order,
                                                      level_rec_t record);
    return level_request(LVL_DELETE, tok.msg.instrument, order.order_side, tok.msg.price,
                         order.own_level, record);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
