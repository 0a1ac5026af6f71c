// Shared step engine of the message executor. It holds its own copy of the
// context it steps next, taken a cycle ahead with that cycle's responses, and
// gives back the context's next state and next phase. Contexts stay small
// because this logic exists once.
module ldw_update_engine
  import ldw_pkg::*;
  import ldw_update_pkg::*;
  import ldw_update_step_pkg::*;
(
    input logic clk,

    input logic     take,
    input context_t taken,
    input filter_t  filters[FILTER_COUNT],

    output state_e state_next,
    output order_t next,
    output phase_t phase
);

  state_e state;
  token_t tok;
  order_t order;
  kept_t kept;
  logic fault_seen;
  context_t held;
  filter_t held_filters[FILTER_COUNT];

  // The copy and the filters come from registers, so the step logic starts
  // from a flop. The filters are one cycle old. A filter opens at least two
  // cycles before the first step of a message it applies to, and closes only
  // once no order it covers is left, so the old copy can cost a check or a
  // crossing walk that finds nothing but never changes a record.
  always_ff @(posedge clk) begin
    if (take) held <= taken;
    held_filters <= filters;
  end

  assign state = held.state;
  assign tok = held.tok;
  assign order = held.order;
  assign kept = held.kept;
  assign fault_seen = held.fault_seen;

  logic is_add;
  logic halted;
  logic closed;
  logic market;
  logic fok;
  logic can_rest;
  logic cross_rejects;
  reject_e unknown_code;
  gen_t generation;
  logic any_filter;
  logic cross_filter;
  logic cross_check;
  cover_t target_cover;
  cover_t victim_cover;
  side_e held_side;
  logic held_may_meet;
  logic held_untouched;
  level_rec_t own_rec;
  slot_attr_t order_attr;

  assign is_add = tok.msg.msg_type == MSG_ADD;
  assign halted = tok.snapshot.state == INST_HALTED;
  assign closed = tok.snapshot.state == INST_CLOSED;
  assign market = is_add && (tok.msg.order_type == ORD_MARKET);
  assign fok = is_add && (tok.msg.order_type == ORD_FOK);
  assign can_rest = !is_add || (tok.msg.order_type == ORD_LIMIT)
      || (tok.msg.order_type == ORD_POST_ONLY);
  assign cross_rejects = halted || (tok.msg.order_type == ORD_POST_ONLY);
  assign generation = tok.snapshot.generation;

  assign unknown_code = (order.purpose == PURPOSE_DUPLICATE) ? RJ_DUPLICATE_ID : RJ_UNKNOWN_ID;

  always_comb begin
    any_filter = 1'b0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      any_filter = any_filter || filter_applies(held_filters[f], generation);
    end
  end

  // Filters that can cover an order of this instrument. A recovery covers
  // none in the crossing test, so it costs a crossing add nothing.
  always_comb begin
    cross_filter = 1'b0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      cross_filter = cross_filter ||
          (filter_applies(held_filters[f], generation) && held_filters[f].scope != MC_FAULTED &&
           (held_filters[f].scope != MC_INSTRUMENT ||
            held_filters[f].instrument == tok.msg.instrument));
    end
  end

  // Crossing orders that read the best level's oldest order first. FOK is
  // left out because its own dry run passes over covered orders.
  assign cross_check = cross_rejects ? any_filter : (cross_filter && !fok);

  assign target_cover = pick_cover(held_filters, order.target_attr, tok.msg.instrument, generation);
  assign victim_cover = pick_cover(held_filters, kept.bucket.attr, tok.msg.instrument, generation);

  // Crossing test and band
  logic   probe_best_found;
  logic   probe_own_found;
  logic   probe_inserted;
  logic   probe_band_ok;
  logic   probe_crossing;
  price_t probe_price;
  price_t probe_best_price;

  assign probe_price = tok.msg.price;
  assign probe_best_found = kept.first.status == LVL_OK;
  assign probe_best_price = kept.first.price;
  assign probe_own_found = kept.second.status == LVL_OK;
  assign probe_inserted = order.probe_insert && (kept.oid.status == OID_OK);
  assign probe_band_ok = market || in_band(probe_price, kept.second.anchor);
  assign probe_crossing = probe_best_found && (market
      || ((order.order_side == SIDE_BUY) ? (probe_price >= probe_best_price)
                                         : (probe_price <= probe_best_price)));

  assign held_side = side_e'(order.held_delta.side[0]);
  assign held_may_meet = (order.purpose == PURPOSE_DUPLICATE) && ((held_side == order.order_side)
      ? (order.held_delta.price == tok.msg.price) : probe_crossing);

  // Target's level once the target has left it
  removal_t target_removal;
  delta_t   target_delta;
  logic     held_park;

  assign target_removal = remove_order(
      order.target_level, order.target_rec, order.target_handle, order.target_quantity
  );
  assign target_delta = level_delta(tok, target_removal.after, target_removal.emptied);

  // A covered-order check that moves to another level would send the held
  // delta of a duplicate's covered target at the add's own price, and the add
  // may still rest there. That delta is parked (target_pending) instead and
  // rebuilt from the target fields at the end.
  assign held_park = (order.purpose == PURPOSE_DUPLICATE) && (held_side == order.order_side)
      && (order.held_delta.price == tok.msg.price);

  assign order_attr = attr_of(tok, order);

  // The record of the order's own level is still in the response that found
  // it, because no level operation runs until the order is placed.
  assign own_rec = order.created ? fresh_level(
      tok.msg.instrument, order.order_side, tok.msg.price
  ) : order.own_second ? kept.second.record : kept.first.record;

  // An earlier record of the message already ended the order: every step that
  // leads to ST_FINISH without resting it sends a terminal record, and so does
  // a sweep that fills or stops the aggressor.
  logic order_ended;

  assign order_ended = (state == ST_FINISH)
      || ((state == ST_WALK) && !order.dry && kept.walk.aggressor_ended);

  // Held level after a sweep: unchanged totals mean the sweep never touched it
  always_comb begin
    unique case (kept.first.status)
      LVL_OK:
      held_untouched = (kept.first.record.total_quantity == order.held_delta.total_quantity)
          && (saturated_count(kept.first.record.order_count) == order.held_delta.order_count);
      LVL_NOT_FOUND: held_untouched = order.held_delta.order_count == '0;
      default: held_untouched = 1'b1;
    endcase
  end

  // Crossing entry, once the probe, the covered-order check or a crossing walk
  // has met a live order: the FOK dry run, ACK_ADD, or a requeue that leaves
  // its old level first so it cannot self-match
  state_e entry_state;
  phase_t entry_phase;
  logic   entry_hold;

  always_comb begin
    record_t record;
    record = '0;
    entry_phase = '0;
    entry_hold = 1'b0;
    if (fok) begin
      entry_phase.walk = 1'b1;
      entry_state = ST_WALK;
    end else if (is_add) begin
      record = message_record(REC_ACK_ADD, tok, order.order_side, 1'b0);
      record.detail = tok.msg.order_type;
      entry_phase.rec_valid = 1'b1;
      entry_phase.rec = one_record(record);
      entry_state = ST_ACK;
    end else begin
      entry_phase.lvl_valid = 1'b1;
      entry_phase.lvl = target_removal.level_req;
      entry_phase.bkt_valid = 1'b1;
      entry_phase.bkt = target_removal.bucket_req;
      entry_phase.free_valid = target_removal.emptied;
      entry_phase.free = target_removal.chain;

      // The order may rest at this level again after the sweep, so its delta
      // waits until then and the level sends one delta with its final totals
      entry_hold = tok.msg.price == order.target_rec.price;
      entry_phase.dlt_valid = !entry_hold;
      entry_phase.dlt = target_delta;
      record = message_record(REC_ACK_MODIFY, tok, order.order_side, 1'b0);
      record.code = MOD_REQUEUED;
      entry_phase.rec_valid = 1'b1;
      entry_phase.rec = one_record(record);
      entry_state = ST_MOVE_OUT;
    end
  end

  // Message state after the crossing entry. A requeue never finds the held
  // delta taken, because only the check of a halted or post-only order
  // removes covered orders.
  function automatic order_t entered(order_t base, logic dry, logic requeue, logic hold,
                                     delta_t delta);
    order_t after;
    after = base;
    after.dry = dry;
    after.acked = !dry;
    if (requeue) begin
      after.moved_out  = 1'b1;
      after.owns_entry = 1'b1;
      if (hold) begin
        after.held_valid = 1'b1;
        after.held_delta = delta;
      end
    end
    return after;
  endfunction

  // Resting steps
  state_e rest_state;
  order_t rest_order;
  phase_t rest_phase;

  ldw_update_rest u_rest (
      .state     (state),
      .tok       (tok),
      .order     (order),
      .kept      (kept),
      .own_rec   (own_rec),
      .order_attr(order_attr),
      .state_next(rest_state),
      .next      (rest_order),
      .phase     (rest_phase)
  );

  // Step decisions
  always_comb begin
    removal_t removal;
    rest_t rest;
    level_rec_t merged;
    handle_t new_handle;
    record_t record;
    logic terminal;

    removal = '0;
    rest = '0;
    merged = '0;
    new_handle = '0;
    record = '0;
    terminal = 1'b0;

    state_next = state;
    next = order;
    phase = '0;

    // The held-level lookup runs after the message's last record, so a fault
    // there is treated as background work and sends no FAULT record.
    if (fault_seen && !order.fault_sent && state != ST_HELD_CHECK) begin
      // Uncorrectable data: end the message here
      next.fault_sent = 1'b1;
      state_next = ST_FINISH;
      if (tok.kind == TOKEN_REANCHOR) begin
        phase.reanchor_valid  = 1'b1;
        phase.reanchor_result = REANCHOR_OUT_OF_BAND;
      end else begin
        terminal = (is_add || order.moved_out) && !order.resting && !order_ended;
        record = fault_record(tok, terminal);
        phase.rec_valid = 1'b1;
        phase.rec = one_record(record);
        // An insert answered OK in the faulted probe is not marked owned yet,
        // because the probe step never ran, so we give that entry back too.
        // A step that led to ST_FINISH has given back the entry already.
        if ((order.owns_entry || probe_inserted) && !order.resting && state != ST_FINISH) begin
          phase.oid_valid = 1'b1;
          phase.oid =
              oid_request(OID_DELETE, tok.msg.instrument, order_attr.order_id, order.entry_handle);
        end

        // Delete a level this message created, because a faulted placement
        // leaves it with no order.
        if (state == ST_REST_PLACE && order.created) begin
          phase.lvl_valid = 1'b1;
          phase.lvl = created_level_delete(tok, order, own_rec);
        end
      end
    end else begin
      unique case (state)

        // Add or requeue probe: best opposite, own level, order-ID entry
        ST_PROBE: begin
          next.best_price = probe_best_price;
          next.best_level = kept.first.level;
          next.own_level  = kept.second.level;
          next.own_second = 1'b1;
          if (probe_inserted) begin
            next.owns_entry   = 1'b1;
            next.entry_handle = '0;
          end
          next.probe_insert = 1'b0;
          next.check_code = halted ? RJ_HALTED : RJ_POST_ONLY;
          state_next = ST_FINISH;

          if (!probe_band_ok) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_PRICE_BAND));
          end else if (order.probe_insert && kept.oid.status == OID_DUPLICATE) begin
            if (any_filter && kept.oid.handle.valid) begin
              next.purpose = PURPOSE_DUPLICATE;
              next.target_handle = kept.oid.handle;
              phase.bkt_valid = 1'b1;
              phase.bkt = bucket_request(BKT_READ, tok.msg.instrument, kept.oid.handle.bucket);
              state_next = ST_TARGET_READ;
            end else begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok, RJ_DUPLICATE_ID));
            end
          end else if (order.probe_insert && kept.oid.status != OID_OK) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_OID_FULL));
          end else if (probe_crossing) begin
            // Covered orders never count, so with a filter open the best
            // level's oldest order is checked first
            if (cross_check) begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(LVL_READ, tok.msg.instrument, opposite(order.order_side),
                                        '0, kept.first.level, '0);
              state_next = ST_CHECK_LEVEL;
            end else if (cross_rejects) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok, next.check_code));
            end else begin
              phase = entry_phase;
              next = entered(next, fok, !is_add, entry_hold, target_delta);
              state_next = entry_state;
            end
          end else if (fok) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_FOK_UNFILLABLE));
          end else if (!can_rest) begin
            record = message_record(REC_ACK_ADD, tok, order.order_side, 1'b0);
            record.detail = tok.msg.order_type;
            phase.rec_valid = 1'b1;
            phase.rec = two_records(
                record, expire_record(tok, order.order_side, tok.msg.quantity, RJ_NONE));
          end else begin
            rest = rest_step(
              probe_own_found,
              kept.second.level,
              kept.second.record,
              tok.msg.instrument,
              order.order_side,
              tok.msg.price,
              order_attr,
              order.quantity
            );
            phase.bkt_valid = rest.bkt_valid;
            phase.bkt = rest.bkt;
            phase.lvl_valid = rest.lvl_valid;
            phase.lvl = rest.lvl;
            next.placed_alloc = rest.alloc;
            state_next = rest.state;
          end

          // Covered-order delta out, unless a halted or post-only check follows,
          // which may remove more covered orders and sends it then. A delta held
          // for a duplicate order ID waits while the add can still rest at or
          // sweep its level, and after a walk that may have sent it already.
          if (order.held_valid && !(state_next == ST_CHECK_LEVEL && cross_rejects)
              && !held_may_meet && !(order.walked && held_side != order.order_side)) begin
            next.held_valid = 1'b0;
            if (phase.dlt_valid) begin
              phase.dlt_next_valid = 1'b1;
              phase.dlt_next = order.held_delta;
            end else begin
              phase.dlt_valid = 1'b1;
              phase.dlt = order.held_delta;
            end
          end

          // An add that ends here gives back its pending entry
          if (state_next == ST_FINISH && next.owns_entry) begin
            phase.oid_valid = 1'b1;
            phase.oid =
                oid_request(OID_DELETE, tok.msg.instrument, order_attr.order_id, next.entry_handle);
          end
        end

        // Cancel, modify or duplicate target
        ST_TARGET_LOOKUP: begin
          if (kept.oid.status == OID_OK && kept.oid.handle.valid) begin
            next.target_handle = kept.oid.handle;
            phase.bkt_valid = 1'b1;
            phase.bkt = bucket_request(BKT_READ, tok.msg.instrument, kept.oid.handle.bucket);
            state_next = ST_TARGET_READ;
          end else begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_UNKNOWN_ID));
            state_next = ST_FINISH;
          end
        end

        ST_TARGET_READ: begin
          next.target_attr = kept.bucket.attr;
          next.target_quantity = kept.bucket.slot_status.quantity;
          next.target_level = kept.bucket.link_level;
          if (kept.bucket.slot_status.valid && kept.bucket.attr.order_id == tok.msg.order_id) begin
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_READ, tok.msg.instrument, SIDE_BUY, '0,
                                      kept.bucket.link_level, '0);
            state_next = ST_TARGET_LEVEL;
          end else begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, unknown_code));
            state_next = ST_FINISH;
          end
        end

        ST_TARGET_LEVEL: begin
          next.target_rec = kept.first.record;
          removal = remove_order(order.target_level, kept.first.record, order.target_handle,
                                 order.target_quantity);
          state_next = ST_FINISH;
          if (!kept.first.record.valid || kept.first.record.instrument != tok.msg.instrument) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, unknown_code));
          end else if (target_cover.hit || order.purpose == PURPOSE_CANCEL) begin
            // Removal: a cancel, or an order swept away by an open filter
            phase.lvl_valid = 1'b1;
            phase.lvl = removal.level_req;
            phase.bkt_valid = 1'b1;
            phase.bkt = removal.bucket_req;
            phase.free_valid = removal.emptied;
            phase.free = removal.chain;
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_DELETE, tok.msg.instrument, order.target_attr.order_id,
                                    order.target_handle);
            if (order.purpose == PURPOSE_DUPLICATE) begin
              // The add may rest at or sweep this level, so its delta is held
              next.held_valid = 1'b1;
              next.held_delta = level_delta(tok, removal.after, removal.emptied);
              phase.dlt_valid = order.held_valid && !same_level(order.held_delta, next.held_delta);
              phase.dlt = order.held_delta;
            end else begin
              phase.dlt_valid = 1'b1;
              phase.dlt = level_delta(tok, removal.after, removal.emptied);
            end
            if (target_cover.hit) begin
              record = resting_record(REC_MASS_CANCEL, tok, kept.first.record, order.target_attr,
                                      order.target_quantity);
              record.other = 64'(target_cover.generation);
            end else begin
              record = resting_record(REC_CANCEL, tok, kept.first.record, order.target_attr,
                                      order.target_quantity);
            end
            phase.rec_valid = 1'b1;
            if (!target_cover.hit) begin
              phase.rec = one_record(record);
            end else if (order.purpose == PURPOSE_DUPLICATE) begin
              phase.rec  = one_record(record);
              state_next = ST_COVERED;
            end else begin
              phase.rec = two_records(record, reject_record(tok, RJ_UNKNOWN_ID));
            end
          end else if (order.purpose == PURPOSE_DUPLICATE) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_DUPLICATE_ID));
          end else if (closed) begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, RJ_CLOSED));
          end else if (kept.first.record.price == tok.msg.price
                         && tok.msg.quantity <= order.target_quantity) begin
            // In place: keeps priority
            merged = kept.first.record;
            merged.total_quantity = merged.total_quantity
                  - LEVEL_TOTAL_W'(order.target_quantity) + LEVEL_TOTAL_W'(tok.msg.quantity);
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_WRITE, tok.msg.instrument, merged.side, merged.price,
                                      order.target_level, merged);
            phase.bkt_valid = 1'b1;
            phase.bkt = status_write(tok.msg.instrument, order.target_handle,
                                     '{valid: 1'b1, quantity: tok.msg.quantity});
            phase.dlt_valid = tok.msg.quantity != order.target_quantity;
            phase.dlt = level_delta(tok, merged, 1'b0);
            record = message_record(REC_ACK_MODIFY, tok, merged.side, 1'b0);
            record.code = MOD_IN_PLACE;
            phase.rec_valid = 1'b1;
            phase.rec = one_record(record);
          end else begin
            // Requeue: probe the new place with the resting order's identity
            next.order_side = kept.first.record.side;
            next.quantity = tok.msg.quantity;
            next.entry_handle = order.target_handle;
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_BEST, tok.msg.instrument,
                                      opposite(kept.first.record.side), '0, '0, '0);
            phase.lvl_next_valid = 1'b1;
            phase.lvl_next = level_request(LVL_LOOKUP, tok.msg.instrument, kept.first.record.side,
                                           tok.msg.price, '0, '0);
            state_next = ST_PROBE;
          end
        end

        // Covered-order check behind a crossing test with a filter open
        ST_CHECK_LEVEL: begin
          next.victim_bucket = kept.first.record.head;
          phase.bkt_valid = 1'b1;
          phase.bkt = bucket_request(BKT_READ, tok.msg.instrument, kept.first.record.head);
          state_next = ST_CHECK_BUCKET;
        end

        ST_CHECK_BUCKET: begin
          state_next = ST_FINISH;
          if (!kept.bucket.found && kept.bucket.has_next) begin
            next.victim_bucket = kept.bucket.next;
            phase.bkt_valid = 1'b1;
            phase.bkt = bucket_request(BKT_READ, tok.msg.instrument, kept.bucket.next);
            state_next = ST_CHECK_BUCKET;
          end else if (!cross_rejects && kept.bucket.found && !victim_cover.hit) begin
            phase = entry_phase;
            next = entered(next, 1'b0, !is_add, entry_hold, target_delta);
            state_next = entry_state;
          end else if (!cross_rejects) begin
            // A covered head is left to the walks. Its MASS_CANCEL record must
            // follow the acknowledgment when a live order lies behind it, and
            // only a dry walk of one lot can tell.
            next.dry = 1'b1;
            next.cross_probe = 1'b1;
            phase.walk = 1'b1;
            state_next = ST_CROSS_PROBE;
          end else if (kept.bucket.found && victim_cover.hit) begin
            new_handle = '{valid: 1'b1, bucket: order.victim_bucket, slot: kept.bucket.pick};
            removal = remove_order(order.best_level, kept.first.record, new_handle,
                                   kept.bucket.slot_status.quantity);
            phase.lvl_valid = 1'b1;
            phase.lvl = removal.level_req;
            phase.bkt_valid = 1'b1;
            phase.bkt = removal.bucket_req;
            phase.free_valid = removal.emptied;
            phase.free = removal.chain;
            phase.oid_valid = 1'b1;
            phase.oid =
                oid_request(OID_DELETE, tok.msg.instrument, kept.bucket.attr.order_id, new_handle);

            // Several covered orders can go from one level, so we send a level's delta
            // only when the check moves to another level or the message ends.
            next.held_valid = 1'b1;
            next.held_delta = level_delta(tok, removal.after, removal.emptied);
            phase.dlt_valid = order.held_valid && !same_level(order.held_delta, next.held_delta);
            phase.dlt = order.held_delta;
            if (phase.dlt_valid && held_park) begin
              phase.dlt_valid = 1'b0;
              next.target_pending = 1'b1;
            end

            record = resting_record(
              REC_MASS_CANCEL,
              tok,
              kept.first.record,
              kept.bucket.attr,
              kept.bucket.slot_status.quantity
            );
            record.other = 64'(victim_cover.generation);
            phase.rec_valid = 1'b1;
            phase.rec = one_record(record);
            state_next = ST_COVERED;
          end else begin
            phase.rec_valid = 1'b1;
            phase.rec = one_record(reject_record(tok, order.check_code));
            if (order.owns_entry) begin
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_DELETE, tok.msg.instrument, order_attr.order_id,
                                      order.entry_handle);
            end
          end
        end

        // Crossing walk return. With no live order met, a second walk takes
        // the covered orders in reach out of the book, and the order is then
        // probed again as one that does not cross.
        ST_CROSS_PROBE: begin
          next.dry = 1'b0;
          next.cross_probe = 1'b0;
          if (kept.walk.fillable) begin
            phase = entry_phase;
            next = entered(next, 1'b0, !is_add, entry_hold, target_delta);
            state_next = entry_state;
          end else begin
            next.walked = 1'b1;
            phase.walk  = 1'b1;
            state_next  = ST_CLEAR;
          end
        end

        // A covered order is gone, so run the probe again
        ST_COVERED, ST_CLEAR: begin
          next.probe_insert = is_add && !order.owns_entry;
          if (is_add && !order.owns_entry) begin
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_INSERT, tok.msg.instrument, tok.msg.order_id, '0);
          end
          phase.lvl_valid = 1'b1;
          phase.lvl =
              level_request(LVL_BEST, tok.msg.instrument, opposite(order.order_side), '0, '0, '0);
          phase.lvl_next_valid = 1'b1;
          phase.lvl_next = level_request(LVL_LOOKUP, tok.msg.instrument, order.order_side,
                                         tok.msg.price, '0, '0);
          state_next = ST_PROBE;
        end

        ST_ACK, ST_MOVE_OUT: begin
          next.dry = 1'b0;
          next.walked = 1'b1;
          phase.walk = 1'b1;
          state_next = ST_WALK;
        end

        // Sweep return
        ST_WALK: begin
          state_next = ST_FINISH;
          if (order.dry) begin
            if (kept.walk.fillable) begin
              next.acked = 1'b1;
              record = message_record(REC_ACK_ADD, tok, order.order_side, 1'b0);
              record.detail = tok.msg.order_type;
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
              state_next = ST_ACK;
            end else begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok, RJ_FOK_UNFILLABLE));
            end
          end else if (!kept.walk.aggressor_ended && kept.walk.remaining != '0) begin
            next.quantity = kept.walk.remaining;
            if (can_rest) begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(LVL_LOOKUP, tok.msg.instrument, order.order_side,
                                        tok.msg.price, '0, '0);
              state_next = ST_REST_LOOKUP;
            end else begin
              record = expire_record(tok, order.order_side, kept.walk.remaining, RJ_NONE);
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
            end
          end
          if (state_next == ST_FINISH) begin
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_DELETE, tok.msg.instrument, order_attr.order_id,
                                    order.entry_handle);
          end
        end

        ST_REST_LOOKUP, ST_REST_CREATE, ST_REST_PLACE: begin
          state_next = rest_state;
          next = rest_order;
          phase = rest_phase;
        end

        // Band re-anchor
        ST_REANCHOR_RANGE: begin
          if (kept.first.status != LVL_OK || (in_band(
                  kept.first.low, tok.reanchor.anchor
              ) && in_band(
                  kept.first.high, tok.reanchor.anchor
              ))) begin
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_SET_ANCHOR, tok.msg.instrument, tok.reanchor.side,
                                      tok.reanchor.anchor, '0, '0);
            state_next = ST_REANCHOR_SET;
          end else begin
            phase.reanchor_valid = 1'b1;
            phase.reanchor_result = REANCHOR_OUT_OF_BAND;
            state_next = ST_FINISH;
          end
        end

        ST_REANCHOR_SET: begin
          phase.reanchor_valid = 1'b1;
          phase.reanchor_result = REANCHOR_APPLIED;
          state_next = ST_FINISH;
        end

        // Held deltas out. A parked one is dropped when the order rests, because
        // the rest delta carries both changes.
        ST_FINISH: begin
          state_next = ST_RELEASE;
          if (order.held_valid && order.walked && held_side != order.order_side) begin
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_LOOKUP, tok.msg.instrument, held_side,
                                      order.held_delta.price, '0, '0);
            state_next = ST_HELD_CHECK;
          end else if (order.held_valid) begin
            next.held_valid = 1'b0;
            phase.dlt_valid = 1'b1;
            phase.dlt = order.held_delta;
            state_next = ST_FINISH;
          end else if (order.target_pending) begin
            next.target_pending = 1'b0;
            phase.dlt_valid = !order.resting;
            phase.dlt = target_delta;
            state_next = ST_FINISH;
          end
        end

        // A sweep that changed the held level has sent its delta already
        ST_HELD_CHECK: begin
          next.held_valid = 1'b0;
          next.fault_sent = 1'b1;
          phase.dlt_valid = held_untouched;
          phase.dlt = order.held_delta;
          state_next = ST_FINISH;
        end

        default: state_next = ST_RELEASE;
      endcase
    end
  end

endmodule
