// Dispatch slot headers, hazard table and issue choice. Each cycle the oldest
// queued slot whose instrument is free takes a free tag, chosen on small slot
// headers (queued, instrument, entry order). A re-anchor waits in its slot
// until every filter opened before it has closed, and the later slots of its
// instrument wait behind it. A slot whose instrument was fault-halted at its
// snapshot waits for the recovery filters open at its write. We hold one
// re-anchor at a time. The purge grant and the generation watermark come from
// the same tables.
module ldw_dispatch_queue
  import ldw_pkg::*;
#(
    parameter  int QUEUE_DEPTH = DISPATCH_DEPTH,
    localparam int INDEX_W     = $clog2(QUEUE_DEPTH),
    localparam int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  write,
    input  logic                  write_reanchor,
    input  instr_t                write_instrument,
    input  gen_t                  write_generation,
    input  logic                  write_halted,
    input  logic                  write_opener,
    input  gen_t                  generation,
    input  filter_t               filters          [FILTER_COUNT],
    input  logic                  grant_req,
    input  instr_t                grant_instrument,
    input  logic                  purge_release,
    output logic                  grant,
    output logic                  oldest_valid,
    output gen_t                  oldest_generation,
    input  logic                  token_free,
    input  logic                  release_valid,
    input  tag_t                  release_tag,
    output logic                  issue,
    output logic    [INDEX_W-1:0] issue_index,
    output logic                  issue_reanchor,
    output tag_t                  free_tag,
    output instr_t                issue_instrument,
    output gen_t                  issue_generation,
    output logic    [INDEX_W-1:0] insert_index,
    output logic                  queue_full,
    output logic                  reanchor_queued
);

  localparam int PAIRS = QUEUE_DEPTH * (QUEUE_DEPTH - 1) / 2;

  logic [COUNT_W-1:0] queue_count;

  assign queue_full = queue_count == COUNT_W'(QUEUE_DEPTH);

  // Tags and instrument hazards
  logic   [TAG_COUNT-1:0] tag_busy;
  instr_t [TAG_COUNT-1:0] tag_instrument;
  gen_t   [TAG_COUNT-1:0] tag_generation;
  logic                   purge_hold;
  instr_t                 purge_instrument;
  logic                   grant_q;
  logic                   tag_available;
  logic                   grant_blocked;

  always_comb begin
    tag_available = 1'b0;
    free_tag = '0;
    for (int t = TAG_COUNT - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        tag_available = 1'b1;
        free_tag = TAG_W'(t);
      end
    end
  end

  function automatic logic instrument_held(instr_t instrument);
    logic held;
    held = purge_hold && purge_instrument == instrument;
    held = held || (grant_req && grant_instrument == instrument);
    for (int t = 0; t < TAG_COUNT; t++) begin
      held = held || (tag_busy[t] && tag_instrument[t] == instrument);
    end
    return held;
  endfunction

  // Purge grant
  always_comb begin
    grant_blocked = purge_hold || grant_q;
    for (int t = 0; t < TAG_COUNT; t++) begin
      grant_blocked = grant_blocked || (tag_busy[t] && tag_instrument[t] == grant_instrument);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
      purge_hold <= 1'b0;
    end else begin
      grant_q <= grant_req && !grant_blocked;
      if (grant_req && !grant_blocked) begin
        purge_hold <= 1'b1;
      end else if (purge_release) begin
        purge_hold <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_req && !grant_blocked) begin
      purge_instrument <= grant_instrument;
    end
  end

  assign grant = grant_q;

  // Serial generation compares
  function automatic gen_t older_of(gen_t a, gen_t b);
    return gen_older(b, a) ? b : a;
  endfunction

  function automatic gen_t older_if(logic a_valid, gen_t a, logic b_valid, gen_t b);
    if (!a_valid) return b;
    if (!b_valid) return a;
    return older_of(a, b);
  endfunction

  // Slot headers and entry order. One bit per slot pair (low, high) is set
  // when the low slot entered first. Bits of free slots are stale and are
  // masked wherever they are read.
  logic   [QUEUE_DEPTH-1:0] queued;
  instr_t [QUEUE_DEPTH-1:0] slot_instrument;
  gen_t   [QUEUE_DEPTH-1:0] slot_generation;
  logic   [      PAIRS-1:0] low_first;

  function automatic int pair_index(int low, int high);
    return low * (2 * QUEUE_DEPTH - low - 1) / 2 + high - low - 1;
  endfunction

  function automatic logic entered_before(int first, int second);
    if (first < second) return low_first[pair_index(first, second)];
    return !low_first[pair_index(second, first)];
  endfunction

  function automatic logic [QUEUE_DEPTH-1:0] oldest_of(logic [QUEUE_DEPTH-1:0] mask);
    logic [QUEUE_DEPTH-1:0] pick;
    pick = mask;
    for (int a = 0; a < QUEUE_DEPTH; a++) begin
      for (int b = 0; b < QUEUE_DEPTH; b++) begin
        if (b != a && mask[b] && entered_before(b, a)) begin
          pick[a] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(logic [QUEUE_DEPTH-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (onehot[j]) begin
        index = index | INDEX_W'(j);
      end
    end
    return index;
  endfunction

  // Re-anchor wait. Each filter is compared with the re-anchor's generation
  // on its own and registered, to keep the chain of generation compares out
  // of one stage. Until a re-anchor is queued we compare with the current
  // generation, which is the one a re-anchor written in that cycle takes.
  // The flag works from the filters two cycles back, so a re-anchor enters
  // with it set. A filter that opens later has a newer generation and cannot
  // hold it, and one that closes only frees it late.
  logic   [     INDEX_W-1:0] reanchor_index;
  instr_t                    reanchor_instrument;
  gen_t                      reanchor_generation;
  gen_t                      reanchor_target;
  logic   [FILTER_COUNT-1:0] filter_before_q;
  logic                      reanchor_wait;
  logic   [ QUEUE_DEPTH-1:0] slot_behind;
  logic   [ QUEUE_DEPTH-1:0] wait_behind;

  assign reanchor_target = reanchor_queued ? reanchor_generation : generation;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_before_q <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        filter_before_q[f] <= filters[f].valid &&
            !gen_older(reanchor_target, filters[f].generation);
      end
    end
  end

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      wait_behind[j] = reanchor_queued && reanchor_wait && slot_behind[j];
    end
  end

  // Recovery wait. A slot fault-halted at its snapshot waits for every
  // recovery filter that is open when it is written. We note those filters
  // per slot at the write and drop each as it closes, so no slot compares
  // generations. Every filter open at a write was opened by an older mass
  // cancel, because messages are written in sequence order. A filter shows
  // at the purge port the cycle after it opens, which is also the cycle after
  // its own mass cancel is written, so that mass cancel never waits for it
  // and the next message never misses it. A later slot of the same
  // instrument waits for the same filters, because no fault halt can be
  // cleared while a recovery is open.

  // Snapshot flags of each slot, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ QUEUE_DEPTH-1:0] slot_halted;
  logic [ QUEUE_DEPTH-1:0] slot_opener;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FILTER_COUNT-1:0] recovery_deps [QUEUE_DEPTH];
  logic [FILTER_COUNT-1:0] write_deps;
  logic [ QUEUE_DEPTH-1:0] recovery_wait;

  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      write_deps[f] = write_halted && filters[f].valid && filters[f].recovery;
    end
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      recovery_wait[j] = recovery_deps[j] != '0;
    end
  end

  // Issue choice
  logic [QUEUE_DEPTH-1:0] eligible;
  logic [QUEUE_DEPTH-1:0] issue_pick;
  logic                   issue_found;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      eligible[j] = queued[j] && !instrument_held(slot_instrument[j]) && !wait_behind[j] &&
          !recovery_wait[j];
    end
    // We take issue_found from the pick, not from eligible, so an issue never
    // goes to a held instrument even from a state with a broken entry order.
    // This keeps the hazard proof inductive.
    issue_pick  = oldest_of(eligible);
    issue_found = issue_pick != '0;
    issue_index = index_of(issue_pick);
  end

  // The payload RAM has one port, so an issue waits out a cycle in which a
  // message is written. Ingress brings at most one message in four cycles.
  assign issue = issue_found && tag_available && token_free && !write;

  always_comb begin
    insert_index = '0;
    for (int j = QUEUE_DEPTH - 1; j >= 0; j--) begin
      if (!queued[j]) begin
        insert_index = INDEX_W'(j);
      end
    end
  end

  // Slots. The headers other than queued are read only for queued slots, and
  // a write sets every one of them, so they have no reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      queue_count <= '0;
    end else begin
      if (issue) begin
        queued[issue_index] <= 1'b0;
      end
      if (write) begin
        queued[insert_index] <= 1'b1;
      end
      queue_count <= queue_count + COUNT_W'(write) - COUNT_W'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int low = 0; low < QUEUE_DEPTH; low++) begin
        for (int high = low + 1; high < QUEUE_DEPTH; high++) begin
          if (int'(insert_index) == high) begin
            low_first[pair_index(low, high)] <= 1'b1;
          end else if (int'(insert_index) == low) begin
            low_first[pair_index(low, high)] <= 1'b0;
          end
        end
      end
      slot_instrument[insert_index] <= write_instrument;
      slot_generation[insert_index] <= write_generation;
      slot_halted[insert_index] <= write_halted;
      slot_opener[insert_index] <= write_opener;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        recovery_deps[j][f] <= recovery_deps[j][f] && filters[f].valid;
      end
    end
    if (write) begin
      recovery_deps[insert_index] <= write_deps;
    end
  end

  // Re-anchor slot. Slots queued ahead of it may pass while it waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reanchor_queued <= 1'b0;
      reanchor_wait   <= 1'b0;
    end else begin
      reanchor_wait <= reanchor_queued && filter_before_q != '0;
      if (issue && issue_index == reanchor_index) begin
        reanchor_queued <= 1'b0;
      end
      if (write && write_reanchor) begin
        reanchor_queued <= 1'b1;
        reanchor_wait   <= 1'b1;
      end
    end
  end

  // We mark the slots behind the re-anchor once, as they are written, instead
  // of comparing every slot with its instrument each cycle. The mark of a slot
  // written while no re-anchor is queued is stale, and the next re-anchor
  // clears it because that slot is then ahead.
  always_ff @(posedge clk) begin
    if (write) begin
      if (write_reanchor) begin
        slot_behind <= '0;
        slot_behind[insert_index] <= 1'b1;
      end else begin
        slot_behind[insert_index] <= write_instrument == reanchor_instrument;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write && write_reanchor) begin
      reanchor_index <= insert_index;
      reanchor_instrument <= write_instrument;
      reanchor_generation <= write_generation;
    end
  end

  assign issue_reanchor   = reanchor_queued && issue_index == reanchor_index;
  assign issue_instrument = slot_instrument[issue_index];
  assign issue_generation = slot_generation[issue_index];

  // Tag state. The instrument and generation of a tag are read only while it
  // is busy, so they have no reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      if (release_valid) begin
        tag_busy[release_tag] <= 1'b0;
      end
      if (issue) begin
        tag_busy[free_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      tag_instrument[free_tag] <= issue_instrument;
      tag_generation[free_tag] <= issue_generation;
    end
  end

  // Generation watermark. Two pipeline stages of serial compares. The
  // current generation takes part, so a stale result is never younger than
  // any message that entered since the sample.
  logic [TAG_COUNT/2-1:0] pair_valid;
  gen_t [TAG_COUNT/2-1:0] pair_oldest;
  logic [            1:0] half_valid;
  gen_t [            1:0] half_oldest;
  logic [            1:0] half_valid_q;
  gen_t [            1:0] half_oldest_q;
  gen_t                   queue_oldest_q;
  gen_t                   tags_oldest;
  gen_t                   oldest_q;
  logic [QUEUE_DEPTH-1:0] oldest_slot;
  gen_t                   oldest_slot_generation;

  // The oldest queued slot holds the oldest queued generation, because
  // generations are taken in entry order.
  always_comb begin
    oldest_slot = oldest_of(queued);
    oldest_slot_generation = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (oldest_slot[j]) begin
        oldest_slot_generation = oldest_slot_generation | slot_generation[j];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < TAG_COUNT / 2; p++) begin
      pair_valid[p] = tag_busy[2*p] || tag_busy[2*p+1];
      pair_oldest[p] =
          older_if(tag_busy[2*p], tag_generation[2*p], tag_busy[2*p+1], tag_generation[2*p+1]);
    end
    for (int h = 0; h < 2; h++) begin
      half_valid[h] = pair_valid[2*h] || pair_valid[2*h+1];
      half_oldest[h] =
          older_if(pair_valid[2*h], pair_oldest[2*h], pair_valid[2*h+1], pair_oldest[2*h+1]);
    end
    tags_oldest = older_if(half_valid_q[0], half_oldest_q[0], half_valid_q[1], half_oldest_q[1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid_q <= '0;
      queue_oldest_q <= '0;
      oldest_q <= '0;
    end else begin
      half_valid_q <= half_valid;
      queue_oldest_q <= (queued != '0) ? older_of(oldest_slot_generation, generation) : generation;
      oldest_q <= (half_valid_q != '0) ? older_of(tags_oldest, queue_oldest_q) : queue_oldest_q;
    end
  end

  always_ff @(posedge clk) begin
    half_oldest_q <= half_oldest;
  end

  assign oldest_valid = rst_n;
  assign oldest_generation = oldest_q;

endmodule
