// One message executor context, owned by one dispatch tag. It runs the
// message as a series of phases: each phase issues up to one order-ID, two
// level and one bucket operation plus its records, deltas or a walk command,
// and the next step is decided once every request of the phase is accepted
// and every response has come back. The eight contexts interleave freely on
// the shared server ports.
module ldw_update_context
  import ldw_pkg::*;
  import ldw_update_pkg::*;
#(
    parameter tag_t TAG = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic   load,
    input  token_t token,
    output logic   idle,

    input filter_t filters[FILTER_COUNT],

    output logic     oid_req_valid,
    output oid_req_t oid_req,
    input  logic     oid_req_accept,
    input  logic     oid_rsp_valid,
    input  oid_rsp_t oid_rsp,

    output logic       lvl_req_valid,
    output level_req_t lvl_req,
    input  logic       lvl_req_accept,
    input  logic       lvl_rsp_valid,
    input  level_rsp_t lvl_rsp,

    output logic        bkt_req_valid,
    output bucket_req_t bkt_req,
    input  logic        bkt_req_accept,
    input  logic        bkt_rsp_valid,
    input  bucket_rsp_t bkt_rsp,

    output logic      walk_request,
    output walk_cmd_t walk_cmd,
    input  logic      walk_grant,
    input  logic      walk_rsp_valid,
    input  walk_rsp_t walk_rsp,

    output logic      rec_valid,
    output rec_beat_t rec_beat,
    input  logic      rec_accept,

    output logic   dlt_valid,
    output delta_t dlt,
    input  logic   dlt_accept,

    output logic             reanchor_valid,
    output reanchor_result_e reanchor_result,
    input  logic             reanchor_accept,

    output logic release_request,
    input  logic release_grant
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PROBE,
    ST_TARGET_LOOKUP,
    ST_TARGET_READ,
    ST_TARGET_LEVEL,
    ST_CHECK_LEVEL,
    ST_CHECK_BUCKET,
    ST_COVERED,
    ST_ACK,
    ST_WALK,
    ST_MOVE_OUT,
    ST_REST_LOOKUP,
    ST_REST_CREATE,
    ST_REST_PLACE,
    ST_REANCHOR_RANGE,
    ST_REANCHOR_SET,
    ST_FINISH,
    ST_RELEASE
  } state_e;

  state_e state_q, state_d;

  // Phase bookkeeping
  phase_t phase;
  logic phase_start;
  logic phase_done;
  logic fault_seen;
  // Responses are kept whole, and their tags and error flags are read by the phase tracker
  /* verilator lint_off UNUSEDSIGNAL */
  oid_rsp_t oid_rsp_q;
  level_rsp_t lvl_rsp_q[2];
  bucket_rsp_t bkt_rsp_q;
  walk_rsp_t walk_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Message state
  token_t tok_q, tok_d;
  purpose_e purpose_q, purpose_d;
  slot_attr_t order_attr_q, order_attr_d;
  side_e order_side_q, order_side_d;
  qty_t quantity_q, quantity_d;
  logic probe_insert_q, probe_insert_d;
  logic owns_entry_q, owns_entry_d;
  handle_t entry_handle_q, entry_handle_d;
  logic acked_q, acked_d;
  logic resting_q, resting_d;
  logic moved_out_q, moved_out_d;
  logic dry_q, dry_d;
  logic fault_sent_q, fault_sent_d;
  reject_e check_code_q, check_code_d;

  // Held level delta
  logic held_valid_q, held_valid_d;
  delta_t held_delta_q, held_delta_d;

  price_t best_price_q, best_price_d;
  level_t best_level_q, best_level_d;

  level_t own_level_q, own_level_d;
  level_rec_t own_rec_q, own_rec_d;
  logic created_q, created_d;
  logic placed_alloc_q, placed_alloc_d;

  handle_t target_handle_q, target_handle_d;
  slot_attr_t target_attr_q, target_attr_d;
  qty_t target_quantity_q, target_quantity_d;
  level_t target_level_q, target_level_d;
  level_rec_t target_rec_q, target_rec_d;

  level_rec_t victim_rec_q, victim_rec_d;
  bucket_t victim_bucket_q, victim_bucket_d;

  logic is_add;
  logic is_modify;
  logic halted;
  logic closed;
  logic market;
  logic can_rest;
  reject_e unknown_code;
  gen_t generation;
  logic any_filter;
  cover_t target_cover;
  slot_pick_t victim_pick;
  slot_attr_t victim_attr;
  cover_t victim_cover;

  assign is_add = tok_q.msg.msg_type == MSG_ADD;
  assign is_modify = tok_q.msg.msg_type == MSG_MODIFY;
  assign halted = tok_q.snapshot.state == INST_HALTED;
  assign closed = tok_q.snapshot.state == INST_CLOSED;
  assign market = is_add && (tok_q.msg.order_type == ORD_MARKET);
  assign can_rest = !is_add || (tok_q.msg.order_type == ORD_LIMIT)
      || (tok_q.msg.order_type == ORD_POST_ONLY);
  assign generation = tok_q.snapshot.generation;

  assign unknown_code = (purpose_q == PURPOSE_DUPLICATE) ? RJ_DUPLICATE_ID : RJ_UNKNOWN_ID;

  always_comb begin
    any_filter = 1'b0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      any_filter = any_filter || filter_applies(filters[f], generation);
    end
  end

  assign target_cover = pick_cover(filters, target_attr_q, tok_q.msg.instrument, generation);
  assign victim_pick  = oldest_live(bkt_rsp_q.word);
  assign victim_attr  = bkt_rsp_q.word.attr[victim_pick.slot];
  assign victim_cover = pick_cover(filters, victim_attr, tok_q.msg.instrument, generation);

  // Crossing test and band
  logic   probe_best_found;
  logic   probe_own_found;
  logic   probe_band_ok;
  logic   probe_crossing;
  price_t probe_price;
  price_t probe_best_price;

  assign probe_price = tok_q.msg.price;
  assign probe_best_found = lvl_rsp_q[0].status == LVL_OK;
  assign probe_best_price = lvl_rsp_q[0].price;
  assign probe_own_found = lvl_rsp_q[1].status == LVL_OK;
  assign probe_band_ok = market || in_band(probe_price, lvl_rsp_q[1].anchor);
  assign probe_crossing = probe_best_found && (market
      || ((order_side_q == SIDE_BUY) ? (probe_price >= probe_best_price)
                                     : (probe_price <= probe_best_price)));

  // Walk command from the context state
  always_comb begin
    walk_cmd = '0;
    walk_cmd.tag = TAG;
    walk_cmd.dry = dry_q;
    walk_cmd.seq_num = tok_q.msg.seq_num;
    walk_cmd.epoch = tok_q.snapshot.epoch;
    walk_cmd.generation = generation;
    walk_cmd.instrument = tok_q.msg.instrument;
    walk_cmd.side = order_side_q;
    walk_cmd.order_type = is_add ? tok_q.msg.order_type : ORD_LIMIT;
    walk_cmd.order_id = order_attr_q.order_id;
    walk_cmd.participant = order_attr_q.participant;
    walk_cmd.firm = order_attr_q.firm;
    walk_cmd.stp_key = order_attr_q.stp_key;
    walk_cmd.policy = (tok_q.msg.policy != POL_DEFAULT) ? tok_q.msg.policy
        : tok_q.snapshot.part_policy;
    walk_cmd.scope = tok_q.snapshot.scope;
    walk_cmd.limit_price = tok_q.msg.price;
    walk_cmd.quantity = quantity_q;
    walk_cmd.level = best_level_q;
    walk_cmd.level_price = best_price_q;
  end

  // Step decisions
  always_comb begin
    removal_t removal;
    removal_t old_removal;
    level_rec_t placed;
    level_rec_t merged;
    handle_t new_handle;
    record_t record;
    logic terminal;

    removal = '0;
    old_removal = '0;
    placed = '0;
    merged = '0;
    new_handle = '0;
    record = '0;
    terminal = 1'b0;

    state_d = state_q;
    tok_d = tok_q;
    purpose_d = purpose_q;
    order_attr_d = order_attr_q;
    order_side_d = order_side_q;
    quantity_d = quantity_q;
    probe_insert_d = probe_insert_q;
    owns_entry_d = owns_entry_q;
    entry_handle_d = entry_handle_q;
    acked_d = acked_q;
    resting_d = resting_q;
    moved_out_d = moved_out_q;
    dry_d = dry_q;
    fault_sent_d = fault_sent_q;
    check_code_d = check_code_q;
    held_valid_d = held_valid_q;
    held_delta_d = held_delta_q;
    best_price_d = best_price_q;
    best_level_d = best_level_q;
    own_level_d = own_level_q;
    own_rec_d = own_rec_q;
    created_d = created_q;
    placed_alloc_d = placed_alloc_q;
    target_handle_d = target_handle_q;
    target_attr_d = target_attr_q;
    target_quantity_d = target_quantity_q;
    target_level_d = target_level_q;
    target_rec_d = target_rec_q;
    victim_rec_d = victim_rec_q;
    victim_bucket_d = victim_bucket_q;


    phase = '0;
    phase_start = 1'b0;

    // Token load
    if (state_q == ST_IDLE && load) begin
      phase_start = 1'b1;
      tok_d = token;
      purpose_d = PURPOSE_CANCEL;
      order_attr_d.order_id = token.msg.order_id;
      order_attr_d.participant = token.msg.participant;
      order_attr_d.firm = token.msg.firm;
      order_attr_d.stp_key = token.msg.stp_key;
      order_attr_d.stamp = token.snapshot.generation;
      order_side_d = token.msg.side;
      quantity_d = token.msg.quantity;
      probe_insert_d = 1'b0;
      owns_entry_d = 1'b0;
      entry_handle_d = '0;
      acked_d = 1'b0;
      resting_d = 1'b0;
      moved_out_d = 1'b0;
      dry_d = 1'b0;
      fault_sent_d = 1'b0;
      created_d = 1'b0;
      held_valid_d = 1'b0;
      state_d = ST_FINISH;

      if (token.kind == TOKEN_REANCHOR) begin
        if (token.snapshot.state != INST_HALTED) begin
          phase.reanchor_valid  = 1'b1;
          phase.reanchor_result = REANCHOR_NOT_HALTED;
        end else begin
          phase.lvl_valid = 1'b1;
          phase.lvl = level_request(LVL_RANGE, TAG, token.msg.instrument, token.reanchor.side,
                                    token.reanchor.anchor, '0, '0);
          state_d = ST_REANCHOR_RANGE;
        end
      end else if (token.msg.reject != RJ_NONE) begin
        phase.rec_valid = 1'b1;
        phase.rec = one_record(reject_record(token, token.msg.reject));
      end else begin
        unique case (token.msg.msg_type)
          MSG_ADD: begin
            if (token.snapshot.state == INST_CLOSED) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(token, RJ_CLOSED));
            end else begin
              probe_insert_d = 1'b1;
              phase.oid_valid = 1'b1;
              phase.oid =
                  oid_request(OID_INSERT, TAG, token.msg.instrument, token.msg.order_id, '0);
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(LVL_BEST, TAG, token.msg.instrument,
                                        opposite(token.msg.side), '0, '0, '0);
              phase.lvl_next_valid = 1'b1;
              phase.lvl_next = level_request(LVL_LOOKUP, TAG, token.msg.instrument, token.msg.side,
                                             token.msg.price, '0, '0);
              state_d = ST_PROBE;
            end
          end
          // A modify looks up its order first, so the closed check waits for the target
          MSG_MODIFY: begin
            purpose_d = PURPOSE_MODIFY;
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_LOOKUP, TAG, token.msg.instrument, token.msg.order_id, '0);
            state_d = ST_TARGET_LOOKUP;
          end
          MSG_CANCEL: begin
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_LOOKUP, TAG, token.msg.instrument, token.msg.order_id, '0);
            state_d = ST_TARGET_LOOKUP;
          end
          default: begin
            record = message_record(REC_MASS_ACK, token, SIDE_BUY, 1'b0);
            record.order_id = '0;
            record.price = token.snapshot.generation;
            record.quantity = '0;
            record.code = CODE_W'(token.msg.mc_scope);
            record.aux = token.msg.mc_value;
            phase.rec_valid = 1'b1;
            phase.rec = one_record(record);
          end
        endcase
      end
    end

    // Next step once the phase has settled
    if (state_q != ST_IDLE && state_q != ST_RELEASE && phase_done) begin
      phase_start = 1'b1;

      if (fault_seen && !fault_sent_q) begin
        // Uncorrectable data: end the message here
        fault_sent_d = 1'b1;
        state_d = ST_FINISH;
        if (tok_q.kind == TOKEN_REANCHOR) begin
          phase.reanchor_valid  = 1'b1;
          phase.reanchor_result = REANCHOR_OUT_OF_BAND;
        end else begin
          terminal = (is_add || moved_out_q) && !resting_q;
          record = fault_record(tok_q, terminal);
          phase.rec_valid = 1'b1;
          phase.rec = one_record(record);
          if (owns_entry_q && !resting_q) begin
            phase.oid_valid = 1'b1;
            phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument, order_attr_q.order_id,
                                    entry_handle_q);
          end
        end
      end else begin
        unique case (state_q)

          // Add or requeue probe: best opposite, own level, order-ID entry
          ST_PROBE: begin
            best_price_d = probe_best_price;
            best_level_d = lvl_rsp_q[0].level;
            own_level_d  = lvl_rsp_q[1].level;
            own_rec_d    = lvl_rsp_q[1].record;
            if (probe_insert_q && oid_rsp_q.status == OID_OK) begin
              owns_entry_d   = 1'b1;
              entry_handle_d = '0;
            end
            probe_insert_d = 1'b0;
            check_code_d = halted ? RJ_HALTED : RJ_POST_ONLY;
            state_d = ST_FINISH;

            if (!probe_band_ok) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_PRICE_BAND));
            end else if (probe_insert_q && oid_rsp_q.status == OID_DUPLICATE) begin
              if (any_filter && oid_rsp_q.handle.valid) begin
                purpose_d = PURPOSE_DUPLICATE;
                target_handle_d = oid_rsp_q.handle;
                phase.bkt_valid = 1'b1;
                phase.bkt =
                    bucket_request(BKT_READ, TAG, tok_q.msg.instrument, oid_rsp_q.handle.bucket);
                state_d = ST_TARGET_READ;
              end else begin
                phase.rec_valid = 1'b1;
                phase.rec = one_record(reject_record(tok_q, RJ_DUPLICATE_ID));
              end
            end else if (probe_insert_q && oid_rsp_q.status != OID_OK) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_OID_FULL));
            end else if (probe_crossing) begin
              if (halted || (tok_q.msg.order_type == ORD_POST_ONLY)) begin
                if (any_filter) begin
                  phase.lvl_valid = 1'b1;
                  phase.lvl = level_request(
                    LVL_READ,
                    TAG,
                    tok_q.msg.instrument,
                    opposite(
                      order_side_q
                    ),
                    '0,
                    lvl_rsp_q[0].level,
                    '0
                  );
                  state_d = ST_CHECK_LEVEL;
                end else begin
                  phase.rec_valid = 1'b1;
                  phase.rec = one_record(reject_record(tok_q, check_code_d));
                end
              end else if (is_add && tok_q.msg.order_type == ORD_FOK) begin
                dry_d = 1'b1;
                phase.walk = 1'b1;
                state_d = ST_WALK;
              end else if (is_add) begin
                acked_d = 1'b1;
                phase.rec_valid = 1'b1;
                phase.rec = one_record(message_record(REC_ACK_ADD, tok_q, order_side_q, 1'b0));
                phase.rec.records[0].detail = tok_q.msg.order_type;
                state_d = ST_ACK;
              end else begin
                // Crossing requeue: leave the old level first so it cannot self-match
                removal = remove_order(TAG, target_level_q, target_rec_q, target_handle_q,
                                       target_quantity_q);
                phase.lvl_valid = 1'b1;
                phase.lvl = removal.level_req;
                phase.bkt_valid = 1'b1;
                phase.bkt = removal.bucket_req;
                if (tok_q.msg.price == target_rec_q.price) begin
                  // The order may rest at this level again after the sweep. We hold the
                  // delta until then, so the level sends one delta with its final totals.
                  held_valid_d = 1'b1;
                  held_delta_d = level_delta(tok_q, removal.after, removal.emptied);
                end else begin
                  phase.dlt_valid = 1'b1;
                  phase.dlt = level_delta(tok_q, removal.after, removal.emptied);
                end
                record = message_record(REC_ACK_MODIFY, tok_q, order_side_q, 1'b0);
                record.code = MOD_REQUEUED;
                phase.rec_valid = 1'b1;
                phase.rec = one_record(record);
                acked_d = 1'b1;
                moved_out_d = 1'b1;
                owns_entry_d = 1'b1;
                state_d = ST_MOVE_OUT;
              end
            end else if (is_add && tok_q.msg.order_type == ORD_FOK) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_FOK_UNFILLABLE));
            end else if (!can_rest) begin
              record = message_record(REC_ACK_ADD, tok_q, order_side_q, 1'b0);
              record.detail = tok_q.msg.order_type;
              phase.rec_valid = 1'b1;
              phase.rec = two_records(
                  record, expire_record(tok_q, order_side_q, tok_q.msg.quantity, RJ_NONE));
            end else if (probe_own_found) begin
              phase.bkt_valid = 1'b1;
              phase.bkt = place_request(
                TAG,
                tok_q.msg.instrument,
                lvl_rsp_q[1].level,
                lvl_rsp_q[1].record,
                1'b1,
                order_attr_q,
                quantity_q
              );
              placed_alloc_d = lvl_rsp_q[1].record.tail_free == '0;
              state_d = ST_REST_PLACE;
            end else begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(
                LVL_CREATE,
                TAG,
                tok_q.msg.instrument,
                order_side_q,
                tok_q.msg.price,
                '0,
                fresh_level(
                  tok_q.msg.instrument, order_side_q, tok_q.msg.price)
              );
              state_d = ST_REST_CREATE;
            end

            // Covered-order delta out once the check has moved on
            if (held_valid_q && state_d != ST_CHECK_LEVEL) begin
              held_valid_d = 1'b0;
              if (phase.dlt_valid) begin
                phase.dlt_next_valid = 1'b1;
                phase.dlt_next = held_delta_q;
              end else begin
                phase.dlt_valid = 1'b1;
                phase.dlt = held_delta_q;
              end
            end

            // An add that ends here gives back its pending entry
            if (state_d == ST_FINISH && owns_entry_d) begin
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument, order_attr_q.order_id,
                                      entry_handle_d);
            end
          end

          // Cancel, modify or duplicate target
          ST_TARGET_LOOKUP: begin
            if (oid_rsp_q.status == OID_OK && oid_rsp_q.handle.valid) begin
              target_handle_d = oid_rsp_q.handle;
              phase.bkt_valid = 1'b1;
              phase.bkt =
                  bucket_request(BKT_READ, TAG, tok_q.msg.instrument, oid_rsp_q.handle.bucket);
              state_d = ST_TARGET_READ;
            end else begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_UNKNOWN_ID));
              state_d = ST_FINISH;
            end
          end

          ST_TARGET_READ: begin
            target_attr_d = bkt_rsp_q.word.attr[target_handle_q.slot];
            target_quantity_d = bkt_rsp_q.word.status[target_handle_q.slot].quantity;
            target_level_d = bkt_rsp_q.word.link.level;
            if (bkt_rsp_q.word.status[target_handle_q.slot].valid
                && bkt_rsp_q.word.attr[target_handle_q.slot].order_id == tok_q.msg.order_id) begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(LVL_READ, TAG, tok_q.msg.instrument, SIDE_BUY, '0,
                                        bkt_rsp_q.word.link.level, '0);
              state_d = ST_TARGET_LEVEL;
            end else begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, unknown_code));
              state_d = ST_FINISH;
            end
          end

          ST_TARGET_LEVEL: begin
            target_rec_d = lvl_rsp_q[0].record;
            removal = remove_order(TAG, target_level_q, lvl_rsp_q[0].record, target_handle_q,
                                   target_quantity_q);
            state_d = ST_FINISH;
            if (!lvl_rsp_q[0].record.valid
                || lvl_rsp_q[0].record.instrument != tok_q.msg.instrument) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, unknown_code));
            end else if (target_cover.hit || purpose_q == PURPOSE_CANCEL) begin
              // Removal: a cancel, or an order swept away by an open filter
              phase.lvl_valid = 1'b1;
              phase.lvl = removal.level_req;
              phase.bkt_valid = 1'b1;
              phase.bkt = removal.bucket_req;
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument, target_attr_q.order_id,
                                      target_handle_q);
              phase.dlt_valid = 1'b1;
              phase.dlt = level_delta(tok_q, removal.after, removal.emptied);
              if (target_cover.hit) begin
                record = resting_record(REC_MASS_CANCEL, tok_q, lvl_rsp_q[0].record, target_attr_q,
                                        target_quantity_q);
                record.other = 64'(target_cover.generation);
              end else begin
                record = resting_record(REC_CANCEL, tok_q, lvl_rsp_q[0].record, target_attr_q,
                                        target_quantity_q);
              end
              phase.rec_valid = 1'b1;
              if (!target_cover.hit) begin
                phase.rec = one_record(record);
              end else if (purpose_q == PURPOSE_DUPLICATE) begin
                phase.rec = one_record(record);
                state_d   = ST_COVERED;
              end else begin
                phase.rec = two_records(record, reject_record(tok_q, RJ_UNKNOWN_ID));
              end
            end else if (purpose_q == PURPOSE_DUPLICATE) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_DUPLICATE_ID));
            end else if (closed) begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, RJ_CLOSED));
            end else if (lvl_rsp_q[0].record.price == tok_q.msg.price
                         && tok_q.msg.quantity <= target_quantity_q) begin
              // In place: keeps priority
              merged = lvl_rsp_q[0].record;
              merged.total_quantity = merged.total_quantity
                  - LEVEL_TOTAL_W'(target_quantity_q) + LEVEL_TOTAL_W'(tok_q.msg.quantity);
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(
                LVL_WRITE,
                TAG,
                tok_q.msg.instrument,
                merged.side,
                merged.price,
                target_level_q,
                merged
              );
              phase.bkt_valid = 1'b1;
              phase.bkt =
                  bucket_request(BKT_WRITE, TAG, tok_q.msg.instrument, target_handle_q.bucket);
              phase.bkt.slot = target_handle_q.slot;
              phase.bkt.enable.status[target_handle_q.slot] = 1'b1;
              phase.bkt.word.status[target_handle_q.slot].valid = 1'b1;
              phase.bkt.word.status[target_handle_q.slot].quantity = tok_q.msg.quantity;
              phase.dlt_valid = tok_q.msg.quantity != target_quantity_q;
              phase.dlt = level_delta(tok_q, merged, 1'b0);
              record = message_record(REC_ACK_MODIFY, tok_q, merged.side, 1'b0);
              record.code = MOD_IN_PLACE;
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
            end else begin
              // Requeue: probe the new place with the resting order's identity
              order_attr_d = target_attr_q;
              order_attr_d.stamp = generation;
              order_side_d = lvl_rsp_q[0].record.side;
              quantity_d = tok_q.msg.quantity;
              entry_handle_d = target_handle_q;
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(LVL_BEST, TAG, tok_q.msg.instrument,
                                        opposite(lvl_rsp_q[0].record.side), '0, '0, '0);
              phase.lvl_next_valid = 1'b1;
              phase.lvl_next = level_request(
                LVL_LOOKUP,
                TAG,
                tok_q.msg.instrument,
                lvl_rsp_q[0].record.side,
                tok_q.msg.price,
                '0,
                '0
              );
              state_d = ST_PROBE;
            end
          end

          // Covered-order check behind a halted or post-only crossing test
          ST_CHECK_LEVEL: begin
            victim_rec_d = lvl_rsp_q[0].record;
            victim_bucket_d = lvl_rsp_q[0].record.head;
            phase.bkt_valid = 1'b1;
            phase.bkt =
                bucket_request(BKT_READ, TAG, tok_q.msg.instrument, lvl_rsp_q[0].record.head);
            state_d = ST_CHECK_BUCKET;
          end

          ST_CHECK_BUCKET: begin
            state_d = ST_FINISH;
            if (!victim_pick.found && bkt_rsp_q.word.link.has_next) begin
              victim_bucket_d = bkt_rsp_q.word.link.next;
              phase.bkt_valid = 1'b1;
              phase.bkt =
                  bucket_request(BKT_READ, TAG, tok_q.msg.instrument, bkt_rsp_q.word.link.next);
              state_d = ST_CHECK_BUCKET;
            end else if (victim_pick.found && victim_cover.hit) begin
              new_handle = '{valid: 1'b1, bucket: victim_bucket_q, slot: victim_pick.slot};
              removal = remove_order(
                TAG,
                best_level_q,
                victim_rec_q,
                new_handle,
                bkt_rsp_q.word.status[victim_pick.slot].quantity
              );
              phase.lvl_valid = 1'b1;
              phase.lvl = removal.level_req;
              phase.bkt_valid = 1'b1;
              phase.bkt = removal.bucket_req;
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument, victim_attr.order_id,
                                      new_handle);

              // Several covered orders can go from one level, so we send a level's delta
              // only when the check moves to another level or the message ends.
              held_valid_d = 1'b1;
              held_delta_d = level_delta(tok_q, removal.after, removal.emptied);
              phase.dlt_valid = held_valid_q && !same_level(held_delta_q, held_delta_d);
              phase.dlt = held_delta_q;

              record = resting_record(
                REC_MASS_CANCEL,
                tok_q,
                victim_rec_q,
                victim_attr,
                bkt_rsp_q.word.status[victim_pick.slot].quantity
              );
              record.other = 64'(victim_cover.generation);
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
              state_d = ST_COVERED;
            end else begin
              phase.rec_valid = 1'b1;
              phase.rec = one_record(reject_record(tok_q, check_code_q));
              if (owns_entry_q) begin
                phase.oid_valid = 1'b1;
                phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument,
                                        order_attr_q.order_id, entry_handle_q);
              end
            end
          end

          // A covered order is gone, so run the probe again
          ST_COVERED: begin
            probe_insert_d = is_add && !owns_entry_q;
            if (is_add && !owns_entry_q) begin
              phase.oid_valid = 1'b1;
              phase.oid =
                  oid_request(OID_INSERT, TAG, tok_q.msg.instrument, tok_q.msg.order_id, '0);
            end
            phase.lvl_valid = 1'b1;
            phase.lvl = level_request(LVL_BEST, TAG, tok_q.msg.instrument, opposite(order_side_q),
                                      '0, '0, '0);
            phase.lvl_next_valid = 1'b1;
            phase.lvl_next = level_request(LVL_LOOKUP, TAG, tok_q.msg.instrument, order_side_q,
                                           tok_q.msg.price, '0, '0);
            state_d = ST_PROBE;
          end

          ST_ACK, ST_MOVE_OUT: begin
            dry_d = 1'b0;
            phase.walk = 1'b1;
            state_d = ST_WALK;
          end

          // Sweep return
          ST_WALK: begin
            state_d = ST_FINISH;
            if (dry_q) begin
              if (walk_rsp_q.fillable) begin
                acked_d = 1'b1;
                record = message_record(REC_ACK_ADD, tok_q, order_side_q, 1'b0);
                record.detail = tok_q.msg.order_type;
                phase.rec_valid = 1'b1;
                phase.rec = one_record(record);
                state_d = ST_ACK;
              end else begin
                phase.rec_valid = 1'b1;
                phase.rec = one_record(reject_record(tok_q, RJ_FOK_UNFILLABLE));
              end
            end else if (!walk_rsp_q.aggressor_ended && walk_rsp_q.remaining != '0) begin
              quantity_d = walk_rsp_q.remaining;
              if (can_rest) begin
                phase.lvl_valid = 1'b1;
                phase.lvl = level_request(LVL_LOOKUP, TAG, tok_q.msg.instrument, order_side_q,
                                          tok_q.msg.price, '0, '0);
                state_d = ST_REST_LOOKUP;
              end else begin
                record = expire_record(tok_q, order_side_q, walk_rsp_q.remaining, RJ_NONE);
                phase.rec_valid = 1'b1;
                phase.rec = one_record(record);
              end
            end
            if (state_d == ST_FINISH) begin
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument, order_attr_q.order_id,
                                      entry_handle_q);
            end
          end

          ST_REST_LOOKUP: begin
            own_level_d = lvl_rsp_q[0].level;
            own_rec_d   = lvl_rsp_q[0].record;
            if (lvl_rsp_q[0].status == LVL_OK) begin
              phase.bkt_valid = 1'b1;
              phase.bkt = place_request(
                TAG,
                tok_q.msg.instrument,
                lvl_rsp_q[0].level,
                lvl_rsp_q[0].record,
                1'b1,
                order_attr_q,
                quantity_q
              );
              placed_alloc_d = lvl_rsp_q[0].record.tail_free == '0;
              state_d = ST_REST_PLACE;
            end else begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(
                LVL_CREATE,
                TAG,
                tok_q.msg.instrument,
                order_side_q,
                tok_q.msg.price,
                '0,
                fresh_level(
                  tok_q.msg.instrument, order_side_q, tok_q.msg.price)
              );
              state_d = ST_REST_CREATE;
            end
          end

          ST_REST_CREATE: begin
            if (lvl_rsp_q[0].status == LVL_OK) begin
              created_d = 1'b1;
              own_level_d = lvl_rsp_q[0].level;
              own_rec_d = fresh_level(tok_q.msg.instrument, order_side_q, tok_q.msg.price);
              placed_alloc_d = 1'b1;
              phase.bkt_valid = 1'b1;
              phase.bkt = place_request(TAG, tok_q.msg.instrument, lvl_rsp_q[0].level, '0, 1'b0,
                                        order_attr_q, quantity_q);
              state_d = ST_REST_PLACE;
            end else begin
              state_d  = ST_FINISH;
              terminal = is_add || moved_out_q;
              if (acked_q && terminal) begin
                record = expire_record(tok_q, order_side_q, quantity_q, RJ_LEVEL_FULL);
              end else begin
                record = reject_record(tok_q, RJ_LEVEL_FULL);
              end
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
              if (owns_entry_q) begin
                phase.oid_valid = 1'b1;
                phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument,
                                        order_attr_q.order_id, entry_handle_q);
              end
            end
          end

          ST_REST_PLACE: begin
            state_d = ST_FINISH;
            if (bkt_rsp_q.status == BKT_OK) begin
              new_handle = '{valid: 1'b1, bucket: bkt_rsp_q.bucket, slot: bkt_rsp_q.slot};
              placed = level_add(own_rec_q, placed_alloc_q, bkt_rsp_q.bucket, bkt_rsp_q.slot,
                                 quantity_q);
              resting_d = 1'b1;
              entry_handle_d = new_handle;
              phase.oid_valid = 1'b1;
              phase.oid = oid_request(OID_SET_HANDLE, TAG, tok_q.msg.instrument,
                                      order_attr_q.order_id, new_handle);
              phase.lvl_valid = 1'b1;
              phase.dlt_valid = 1'b1;
              if (!is_modify || moved_out_q) begin
                phase.lvl = level_request(
                  LVL_WRITE,
                  TAG,
                  tok_q.msg.instrument,
                  order_side_q,
                  tok_q.msg.price,
                  own_level_q,
                  placed
                );
                phase.dlt = level_delta(tok_q, placed, 1'b0);
                if (held_valid_q && same_level(held_delta_q, phase.dlt)) held_valid_d = 1'b0;
                if (!acked_q) begin
                  acked_d = 1'b1;
                  record = message_record(REC_ACK_ADD, tok_q, order_side_q, 1'b0);
                  record.detail = tok_q.msg.order_type;
                  phase.rec_valid = 1'b1;
                  phase.rec = one_record(record);
                end
              end else begin
                // Non-crossing requeue: the new slot is held, now the old one goes
                record = message_record(REC_ACK_MODIFY, tok_q, order_side_q, 1'b0);
                record.code = MOD_REQUEUED;
                phase.rec_valid = 1'b1;
                phase.rec = one_record(record);
                if (own_level_q == target_level_q) begin
                  merged = level_remove(placed, target_handle_q, target_quantity_q);
                  phase.lvl = level_request(
                    LVL_WRITE,
                    TAG,
                    tok_q.msg.instrument,
                    order_side_q,
                    tok_q.msg.price,
                    own_level_q,
                    merged
                  );
                  phase.bkt_valid = 1'b1;
                  phase.bkt =
                      bucket_request(BKT_WRITE, TAG, tok_q.msg.instrument, target_handle_q.bucket);
                  phase.bkt.slot = target_handle_q.slot;
                  phase.bkt.enable.status[target_handle_q.slot] = 1'b1;
                  phase.dlt = level_delta(tok_q, merged, 1'b0);
                end else begin
                  old_removal = remove_order(TAG, target_level_q, target_rec_q, target_handle_q,
                                             target_quantity_q);
                  phase.lvl = old_removal.level_req;
                  phase.lvl_next_valid = 1'b1;
                  phase.lvl_next = level_request(
                    LVL_WRITE,
                    TAG,
                    tok_q.msg.instrument,
                    order_side_q,
                    tok_q.msg.price,
                    own_level_q,
                    placed
                  );
                  phase.bkt_valid = 1'b1;
                  phase.bkt = old_removal.bucket_req;
                  phase.dlt = level_delta(tok_q, old_removal.after, old_removal.emptied);
                  phase.dlt_next_valid = 1'b1;
                  phase.dlt_next = level_delta(tok_q, placed, 1'b0);
                end
              end
            end else begin
              // No bucket: undo a level we created and give up the order
              if (created_q) begin
                phase.lvl_valid = 1'b1;
                phase.lvl = level_request(
                  LVL_DELETE,
                  TAG,
                  tok_q.msg.instrument,
                  order_side_q,
                  tok_q.msg.price,
                  own_level_q,
                  own_rec_q
                );
              end
              terminal = is_add || moved_out_q;
              if (acked_q && terminal) begin
                record = expire_record(tok_q, order_side_q, quantity_q, RJ_BUCKET_FULL);
              end else begin
                record = reject_record(tok_q, RJ_BUCKET_FULL);
              end
              phase.rec_valid = 1'b1;
              phase.rec = one_record(record);
              if (owns_entry_q) begin
                phase.oid_valid = 1'b1;
                phase.oid = oid_request(OID_DELETE, TAG, tok_q.msg.instrument,
                                        order_attr_q.order_id, entry_handle_q);
              end
            end
          end

          // Band re-anchor
          ST_REANCHOR_RANGE: begin
            if (lvl_rsp_q[0].status != LVL_OK || (in_band(
                    lvl_rsp_q[0].low, tok_q.reanchor.anchor
                ) && in_band(
                    lvl_rsp_q[0].high, tok_q.reanchor.anchor
                ))) begin
              phase.lvl_valid = 1'b1;
              phase.lvl = level_request(
                LVL_SET_ANCHOR,
                TAG,
                tok_q.msg.instrument,
                tok_q.reanchor.side,
                tok_q.reanchor.anchor,
                '0,
                '0
              );
              state_d = ST_REANCHOR_SET;
            end else begin
              phase.reanchor_valid = 1'b1;
              phase.reanchor_result = REANCHOR_OUT_OF_BAND;
              state_d = ST_FINISH;
            end
          end

          ST_REANCHOR_SET: begin
            phase.reanchor_valid = 1'b1;
            phase.reanchor_result = REANCHOR_APPLIED;
            state_d = ST_FINISH;
          end

          // Held delta out
          ST_FINISH: begin
            state_d = ST_RELEASE;
            if (held_valid_q) begin
              held_valid_d = 1'b0;
              phase.dlt_valid = 1'b1;
              phase.dlt = held_delta_q;
              state_d = ST_FINISH;
            end
          end

          default: state_d = ST_RELEASE;
        endcase
      end
    end

    if (state_q == ST_RELEASE && release_grant) state_d = ST_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      fault_sent_q <= 1'b0;
      held_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      fault_sent_q <= fault_sent_d;
      held_valid_q <= held_valid_d;
    end
  end

  // Payload and message registers need no reset
  always_ff @(posedge clk) begin
    tok_q <= tok_d;
    purpose_q <= purpose_d;
    order_attr_q <= order_attr_d;
    order_side_q <= order_side_d;
    quantity_q <= quantity_d;
    probe_insert_q <= probe_insert_d;
    owns_entry_q <= owns_entry_d;
    entry_handle_q <= entry_handle_d;
    acked_q <= acked_d;
    resting_q <= resting_d;
    moved_out_q <= moved_out_d;
    dry_q <= dry_d;
    check_code_q <= check_code_d;
    held_delta_q <= held_delta_d;
    best_price_q <= best_price_d;
    best_level_q <= best_level_d;
    own_level_q <= own_level_d;
    own_rec_q <= own_rec_d;
    created_q <= created_d;
    placed_alloc_q <= placed_alloc_d;
    target_handle_q <= target_handle_d;
    target_attr_q <= target_attr_d;
    target_quantity_q <= target_quantity_d;
    target_level_q <= target_level_d;
    target_rec_q <= target_rec_d;
    victim_rec_q <= victim_rec_d;
    victim_bucket_q <= victim_bucket_d;
  end

  ldw_update_phase u_phase (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (phase_start),
      .clear_fault    (state_q == ST_IDLE && load),
      .phase          (phase),
      .done           (phase_done),
      .fault_seen     (fault_seen),
      .oid_req_valid  (oid_req_valid),
      .oid_req        (oid_req),
      .oid_req_accept (oid_req_accept),
      .oid_rsp_valid  (oid_rsp_valid),
      .oid_rsp        (oid_rsp),
      .lvl_req_valid  (lvl_req_valid),
      .lvl_req        (lvl_req),
      .lvl_req_accept (lvl_req_accept),
      .lvl_rsp_valid  (lvl_rsp_valid),
      .lvl_rsp        (lvl_rsp),
      .bkt_req_valid  (bkt_req_valid),
      .bkt_req        (bkt_req),
      .bkt_req_accept (bkt_req_accept),
      .bkt_rsp_valid  (bkt_rsp_valid),
      .bkt_rsp        (bkt_rsp),
      .walk_request   (walk_request),
      .walk_grant     (walk_grant),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp       (walk_rsp),
      .rec_valid      (rec_valid),
      .rec_beat       (rec_beat),
      .rec_accept     (rec_accept),
      .dlt_valid      (dlt_valid),
      .dlt            (dlt),
      .dlt_accept     (dlt_accept),
      .reanchor_valid (reanchor_valid),
      .reanchor_result(reanchor_result),
      .reanchor_accept(reanchor_accept),
      .oid_rsp_q      (oid_rsp_q),
      .lvl_rsp_q      (lvl_rsp_q),
      .bkt_rsp_q      (bkt_rsp_q),
      .walk_rsp_q     (walk_rsp_q)
  );

  assign idle = state_q == ST_IDLE;
  assign release_request = state_q == ST_RELEASE;

endmodule
