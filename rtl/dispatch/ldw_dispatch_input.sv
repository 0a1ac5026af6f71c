// Dispatch input. A message or re-anchor command lands in the input register,
// backed by a skid for each, and takes its snapshot of the active tables
// there. A mass cancel opens its filter from the input register, and an
// unordered reject leaves as a REJECT record without a slot.
module ldw_dispatch_input
  import ldw_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           ldw_msg_if.sink          msg_in,
           ldw_table_if.reader      tables,
           ldw_reanchor_if.dispatch reanchor,
           ldw_rec_if.producer      reject_rec,
    output logic                    open_valid,
    input  logic                    open_ready,
    output filter_t                 open_filter,
    input  logic                    queue_full,
    input  logic                    reanchor_queued,
    output logic                    in_to_queue,
    output token_kind_e             in_kind,
    output parsed_msg_t             in_msg,
    output reject_e                 snap_reject,
    output snapshot_t               snap,
    output logic                    snap_fault_halt,
    output logic                    in_opens_filter,
    output gen_t                    generation
);

  // Input register and skids. Both readies come from registers, and a
  // re-anchor and a message can be taken in the same cycle, so each has a
  // skid of its own. The re-anchor goes first, as it did when it won the
  // input register.
  logic          in_valid;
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

  // A re-anchor carries its side and anchor in the side and price fields of
  // an otherwise empty message, which no other reader of the input register
  // looks at for a re-anchor.
  always_ff @(posedge clk) begin
    if (in_load) begin
      if (next_is_reanchor) begin
        in_kind <= TOKEN_REANCHOR;
        in_msg <= '0;
        in_msg.instrument <= next_reanchor_instrument;
        in_msg.side <= next_reanchor.side;
        in_msg.price <= next_reanchor.anchor;
      end else begin
        in_kind <= TOKEN_MESSAGE;
        in_msg  <= next_msg;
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
  logic in_unordered;
  logic reject_free;

  assign in_unordered = in_kind == TOKEN_MESSAGE && in_msg.unordered;
  assign in_opens_filter = in_kind == TOKEN_MESSAGE && in_msg.msg_type == MSG_MASS_CANCEL
      && in_msg.reject == RJ_NONE;
  assign reject_free = !reject_rec.valid || reject_rec.ready;

  always_comb begin
    in_advance = 1'b0;
    if (in_valid) begin
      if (in_unordered) begin
        in_advance = reject_free;
      end else if (in_opens_filter) begin
        in_advance = !queue_full && open_ready;
      end else begin
        in_advance = !queue_full;
      end
    end
  end

  assign in_to_queue = in_advance && !in_unordered;

  // Sequencing pulse for cfg, which holds back a commit written after GO
  // until the re-anchor has its snapshot. The pulse comes in the cycle after
  // the snapshot, so a commit released on it always lands behind it.
  logic sequenced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequenced_q <= 1'b0;
    end else begin
      sequenced_q <= in_to_queue && in_kind == TOKEN_REANCHOR;
    end
  end

  assign reanchor.sequenced = sequenced_q;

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
  logic      held_fault_halt;

  always_comb begin
    live_snap.epoch = epoch;
    live_snap.generation = in_opens_filter ? generation + 1'b1 : generation;
    live_snap.state = effective_state(tables.inst_entry.state, tables.fault_halt);
    live_snap.scope = tables.inst_entry.scope;
    live_snap.part_policy = tables.part_entry.policy;
    snap = held_valid ? held_snap : live_snap;
    snap_fault_halt = held_valid ? held_fault_halt : tables.fault_halt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= open_valid && !open_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid && !held_valid) begin
      held_snap <= live_snap;
      held_fault_halt <= tables.fault_halt;
    end
  end

  // Mass-cancel filter opens with the generation step. The purge decides
  // whether it is a recovery, from the fault halts as it opens.
  always_comb begin
    open_valid = in_valid && in_opens_filter && !queue_full;
    open_filter.valid = 1'b1;
    open_filter.recovery = 1'b0;
    open_filter.scope = in_msg.mc_scope;
    open_filter.value = (in_msg.mc_scope == MC_INSTRUMENT) ? 16'(in_msg.instrument)
        : in_msg.mc_value;
    open_filter.instrument = in_msg.instrument;
    open_filter.generation = snap.generation;
    open_filter.seq_num = in_msg.seq_num;
    open_filter.epoch = snap.epoch;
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

endmodule
