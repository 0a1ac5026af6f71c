// Resting steps of the step engine: find or create the order's level, place
// the order in a bucket slot, and write the level and order-ID entry. A
// non-crossing requeue also takes the old slot off its level here.
module ldw_update_rest
  import ldw_pkg::*;
  import ldw_update_pkg::*;
  import ldw_update_step_pkg::*;
(
    input state_e     state,
    input token_t     tok,
    input order_t     order,
    // Only the level and bucket responses are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input kept_t      kept,
    /* verilator lint_on UNUSEDSIGNAL */
    input level_rec_t own_rec,
    input slot_attr_t order_attr,

    output state_e state_next,
    output order_t next,
    output phase_t phase
);

  logic is_modify;

  assign is_modify = tok.msg.msg_type == MSG_MODIFY;

  always_comb begin
    removal_t old_removal;
    rest_t rest;
    level_rec_t placed;
    level_rec_t merged;
    handle_t new_handle;
    record_t record;
    placement_t placement;

    old_removal = '0;
    rest = '0;
    placement = '0;
    placed = '0;
    merged = '0;
    new_handle = '0;
    record = '0;

    state_next = state;
    next = order;
    phase = '0;

    unique case (state)
      ST_REST_LOOKUP: begin
        next.own_level = kept.first.level;
        next.own_second = 1'b0;
        rest = rest_step(
          kept.first.status == LVL_OK,
          kept.first.level,
          kept.first.record,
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

      ST_REST_CREATE: begin
        if (kept.first.status == LVL_OK) begin
          placement = place_request(tok.msg.instrument, kept.first.level, '0, 1'b0, order_attr,
                                    order.quantity);
          next.created = 1'b1;
          next.own_level = kept.first.level;
          next.placed_alloc = placement.alloc;
          phase.bkt_valid = 1'b1;
          phase.bkt = placement.bkt;
          state_next = ST_REST_PLACE;
        end else begin
          state_next = ST_FINISH;
          phase = capacity_end(tok, order, order_attr, RJ_LEVEL_FULL);
        end
      end

      ST_REST_PLACE: begin
        state_next = ST_FINISH;
        if (kept.bucket.status == BKT_OK) begin
          new_handle = '{valid: 1'b1, bucket: kept.bucket.bucket, slot: kept.bucket.slot};
          placed = level_add(own_rec, order.placed_alloc, kept.bucket.bucket, kept.bucket.slot,
                             order.quantity);
          next.resting = 1'b1;
          next.entry_handle = new_handle;
          phase.oid_valid = 1'b1;
          phase.oid =
              oid_request(OID_SET_HANDLE, tok.msg.instrument, order_attr.order_id, new_handle);
          phase.lvl_valid = 1'b1;
          phase.dlt_valid = 1'b1;
          if (!is_modify || order.moved_out) begin
            phase.lvl = level_request(
              LVL_WRITE,
              tok.msg.instrument,
              order.order_side,
              tok.msg.price,
              order.own_level,
              placed
            );
            phase.dlt = level_delta(tok, placed, 1'b0);
            if (order.held_valid && same_level(order.held_delta, phase.dlt)) next.held_valid = 1'b0;
            if (!order.acked) begin
              next.acked = 1'b1;
              record = message_record(REC_ACK_ADD, tok, order.order_side, 1'b0);
              record.detail = tok.msg.order_type;
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
            end
          end else begin
            // Non-crossing requeue: the new slot is held, now the old one goes
            record = message_record(REC_ACK_MODIFY, tok, order.order_side, 1'b0);
            record.code = MOD_REQUEUED;
            phase.rec_valid = 1'b1;
            phase.rec = one_record(record);
            if (order.own_level == order.target_level) begin
              merged = level_remove(placed, order.target_handle, order.target_quantity);
              phase.lvl = level_request(
                LVL_WRITE,
                tok.msg.instrument,
                order.order_side,
                tok.msg.price,
                order.own_level,
                merged
              );
              phase.bkt_valid = 1'b1;
              phase.bkt = status_write(tok.msg.instrument, order.target_handle, '0);
              phase.dlt = level_delta(tok, merged, 1'b0);
            end else begin
              old_removal = remove_order(order.target_level, order.target_rec, order.target_handle,
                                         order.target_quantity);
              phase.lvl = old_removal.level_req;
              phase.lvl_next_valid = 1'b1;
              phase.lvl_next = level_request(
                LVL_WRITE,
                tok.msg.instrument,
                order.order_side,
                tok.msg.price,
                order.own_level,
                placed
              );
              phase.bkt_valid = 1'b1;
              phase.bkt = old_removal.bucket_req;
              phase.free_valid = old_removal.emptied;
              phase.free = old_removal.chain;
              phase.dlt = level_delta(tok, old_removal.after, old_removal.emptied);
              phase.dlt_next_valid = 1'b1;
              phase.dlt_next = level_delta(tok, placed, 1'b0);
            end
          end
        end else begin
          // No bucket: undo a level we created and give up the order
          phase = capacity_end(tok, order, order_attr, RJ_BUCKET_FULL);
          if (order.created) begin
            phase.lvl_valid = 1'b1;
            phase.lvl = created_level_delete(tok, order, own_rec);
          end
        end
      end

      default: begin
      end
    endcase
  end

endmodule
