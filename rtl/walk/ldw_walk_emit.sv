// Back end of one walk context. For each filled bucket it sends the records
// (two per beat) and one order-ID delete row, and it keeps the totals of the
// level being swept. Fully consumed buckets at the head of the chain have
// their ended slots cleared and are freed with one chain free when the sweep
// leaves the level, or, when the level is emptied, handed to the context,
// which frees the chain only after the level's delete is answered LVL_OK.
// All-hole buckets behind a surviving bucket are unlinked a run at a time:
// the survivor's write-back is held until the bucket after it is known, so the
// new next pointer rides in the same write and the run goes back in one chain
// free. The level's tail is never unlinked, it only goes with its level.
module ldw_walk_emit
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              dry,
    input  logic              in_valid,
    output logic              in_ready,
    input  walk_result_t      in_result,
    input  logic              level_valid,
    output logic              level_ready,
    input  walk_level_t       level,
    output logic              rec_valid,
    input  logic              rec_ready,
    output walk_beat_t        rec_beat,
    output logic              del_valid,
    input  logic              del_ready,
    output walk_delete_t      del_row,
    output logic              op_valid,
    input  logic              op_ready,
    output walk_bucket_op_t   op,
    output logic              free_valid,
    input  logic              free_ready,
    output chain_t            free_chain,
    output logic              lvl_valid,
    input  logic              lvl_ready,
    output walk_level_write_t lvl_req,
    output logic              dlt_valid,
    input  logic              dlt_ready,
    output walk_delta_t       dlt_delta,
    output logic              busy
);

  typedef enum logic [2:0] {
    STEP_SLOTS = 3'd0,
    STEP_REST  = 3'd1,
    STEP_FLUSH = 3'd2,
    STEP_RUN   = 3'd3,
    STEP_LEVEL = 3'd4
  } step_e;

  // Held bucket
  logic                                held;
  walk_result_t                        result;
  step_e                               step;
  step_e                               step_after;
  logic                                step_last;
  logic                                step_fire;
  logic                                load;
  logic                                slots_fire;
  logic                                level_fire;
  logic                                fold;
  logic                                active;
  logic                                leave;

  // Level being swept
  walk_level_t                         current;
  logic            [LEVEL_COUNT_W-1:0] ended_count;
  logic                                removed_any;
  logic            [LEVEL_TOTAL_W-1:0] level_total;
  logic                                pending_valid;
  sum_t                                pending_removed;
  logic            [CHAIN_COUNT_W-1:0] prefix_count;
  bucket_t                             prefix_head;
  bucket_t                             prefix_last;
  bucket_t                             prefix_next;
  logic            [CHAIN_COUNT_W-1:0] unlinked_count;
  logic                                tail_seen;
  logic            [   SLOT_COUNT-1:0] tail_free;

  // Last surviving bucket and its held write-back
  logic                                survivor_seen;
  bucket_t                             survivor;
  bucket_link_t                        survivor_link;
  logic            [   SLOT_COUNT-1:0] survivor_enable;
  slot_status_t    [   SLOT_COUNT-1:0] survivor_status;

  // All-hole buckets behind the survivor, waiting to be unlinked
  logic            [CHAIN_COUNT_W-1:0] run_count;
  bucket_t                             run_head;
  bucket_t                             run_last;
  logic                                run_has_next;
  bucket_t                             run_next;

  // Bucket outcome
  walk_record_t    [   SLOT_COUNT-1:0] records;
  logic            [   SLOT_COUNT-1:0] has_record;
  walk_record_t    [   SLOT_COUNT-1:0] packed_records;
  logic            [              2:0] record_count;
  logic            [   SLOT_COUNT-1:0] valid_after;
  logic            [   SLOT_COUNT-1:0] changed;
  logic            [   SLOT_COUNT-1:0] ended;
  slot_status_t    [   SLOT_COUNT-1:0] status_after;
  walk_delete_t                        deletes;
  sum_t                                removed;
  logic            [              2:0] ended_here;
  logic            [   SLOT_COUNT-1:0] taken;
  logic                                empty_after;
  logic                                absorb;
  logic                                join_run;
  logic                                survive;
  logic                                flush_needed;
  walk_bucket_op_t                     flush_op;
  walk_bucket_op_t                     clear_op;
  walk_bucket_op_t                     run_op;
  walk_bucket_op_t                     prefix_op;

  // Level outcome
  logic                                emptied;
  walk_level_t                         after;
  logic                                record_changed;
  logic                                totals_changed;
  logic            [LEVEL_TOTAL_W-1:0] total_after;

  // Step wants
  logic                                rec_want;
  logic                                del_want;
  logic                                op_want;
  logic                                free_want;
  logic                                lvl_want;
  logic                                dlt_want;

  assign active = !dry && !result.bucket.fault;
  assign leave  = result.level_done && !dry;

  // Records in time order
  always_comb begin
    for (int p = 0; p < SLOT_COUNT; p++) begin
      records[p] = '0;
      records[p].aggressor_end = result.fills[p].aggressor_end;
      records[p].resting_end = result.fills[p].resting_end;
      records[p].order_id = result.bucket.slots[p].order_id;
      records[p].quantity = result.fills[p].resting_take;
      if (result.bucket.slots[p].action == ACT_TRADE) begin
        records[p].outcome = OUT_TRADE;
      end else if (result.bucket.slots[p].action == ACT_COVERED) begin
        records[p].outcome = OUT_COVERED;
        records[p].value   = result.bucket.slots[p].generation;
      end else begin
        records[p].outcome = OUT_STP;
        records[p].value   = result.fills[p].aggressor_take;
      end
      has_record[p] = result.fills[p].met && active;
    end
  end

  // Squeeze out the slots without a record
  always_comb begin
    logic [2:0] rank;
    packed_records = '0;
    rank = '0;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      for (int k = 0; k < SLOT_COUNT; k++) begin
        if (has_record[p] && rank == 3'(k)) begin
          packed_records[k] = records[p];
        end
      end
      rank = rank + 3'(has_record[p]);
    end
    record_count = rank;
  end

  // Slot status after the fill, by physical slot
  always_comb begin
    valid_after = '0;
    changed = '0;
    ended = '0;
    status_after = '0;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (result.bucket.slots[p].slot == SLOT_W'(s) && result.bucket.slots[p].action != ACT_HOLE) begin
          valid_after[s] = !(result.fills[p].met && result.fills[p].resting_end);
          changed[s] = result.fills[p].met && (result.fills[p].resting_end || result.fills[p].resting_take != '0);
          ended[s] = result.fills[p].met && result.fills[p].resting_end;
          status_after[s].valid = valid_after[s];
          status_after[s].quantity = valid_after[s] ? result.bucket.slots[p].quantity - result.fills[p].resting_take : '0;
        end
      end
    end
    ended_here = 3'($countones(ended));
    for (int p = 0; p < SLOT_COUNT; p++) begin
      taken[p] = result.fills[p].resting_take != '0;
    end
    removed = (SUM_W'(result.fills[0].resting_take) + SUM_W'(result.fills[1].resting_take))
        + (SUM_W'(result.fills[2].resting_take) + SUM_W'(result.fills[3].resting_take));
  end

  // Deletes stay in time order, each naming its own slot
  always_comb begin
    deletes = '0;
    deletes.bucket = result.bucket.bucket;
    for (int p = 0; p < SLOT_COUNT; p++) begin
      deletes.valid[p] = result.bucket.slots[p].action != ACT_HOLE && result.fills[p].met
          && result.fills[p].resting_end;
      deletes.slot[p] = result.bucket.slots[p].slot;
      deletes.order_id[p] = result.bucket.slots[p].order_id;
    end
  end

  // What happens to the bucket
  assign empty_after = valid_after == '0;
  assign absorb = active && empty_after && !survivor_seen;
  assign join_run = active && empty_after && survivor_seen && !result.bucket.tail;
  assign survive = active && !absorb && !join_run;

  // Held write-back of the survivor, with the link past any run behind it
  assign flush_needed = survivor_seen && (survivor_enable != '0 || run_count != '0);

  always_comb begin
    flush_op = '0;
    flush_op.bucket = survivor;
    flush_op.status_enable = survivor_enable;
    flush_op.link_enable = run_count != '0;
    flush_op.status = survivor_status;
    flush_op.link = survivor_link;
    flush_op.link.has_next = run_has_next;
    flush_op.link.next = run_next;

    // A consumed bucket is cleared even though its chain is freed later. If
    // the level's delete fails, the chain stays with the level and must not
    // show the orders the sweep removed.
    clear_op = '0;
    clear_op.bucket = result.bucket.bucket;
    clear_op.status_enable = changed;
    clear_op.status = status_after;

    run_op = '0;
    run_op.free = 1'b1;
    run_op.bucket = run_head;
    run_op.tail = run_last;
    run_op.count = run_count;

    prefix_op = '0;
    prefix_op.free = 1'b1;
    prefix_op.bucket = prefix_head;
    prefix_op.tail = prefix_last;
    prefix_op.count = prefix_count;

    // An emptied level may end in all-hole buckets the sweep never reached,
    // so its whole chain is taken from the record
    free_chain.head = current.head;
    free_chain.tail = current.tail;
    free_chain.count = current.bucket_count;
  end

  // Level record when the sweep leaves it
  always_comb begin
    emptied = ended_count == current.order_count;
    total_after = level_total - LEVEL_TOTAL_W'(pending_valid ? pending_removed : '0);
    after = current;
    after.order_count = current.order_count - ended_count;
    after.total_quantity = total_after;
    after.bucket_count = current.bucket_count - prefix_count - unlinked_count;
    if (prefix_count != '0) begin
      after.head = prefix_next;
    end
    if (tail_seen) begin
      after.tail_free = tail_free;
    end
    totals_changed = ended_count != '0 || removed_any;
    record_changed = totals_changed || prefix_count != '0 || unlinked_count != '0
        || after.tail_free != current.tail_free;

    // A delete carries the whole chain, which the level keeps if it faults
    lvl_req.remove = emptied;
    lvl_req.entry = after;
    if (emptied) begin
      lvl_req.entry.order_count = '0;
      lvl_req.entry.total_quantity = '0;
      lvl_req.entry.head = current.head;
      lvl_req.entry.tail = current.tail;
      lvl_req.entry.bucket_count = current.bucket_count;
    end

    dlt_delta = '0;
    dlt_delta.price = current.price;
    if (!emptied) begin
      dlt_delta.total_quantity = total_after;
      dlt_delta.order_count = (after.order_count > LEVEL_COUNT_W'({COUNT_SAT_W{1'b1}}))
          ? '1 : after.order_count[COUNT_SAT_W-1:0];
    end
  end

  // What each step sends
  always_comb begin
    rec_want = 1'b0;
    del_want = 1'b0;
    op_want = 1'b0;
    free_want = 1'b0;
    lvl_want = 1'b0;
    dlt_want = 1'b0;
    rec_beat = '0;
    rec_beat.price = current.price;
    op = flush_op;
    del_row = deletes;
    unique case (step)
      STEP_SLOTS: begin
        rec_want = record_count != '0;
        rec_beat.count = (record_count > 3'd1) ? 2'd2 : 2'(record_count);
        rec_beat.records[0] = packed_records[0];
        rec_beat.records[1] = packed_records[1];
        del_want = active && ended != '0;
        op_want = (survive && flush_needed) || (absorb && changed != '0);
        if (absorb) begin
          op = clear_op;
        end
      end
      STEP_REST: begin
        rec_want = record_count > 3'd2;
        rec_beat.count = (record_count > 3'd3) ? 2'd2 : 2'd1;
        rec_beat.records[0] = packed_records[2];
        rec_beat.records[1] = packed_records[3];
        op_want = survive && run_count != '0;
        op = run_op;
      end
      STEP_FLUSH: begin
        op_want = flush_needed;
      end
      STEP_RUN: begin
        op_want = run_count != '0;
        op = run_op;
      end
      default: begin
        lvl_want = record_changed || emptied;
        dlt_want = totals_changed || emptied;
        op_want = prefix_count != '0 && !emptied;
        free_want = emptied;
        op = prefix_op;
      end
    endcase
  end

  // A step goes when every port it uses can take its part in the same cycle
  assign step_fire = held && (!rec_want || rec_ready) && (!del_want || del_ready)
      && (!op_want || op_ready) && (!free_want || free_ready) && (!lvl_want || lvl_ready)
      && (!dlt_want || dlt_ready);
  assign rec_valid = rec_want && step_fire;
  assign del_valid = del_want && step_fire;
  assign op_valid = op_want && step_fire;
  assign free_valid = free_want && step_fire;
  assign lvl_valid = lvl_want && step_fire;
  assign dlt_valid = dlt_want && step_fire;

  always_comb begin
    step_after = STEP_FLUSH;
    step_last  = !leave;
    unique case (step)
      STEP_SLOTS: begin
        if (record_count > 3'd2 || (survive && run_count != '0)) begin
          step_after = STEP_REST;
          step_last  = 1'b0;
        end
      end
      STEP_FLUSH: begin
        step_after = STEP_RUN;
        step_last  = 1'b0;
      end
      STEP_RUN: begin
        step_after = STEP_LEVEL;
        step_last  = 1'b0;
      end
      STEP_LEVEL: step_last = 1'b1;
      default: ;
    endcase
  end

  // A bucket that opens a level waits for the level's entry
  assign load = in_valid && (!held || (step_fire && step_last))
      && (!in_result.bucket.first || level_valid);
  assign in_ready = load;
  assign level_ready = load && in_result.bucket.first;
  assign busy = held;

  // The removed quantity of a bucket is folded into the level total one cycle
  // later, to keep the four-slot sum and the 48-bit subtract in separate
  // cycles. The level step subtracts a sum that is still pending itself.
  assign slots_fire = held && step == STEP_SLOTS && step_fire && active;
  assign level_fire = held && step == STEP_LEVEL && step_fire;
  assign fold = pending_valid && !(held && step == STEP_LEVEL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      step <= STEP_SLOTS;
      pending_valid <= 1'b0;
    end else begin
      if (load) begin
        held <= 1'b1;
        step <= STEP_SLOTS;
      end else if (step_fire) begin
        if (step_last) begin
          held <= 1'b0;
        end else begin
          step <= step_after;
        end
      end

      if (slots_fire) begin
        pending_valid <= 1'b1;
      end else if (level_fire || fold) begin
        pending_valid <= 1'b0;
      end
    end
  end

  // Level accounting
  always_ff @(posedge clk) begin
    if (load) begin
      result <= in_result;
    end
    if (slots_fire) begin
      pending_removed <= removed;
    end
    if (fold) begin
      level_total <= level_total - LEVEL_TOTAL_W'(pending_removed);
    end

    if (load && in_result.bucket.first) begin
      current <= level;
      level_total <= level.total_quantity;
      ended_count <= '0;
      removed_any <= 1'b0;
      prefix_count <= '0;
      unlinked_count <= '0;
      survivor_seen <= 1'b0;
      survivor_enable <= '0;
      run_count <= '0;
      tail_seen <= 1'b0;
    end else if (slots_fire) begin
      ended_count <= ended_count + LEVEL_COUNT_W'(ended_here);
      removed_any <= removed_any || taken != '0;
      if (result.bucket.tail) begin
        tail_seen <= 1'b1;
        tail_free <= ~valid_after;
      end
      if (absorb) begin
        if (prefix_count == '0) begin
          prefix_head <= result.bucket.bucket;
        end
        prefix_last  <= result.bucket.bucket;
        prefix_next  <= result.bucket.link.next;
        prefix_count <= prefix_count + 1'b1;
      end else if (join_run) begin
        if (run_count == '0) begin
          run_head <= result.bucket.bucket;
        end
        run_last <= result.bucket.bucket;
        run_has_next <= result.bucket.link.has_next;
        run_next <= result.bucket.link.next;
        run_count <= run_count + 1'b1;
        unlinked_count <= unlinked_count + 1'b1;
      end else begin
        survivor_seen <= 1'b1;
        survivor <= result.bucket.bucket;
        survivor_link <= result.bucket.link;
        survivor_enable <= changed;
        survivor_status <= status_after;
      end
    end

    // The run behind the previous survivor goes back once its free is sent
    if (step_fire && op_want && (step == STEP_REST || step == STEP_RUN)) begin
      run_count <= '0;
    end
  end

endmodule
