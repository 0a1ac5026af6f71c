// Classification and plan of one bucket of the level chain. A valid slot is
// covered when a joined filter of the level matches it and the order is older
// than the filter, and the oldest such filter names the cancel. The plan says
// whether the bucket is kept, rewritten, unlinked or merged into its
// predecessor, and lists the records, deletes and moves that go with it. A
// slot whose owner cannot be known is cleared, and a bucket whose link does
// not decode becomes the tail.
module ldw_purge_plan
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
(
    input filter_t      filters      [FILTER_COUNT],
    input filter_age_t  older,
    input filter_mask_t level_mask,
    input filter_mask_t level_hit,
    input logic         level_compact,
    input bucket_t      tail,

    input bucket_t                                     current,
    input bucket_word_t                                word,
    input slot_mask_t                                  damaged,
    input slot_mask_t                                  attr_bad,
    input logic                                        link_bad,
    input slot_mask_t                                  covered,
    input logic         [SLOT_COUNT-1:0][FILTER_W-1:0] cover_filter,

    input logic         prev_valid,
    input bucket_t      prev,
    input bucket_link_t prev_link,
    input slot_mask_t   prev_live,

    output slot_mask_t                                  slot_hit,
    output logic         [SLOT_COUNT-1:0][FILTER_W-1:0] slot_filter,
    output bucket_plan_t                                plan
);

  // A slot whose status word, or whose attribute word under a valid status,
  // does not decode counts as empty
  slot_mask_t valid_mask;
  slot_mask_t unknown;
  slot_list_t order;

  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      unknown[s] = damaged[s] || (attr_bad[s] && word.status[s].valid);
      valid_mask[s] = word.status[s].valid && !unknown[s];
    end
  end

  // The time order of a bucket whose link is lost is unknown, so its slots
  // are taken in index order
  always_comb begin
    for (int p = 0; p < SLOT_COUNT; p++) begin
      order[p] = link_bad ? SLOT_W'(p) : word.link.order[p];
    end
  end

  // Slot coverage by the level's joined filters. The oldest covering filter
  // names the mass cancel, as in the walk.
  always_comb begin
    logic [SLOT_COUNT-1:0][FILTER_COUNT-1:0] hit;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        hit[s][f] = level_mask[f] && filter_in_scope(filters[f], word.attr[s], level_hit[f]) &&
            gen_older(word.attr[s].stamp, filters[f].generation);
      end
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      slot_hit[s] = valid_mask[s] && hit[s] != '0;
      slot_filter[s] = '0;
      for (int f = FILTER_COUNT - 1; f >= 0; f--) begin
        if (hit[s][f] && (hit[s] & older[f]) == '0) slot_filter[s] = FILTER_W'(f);
      end
    end
  end

  // Bucket plan
  always_comb begin
    slot_mask_t  live;
    slot_mask_t  free;
    slot_count_t live_count;
    slot_count_t prev_count;
    slot_list_t  prev_order;
    slot_list_t  merged_order;
    slot_count_t placed;
    logic        unlink;
    logic        merge;

    live = valid_mask & ~covered;
    live_count = slot_popcount(live);
    prev_count = slot_popcount(prev_live);

    plan = '0;
    plan.bucket = current;
    plan.is_tail = current == tail || link_bad;
    plan.relink = link_bad;
    plan.prev_valid = prev_valid;
    plan.prev = prev;
    plan.cleared = covered | unknown;
    plan.deleted = covered | (damaged & ~attr_bad);
    plan.live = live;
    plan.live_count = live_count;
    plan.record_slot = time_ordered(order, covered);
    plan.record_count = slot_popcount(covered);
    plan.move_from = time_ordered(order, live);
    plan.move_count = live_count;

    unlink = live == '0 && !plan.is_tail;
    merge = !unlink && level_compact && prev_valid && !link_bad
        && {1'b0, prev_count} + {1'b0, live_count} <= ($bits(slot_count_t) + 1)'(SLOT_COUNT);
    if (unlink) begin
      plan.action = ACT_UNLINK;
    end else if (merge) begin
      plan.action = ACT_MERGE;
    end else if (plan.cleared != '0 || link_bad) begin
      plan.action = ACT_WRITE;
    end else begin
      plan.action = ACT_KEEP;
    end

    // Moved orders take the predecessor's free slots, lowest first
    free   = ~prev_live;
    placed = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (free[s] && placed < live_count) begin
        plan.move_to[placed[SLOT_W-1:0]] = SLOT_W'(s);
        plan.move_mask[s] = 1'b1;
        placed = placed + 1'b1;
      end
    end

    // Merged time order: unused free slots, the predecessor's orders, then
    // the moved orders
    prev_order = time_ordered(prev_link.order, prev_live);
    merged_order = '0;
    placed = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (free[s] && !plan.move_mask[s]) begin
        merged_order[placed[SLOT_W-1:0]] = SLOT_W'(s);
        placed = placed + 1'b1;
      end
    end
    for (int p = 0; p < SLOT_COUNT; p++) begin
      if (slot_count_t'(p) < prev_count) begin
        merged_order[placed[SLOT_W-1:0]] = prev_order[p];
        placed = placed + 1'b1;
      end
    end
    for (int p = 0; p < SLOT_COUNT; p++) begin
      if (slot_count_t'(p) < live_count) begin
        merged_order[placed[SLOT_W-1:0]] = plan.move_to[p];
        placed = placed + 1'b1;
      end
    end

    plan.prev_link = prev_link;
    plan.prev_link.has_next = word.link.has_next;
    plan.prev_link.next = word.link.next;
    if (merge) plan.prev_link.order = merged_order;

    plan.removed_quantity = ((QTY_W + 2)'(covered[0] ? word.status[0].quantity : '0)
        + (QTY_W + 2)'(covered[1] ? word.status[1].quantity : '0))
        + ((QTY_W + 2)'(covered[2] ? word.status[2].quantity : '0)
        + (QTY_W + 2)'(covered[3] ? word.status[3].quantity : '0));
    plan.live_quantity = ((QTY_W + 2)'(live[0] ? word.status[0].quantity : '0)
        + (QTY_W + 2)'(live[1] ? word.status[1].quantity : '0))
        + ((QTY_W + 2)'(live[2] ? word.status[2].quantity : '0)
        + (QTY_W + 2)'(live[3] ? word.status[3].quantity : '0));
    plan.last_filter = '0;
    for (int k = 0; k < SLOT_COUNT; k++) begin
      if (slot_count_t'(k) < plan.record_count) begin
        plan.last_filter = cover_filter[plan.record_slot[k]];
      end
    end
  end

endmodule
