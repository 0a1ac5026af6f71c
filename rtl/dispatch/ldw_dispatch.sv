// Message dispatch. A message is registered, then snapshotted against the
// active tables and written into an age-ordered queue. Each cycle the oldest
// queued entry whose instrument is free gets a free tag and is issued to the
// update engine. Because eligibility depends only on the instrument and the
// oldest eligible entry wins, two entries of one instrument never pass each
// other. Unordered rejects leave as REJECT records without a tag.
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
           ldw_token_if.source      token,
           ldw_rec_if.producer      reject_rec,
    output gen_t                    generation
);

  localparam int INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    token_kind_e   kind;
    parsed_msg_t   msg;
    snapshot_t     snapshot;
    reanchor_cmd_t reanchor;
  } entry_t;

  // Input register
  logic          in_valid;
  token_kind_e   in_kind;
  parsed_msg_t   in_msg;
  reanchor_cmd_t in_reanchor;
  logic          in_advance;
  logic          in_load;

  assign in_load = !in_valid || in_advance;
  assign reanchor.cmd_ready = rst_n && in_load;
  assign msg_in.ready = rst_n && in_load && !reanchor.cmd_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (in_load) begin
      in_valid <= reanchor.cmd_valid || msg_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      if (reanchor.cmd_valid) begin
        in_kind <= TOKEN_REANCHOR;
        in_msg <= '0;
        in_msg.instrument <= reanchor.cmd_instrument;
        in_reanchor <= reanchor.cmd;
      end else begin
        in_kind <= TOKEN_MESSAGE;
        in_msg <= msg_in.msg;
        in_reanchor <= '0;
      end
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
  entry_t                  new_entry;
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

  assign tables.inst_index = in_msg.instrument;
  assign tables.part_index = in_msg.participant[PART_INDEX_W-1:0];

  // A participant that is invalid in the active table outranks the later
  // field checks of an add or modify, which ingress has already applied.
  always_comb begin
    snap_reject = in_msg.reject;
    if (in_msg.msg_type inside {MSG_ADD, MSG_MODIFY} && !tables.part_entry.valid
        && !(in_msg.reject inside {RJ_FRAMING, RJ_SEQUENCE, RJ_MSG_TYPE, RJ_INSTRUMENT})) begin
      snap_reject = RJ_PARTICIPANT;
    end
  end

  // A mass cancel that waits for a filter keeps the snapshot of its first
  // cycle, so a commit can land behind it without changing the held filter.
  logic      held_valid;
  snapshot_t held_snap;
  snapshot_t live_snap;

  always_comb begin
    live_snap.epoch = tables.epoch;
    live_snap.generation = in_opens_filter ? generation + 1'b1 : generation;
    live_snap.state = effective_state(tables.inst_entry.state, tables.fault_halt);
    live_snap.scope = tables.inst_entry.scope;
    live_snap.part_policy = tables.part_entry.policy;
    snap = held_valid ? held_snap : live_snap;
    new_entry.kind = in_kind;
    new_entry.msg = in_msg;
    new_entry.msg.reject = snap_reject;
    new_entry.snapshot = snap;
    new_entry.reanchor = in_reanchor;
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

  // A commit applies in any cycle, since a snapshot taken in the same cycle
  // still sees the old tables.
  assign tables.commit_apply = tables.commit_pending;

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

  // Queue and issue
  logic   [QUEUE_DEPTH-1:0] queue_valid;
  entry_t [QUEUE_DEPTH-1:0] queue;
  logic   [QUEUE_DEPTH-1:0] eligible;
  logic                     issue_found;
  logic   [    INDEX_W-1:0] issue_index;
  logic                     issue;
  logic                     token_valid_q;
  token_t                   token_q;
  logic   [    INDEX_W-1:0] insert_index;

  assign insert_index = INDEX_W'(queue_count - COUNT_W'(issue));

  instr_t [QUEUE_DEPTH-1:0] queue_instrument;

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      queue_instrument[j] = queue[j].msg.instrument;
    end
  end

  always_comb begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      eligible[j] = queue_valid[j] && !instrument_held(queue_instrument[j]);
    end
    issue_found = 1'b0;
    issue_index = '0;
    for (int j = QUEUE_DEPTH - 1; j >= 0; j--) begin
      if (eligible[j]) begin
        issue_found = 1'b1;
        issue_index = INDEX_W'(j);
      end
    end
  end

  assign issue = issue_found && tag_available && (!token_valid_q || token.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_count <= '0;
    end else begin
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (issue && j >= int'(issue_index)) begin
          queue_valid[j] <= (j + 1 < QUEUE_DEPTH) ? queue_valid[(j+1)%QUEUE_DEPTH] : 1'b0;
        end
      end
      if (in_to_queue) begin
        queue_valid[insert_index] <= 1'b1;
      end
      queue_count <= queue_count + COUNT_W'(in_to_queue) - COUNT_W'(issue);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (issue && j >= int'(issue_index) && j + 1 < QUEUE_DEPTH) begin
        queue[j] <= queue[(j+1)%QUEUE_DEPTH];
      end
    end
    if (in_to_queue) begin
      queue[insert_index] <= new_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
      tag_busy <= '0;
      tag_instrument <= '0;
      tag_generation <= '0;
    end else begin
      if (issue) begin
        token_valid_q <= 1'b1;
      end else if (token.ready) begin
        token_valid_q <= 1'b0;
      end
      if (token.release_valid) begin
        tag_busy[token.release_tag] <= 1'b0;
      end
      if (issue) begin
        tag_busy[free_tag] <= 1'b1;
        tag_instrument[free_tag] <= queue[issue_index].msg.instrument;
        tag_generation[free_tag] <= queue[issue_index].snapshot.generation;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      token_q.tag <= free_tag;
      token_q.kind <= queue[issue_index].kind;
      token_q.msg <= queue[issue_index].msg;
      token_q.snapshot <= queue[issue_index].snapshot;
      token_q.reanchor <= queue[issue_index].reanchor;
    end
  end

  assign token.valid = token_valid_q;
  assign token.token = token_q;

  // Generation watermark. Two pipeline stages of serial compares. The
  // current generation takes part, so a stale result is never younger than
  // any message that entered since the sample.
  function automatic gen_t older_of(gen_t a, gen_t b);
    return gen_older(b, a) ? b : a;
  endfunction

  function automatic gen_t older_if(logic a_valid, gen_t a, logic b_valid, gen_t b);
    if (!a_valid) return b;
    if (!b_valid) return a;
    return older_of(a, b);
  endfunction

  logic [TAG_COUNT/2-1:0] pair_valid;
  gen_t [TAG_COUNT/2-1:0] pair_oldest;
  logic [            1:0] half_valid;
  gen_t [            1:0] half_oldest;
  logic [            1:0] half_valid_q;
  gen_t [            1:0] half_oldest_q;
  gen_t                   queue_oldest_q;
  gen_t                   tags_oldest;
  gen_t                   oldest_q;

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
      queue_oldest_q <= queue_valid[0] ? older_of(
          queue[0].snapshot.generation, generation
      ) : generation;
      oldest_q <= (half_valid_q != '0) ? older_of(tags_oldest, queue_oldest_q) : queue_oldest_q;
    end
  end

  assign hazard.oldest_valid = rst_n;
  assign hazard.oldest_generation = oldest_q;

endmodule
