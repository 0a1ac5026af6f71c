// Message dispatch. A message is registered, snapshotted against the active
// tables and written once into a free slot of a payload RAM. Each cycle the
// oldest queued slot whose instrument is free takes a free tag, chosen on small
// slot headers (queued, instrument, entry order), and its payload is read by
// slot index into the token. Unordered rejects leave as REJECT records without
// a tag. A re-anchor waits in its slot until every filter opened before it has
// closed, and the later slots of its instrument wait behind it. We hold one
// re-anchor at a time.
module ldw_dispatch
  import ldw_pkg::*;
#(
    parameter int QUEUE_DEPTH = DISPATCH_DEPTH
) (
    input  logic                    clk,
    input  logic                    rst_n,
           ldw_msg_if.sink          msg_in,
           ldw_table_if.reader      tables,
           ldw_reanchor_if.dispatch reanchor,
           ldw_hazard_if.dispatch   hazard,
    input  filter_t                 filters   [FILTER_COUNT],
           ldw_token_if.source      token,
           ldw_rec_if.producer      reject_rec,
           ldw_ecc_if.source        ecc,
    output gen_t                    generation
);

  localparam int INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PAIRS = QUEUE_DEPTH * (QUEUE_DEPTH - 1) / 2;

  // Input register and skids. Both readies come from registers, and a
  // re-anchor and a message can be taken in the same cycle, so each has a
  // skid of its own. The re-anchor goes first, as it did when it won the
  // input register.
  logic          in_valid;
  token_kind_e   in_kind;
  parsed_msg_t   in_msg;
  reanchor_cmd_t in_reanchor;
  logic          in_advance;
  logic          in_load;
  logic          skid_reanchor_valid;
  instr_t        skid_reanchor_instrument;
  reanchor_cmd_t skid_reanchor;
  logic          skid_msg_valid;
  parsed_msg_t   skid_msg;
  logic          skid_empty;
  logic          reanchor_take;
  logic          msg_take;
  logic          reanchor_queued;
  logic          reanchor_room;
  logic          next_valid;
  logic          next_is_reanchor;
  instr_t        next_reanchor_instrument;
  reanchor_cmd_t next_reanchor;
  parsed_msg_t   next_msg;

  assign in_load = !in_valid || in_advance;
  assign skid_empty = !skid_reanchor_valid && !skid_msg_valid;
  assign reanchor_room = skid_empty && !reanchor_queued && !(in_valid && in_kind == TOKEN_REANCHOR);
  assign reanchor.cmd_ready = rst_n && reanchor_room;
  assign msg_in.ready = rst_n && skid_empty;
  assign reanchor_take = reanchor.cmd_valid && reanchor_room;
  assign msg_take = msg_in.valid && skid_empty;

  // Next token, from the skids first
  always_comb begin
    next_valid = !skid_empty || reanchor_take || msg_take;
    next_is_reanchor = skid_reanchor_valid || (skid_empty && reanchor_take);
    next_reanchor_instrument = skid_reanchor_valid ? skid_reanchor_instrument
        : reanchor.cmd_instrument;
    next_reanchor = skid_reanchor_valid ? skid_reanchor : reanchor.cmd;
    next_msg = skid_msg_valid ? skid_msg : msg_in.msg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      skid_reanchor_valid <= 1'b0;
      skid_msg_valid <= 1'b0;
    end else begin
      if (in_load) begin
        in_valid <= next_valid;
      end

      if (in_load && skid_reanchor_valid) begin
        skid_reanchor_valid <= 1'b0;
      end else if (reanchor_take && !in_load) begin
        skid_reanchor_valid <= 1'b1;
      end

      if (in_load && skid_msg_valid && !skid_reanchor_valid) begin
        skid_msg_valid <= 1'b0;
      end else if (msg_take && (!in_load || reanchor_take)) begin
        skid_msg_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      if (next_is_reanchor) begin
        in_kind <= TOKEN_REANCHOR;
        in_msg <= '0;
        in_msg.instrument <= next_reanchor_instrument;
        in_reanchor <= next_reanchor;
      end else begin
        in_kind <= TOKEN_MESSAGE;
        in_msg <= next_msg;
        in_reanchor <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_empty) begin
      skid_reanchor_instrument <= reanchor.cmd_instrument;
      skid_reanchor <= reanchor.cmd;
      skid_msg <= msg_in.msg;
    end
  end

  // Snapshot
  logic                    in_unordered;
  logic                    in_opens_filter;
  logic                    queue_full;
  logic                    reject_free;
  logic                    in_to_queue;
  reject_e                 snap_reject;
  snapshot_t               snap;
  logic      [COUNT_W-1:0] queue_count;

  assign in_unordered = in_kind == TOKEN_MESSAGE && in_msg.unordered;
  assign in_opens_filter = in_kind == TOKEN_MESSAGE && in_msg.msg_type == MSG_MASS_CANCEL
      && in_msg.reject == RJ_NONE;
  assign queue_full = queue_count == COUNT_W'(QUEUE_DEPTH);
  assign reject_free = !reject_rec.valid || reject_rec.ready;

  always_comb begin
    in_advance = 1'b0;
    if (in_valid) begin
      if (in_unordered) begin
        in_advance = reject_free;
      end else if (in_opens_filter) begin
        in_advance = !queue_full && hazard.open_ready;
      end else begin
        in_advance = !queue_full;
      end
    end
  end

  assign in_to_queue = in_advance && !in_unordered;

  // Table indices from their own registers. They load only with a token, so
  // synthesis cannot merge them into the wide input register, whose fanout
  // would eat the 150 ps that the lookup leaves the index.
  instr_t                    index_instrument;
  logic   [PART_INDEX_W-1:0] index_participant;

  always_ff @(posedge clk) begin
    if (in_load && next_valid) begin
      if (next_is_reanchor) begin
        index_instrument  <= next_reanchor_instrument;
        index_participant <= '0;
      end else begin
        index_instrument  <= next_msg.instrument;
        index_participant <= next_msg.participant[PART_INDEX_W-1:0];
      end
    end
  end

  assign tables.inst_index = index_instrument;
  assign tables.part_index = index_participant;

  // A participant that is invalid in the active table outranks the later
  // field checks of an add or modify, which ingress has already applied.
  always_comb begin
    snap_reject = in_msg.reject;
    if (in_msg.msg_type inside {MSG_ADD, MSG_MODIFY} && !tables.part_entry.valid
        && !(in_msg.reject inside {RJ_FRAMING, RJ_SEQUENCE, RJ_MSG_TYPE, RJ_INSTRUMENT})) begin
      snap_reject = RJ_PARTICIPANT;
    end
  end

  // A commit applies in any cycle, since a snapshot taken in the same cycle
  // still sees the old tables.
  assign tables.commit_apply = tables.commit_pending;

  // Epoch. We count the commits we apply instead of reading tables.epoch, to
  // keep that input off the filter port. The checker compares the two.
  epoch_t epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (tables.commit_apply) begin
      epoch <= epoch + 1'b1;
    end
  end

  // A mass cancel that waits for a filter keeps the snapshot of its first
  // cycle, so a commit can land behind it without changing the held filter.
  logic      held_valid;
  snapshot_t held_snap;
  snapshot_t live_snap;

  always_comb begin
    live_snap.epoch = epoch;
    live_snap.generation = in_opens_filter ? generation + 1'b1 : generation;
    live_snap.state = effective_state(tables.inst_entry.state, tables.fault_halt);
    live_snap.scope = tables.inst_entry.scope;
    live_snap.part_policy = tables.part_entry.policy;
    snap = held_valid ? held_snap : live_snap;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= hazard.open_valid && !hazard.open_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (hazard.open_valid && !held_valid) begin
      held_snap <= live_snap;
    end
  end

  // Mass-cancel filter opens with the generation step
  always_comb begin
    hazard.open_valid = in_valid && in_opens_filter && !queue_full;
    hazard.open_filter.valid = 1'b1;
    hazard.open_filter.scope = in_msg.mc_scope;
    hazard.open_filter.value = (in_msg.mc_scope == MC_INSTRUMENT) ? 16'(in_msg.instrument)
        : in_msg.mc_value;
    hazard.open_filter.instrument = in_msg.instrument;
    hazard.open_filter.generation = snap.generation;
    hazard.open_filter.seq_num = in_msg.seq_num;
    hazard.open_filter.epoch = snap.epoch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generation <= '0;
    end else if (in_advance && in_opens_filter) begin
      generation <= generation + 1'b1;
    end
  end


  // Unordered reject records
  logic      reject_valid_q;
  rec_beat_t reject_beat_q;
  record_t   reject_record;

  always_comb begin
    reject_record = '0;
    reject_record.rec_type = REC_REJECT;
    reject_record.code = in_msg.reject;
    reject_record.epoch = tables.epoch;
    reject_record.instrument = in_msg.instrument;
    reject_record.order_id = in_msg.order_id;
    reject_record.other = in_msg.seq_num;
    reject_record.detail = in_msg.msg_type;
    reject_record.flags[FLAG_TERMINAL] = in_msg.msg_type == MSG_ADD;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_valid_q <= 1'b0;
    end else if (in_advance && in_unordered) begin
      reject_valid_q <= 1'b1;
    end else if (reject_rec.ready) begin
      reject_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_advance && in_unordered) begin
      reject_beat_q.count <= 2'd1;
      reject_beat_q.records[0] <= reject_record;
      reject_beat_q.records[1] <= '0;
    end
  end

  assign reject_rec.valid = reject_valid_q;
  assign reject_rec.beat  = reject_beat_q;

  // Tags and instrument hazards
  logic   [TAG_COUNT-1:0] tag_busy;
  instr_t [TAG_COUNT-1:0] tag_instrument;
  gen_t   [TAG_COUNT-1:0] tag_generation;
  logic                   purge_hold;
  instr_t                 purge_instrument;
  logic                   grant_q;
  logic                   tag_available;
  tag_t                   free_tag;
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
    held = held || (hazard.grant_req && hazard.grant_instrument == instrument);
    for (int t = 0; t < TAG_COUNT; t++) begin
      held = held || (tag_busy[t] && tag_instrument[t] == instrument);
    end
    return held;
  endfunction

  // Purge grant
  always_comb begin
    grant_blocked = purge_hold || grant_q;
    for (int t = 0; t < TAG_COUNT; t++) begin
      grant_blocked = grant_blocked
          || (tag_busy[t] && tag_instrument[t] == hazard.grant_instrument);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
      purge_hold <= 1'b0;
      purge_instrument <= '0;
    end else begin
      grant_q <= hazard.grant_req && !grant_blocked;
      if (hazard.grant_req && !grant_blocked) begin
        purge_hold <= 1'b1;
        purge_instrument <= hazard.grant_instrument;
      end else if (hazard.release_valid) begin
        purge_hold <= 1'b0;
      end
    end
  end

  assign hazard.grant = grant_q;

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
  logic   [    INDEX_W-1:0] insert_index;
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

  // Oldest open filter
  logic filter_open_q;
  gen_t filter_oldest_q;

  always_ff @(posedge clk) begin
    logic open;
    gen_t oldest;
    open   = 1'b0;
    oldest = '0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      oldest = older_if(open, oldest, filters[f].valid, filters[f].generation);
      open   = open || filters[f].valid;
    end
    if (!rst_n) begin
      filter_open_q <= 1'b0;
    end else begin
      filter_open_q <= open;
    end
    filter_oldest_q <= oldest;
  end

  // Re-anchor wait. The flag works from the filters two cycles back, so a
  // re-anchor enters with it set. A filter that opens later has a newer
  // generation and cannot hold it, and one that closes only frees it late.
  logic   [    INDEX_W-1:0] reanchor_index;
  instr_t                   reanchor_instrument;
  gen_t                     reanchor_generation;
  logic                     reanchor_wait;
  logic   [QUEUE_DEPTH-1:0] reanchor_ahead;
  logic   [QUEUE_DEPTH-1:0] wait_behind;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      wait_behind[j] = reanchor_queued && reanchor_wait && !reanchor_ahead[j]
          && slot_instrument[j] == reanchor_instrument;
    end
  end

  // Issue choice
  logic [QUEUE_DEPTH-1:0] eligible;
  logic [QUEUE_DEPTH-1:0] issue_pick;
  logic                   issue_found;
  logic [    INDEX_W-1:0] issue_index;
  logic                   issue;
  logic                   token_valid_q;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      eligible[j] = queued[j] && !instrument_held(slot_instrument[j]) && !wait_behind[j];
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
  assign issue = issue_found && tag_available && (!token_valid_q || token.ready) && !in_to_queue;

  always_comb begin
    insert_index = '0;
    for (int j = QUEUE_DEPTH - 1; j >= 0; j--) begin
      if (!queued[j]) begin
        insert_index = INDEX_W'(j);
      end
    end
  end

  // Slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      queue_count <= '0;
      low_first <= '0;
    end else begin
      if (issue) begin
        queued[issue_index] <= 1'b0;
      end
      if (in_to_queue) begin
        queued[insert_index] <= 1'b1;
        for (int low = 0; low < QUEUE_DEPTH; low++) begin
          for (int high = low + 1; high < QUEUE_DEPTH; high++) begin
            if (int'(insert_index) == high) begin
              low_first[pair_index(low, high)] <= 1'b1;
            end else if (int'(insert_index) == low) begin
              low_first[pair_index(low, high)] <= 1'b0;
            end
          end
        end
      end
      queue_count <= queue_count + COUNT_W'(in_to_queue) - COUNT_W'(issue);
    end
  end

  always_ff @(posedge clk) begin
    if (in_to_queue) begin
      slot_instrument[insert_index] <= in_msg.instrument;
      slot_generation[insert_index] <= snap.generation;
    end
  end

  // Re-anchor slot. Slots queued ahead of it may pass while it waits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reanchor_queued <= 1'b0;
      reanchor_wait   <= 1'b0;
      reanchor_ahead  <= '0;
    end else begin
      reanchor_wait <= reanchor_queued && filter_open_q && !gen_older(
          reanchor_generation, filter_oldest_q
      );
      if (issue) begin
        reanchor_ahead[issue_index] <= 1'b0;
        if (issue_index == reanchor_index) begin
          reanchor_queued <= 1'b0;
        end
      end
      if (in_to_queue && in_kind == TOKEN_REANCHOR) begin
        reanchor_queued <= 1'b1;
        reanchor_wait   <= 1'b1;
        reanchor_ahead  <= queued;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_to_queue && in_kind == TOKEN_REANCHOR) begin
      reanchor_index <= insert_index;
      reanchor_instrument <= in_msg.instrument;
      reanchor_generation <= snap.generation;
    end
  end

  // Payload store and token
  ldw_dispatch_payload #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_payload (
      .clk             (clk),
      .rst_n           (rst_n),
      .write           (in_to_queue),
      .write_index     (insert_index),
      .write_reanchor  (in_kind == TOKEN_REANCHOR),
      .write_msg       (in_msg),
      .write_command   (in_reanchor),
      .write_reject    (snap_reject),
      .write_snapshot  (snap),
      .issue           (issue),
      .issue_index     (issue_index),
      .issue_tag       (free_tag),
      .issue_instrument(slot_instrument[issue_index]),
      .token_ready     (token.ready),
      .token_valid     (token_valid_q),
      .token           (token.token),
      .ecc_valid       (ecc.valid),
      .ecc             (ecc.ecc)
  );

  assign token.valid = token_valid_q;

  // Tag state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      tag_instrument <= '0;
      tag_generation <= '0;
    end else begin
      if (token.release_valid) begin
        tag_busy[token.release_tag] <= 1'b0;
      end
      if (issue) begin
        tag_busy[free_tag] <= 1'b1;
        tag_instrument[free_tag] <= slot_instrument[issue_index];
        tag_generation[free_tag] <= slot_generation[issue_index];
      end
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
      half_oldest_q <= '0;
      queue_oldest_q <= '0;
      oldest_q <= '0;
    end else begin
      half_valid_q <= half_valid;
      half_oldest_q <= half_oldest;
      queue_oldest_q <= (queued != '0) ? older_of(oldest_slot_generation, generation) : generation;
      oldest_q <= (half_valid_q != '0) ? older_of(tags_oldest, queue_oldest_q) : queue_oldest_q;
    end
  end

  assign hazard.oldest_valid = rst_n;
  assign hazard.oldest_generation = oldest_q;

endmodule
