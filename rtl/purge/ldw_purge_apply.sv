// Hand-offs of one planned bucket of the purge worker. While the worker
// applies a plan we send its cancel records two per beat, its order-ID delete
// row and the handle moves of a merge, and count what each port has taken.
// The bucket writes of the plan go through the worker's bucket request
// register, so only their count is kept here.
module ldw_purge_apply
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
(
    input logic clk,

    input logic planning,
    input logic applying,

    // Plan and bucket under work, of which the totals are summed elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input bucket_plan_t                                plan,
    input bucket_word_t                                word,
    input logic         [SLOT_COUNT-1:0][FILTER_W-1:0] cover_filter,
    input filter_t                                     filters         [FILTER_COUNT],
    input level_rec_t                                  record,
    /* verilator lint_on UNUSEDSIGNAL */
    input instr_t                                      level_instrument,

    output logic      rec_valid,
    input  logic      rec_ready,
    output rec_beat_t rec_beat,

    ldw_oid_del_if.client del,
    ldw_oid_if.client     oid,

    input  logic       bkt_fire,
    output logic [1:0] bkt_sent,
    output logic [1:0] bkt_ops,

    output logic apply_done
);

  logic        [1:0] rec_sent;
  logic              del_sent;
  slot_count_t       oid_sent;
  logic        [1:0] rec_beats;
  logic              oid_fire;

  assign oid_fire = oid.req_valid && oid.req_ready;

  // Hand-off counters
  always_ff @(posedge clk) begin
    if (planning) begin
      rec_sent <= '0;
      del_sent <= 1'b0;
      bkt_sent <= '0;
      oid_sent <= '0;
    end else if (applying) begin
      if (rec_valid && rec_ready) rec_sent <= rec_sent + 1'b1;
      if (del.valid && del.ready) del_sent <= 1'b1;
      if (bkt_fire) bkt_sent <= bkt_sent + 1'b1;
      if (oid_fire) oid_sent <= oid_sent + 1'b1;
    end
  end

  // Records, two per beat in time order
  assign rec_beats = 2'((plan.record_count + 1'b1) >> 1);
  assign rec_valid = applying && rec_sent < rec_beats;

  function automatic record_t cancel_record(epoch_t epoch, gen_t generation, side_e side,
                                            price_t price, instr_t instrument, order_id_t order_id,
                                            qty_t quantity);
    record_t result;
    result = '0;
    result.rec_type = REC_MASS_CANCEL;
    result.flags[FLAG_TERMINAL] = 1'b1;
    result.flags[FLAG_SIDE] = side;
    result.epoch = epoch;
    result.instrument = instrument;
    result.order_id = order_id;
    result.other = 64'(generation);
    result.price = price;
    result.quantity = quantity;
    return result;
  endfunction

  // Filter fields of each slot, taken as the plan is made. The plan, word
  // and level record hold until the last hand-off, but a MASS_DONE can free a
  // filter slot and a new mass cancel open in it while a beat waits for the
  // report port.
  epoch_t [SLOT_COUNT-1:0] slot_epoch;
  gen_t   [SLOT_COUNT-1:0] slot_generation;

  always_ff @(posedge clk) begin
    if (planning) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        slot_epoch[s] <= filters[cover_filter[s]].epoch;
        slot_generation[s] <= filters[cover_filter[s]].generation;
      end
    end
  end

  // Records past the count are zero
  always_comb begin
    slot_count_t first;
    first = slot_count_t'({rec_sent, 1'b0});
    rec_beat = '0;
    rec_beat.count = (first + 1'b1 < plan.record_count) ? 2'd2 : 2'd1;
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      slot_t slot;
      slot = plan.record_slot[first[SLOT_W-1:0]+SLOT_W'(r)];
      if (2'(r) < rec_beat.count) begin
        rec_beat.records[r] = cancel_record(
          slot_epoch[slot],
          slot_generation[slot],
          record.side,
          record.price,
          level_instrument,
          word.attr[slot].order_id,
          word.status[slot].quantity
        );
      end
    end
  end

  // Order-ID deletes, one row per bucket
  // A damaged slot whose attributes decode is deleted too. The server
  // ignores it unless an entry still holds this exact handle. Slots left out
  // are sent as zero, because a hole's attributes can be unwritten RAM data.
  assign del.valid = applying && plan.deleted != '0 && !del_sent;
  always_comb begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      del.row[s] = '0;
      if (plan.deleted[s]) begin
        del.row[s].valid = 1'b1;
        del.row[s].instrument = level_instrument;
        del.row[s].order_id = word.attr[s].order_id;
        del.row[s].handle = '{valid: 1'b1, bucket: plan.bucket, slot: SLOT_W'(s)};
      end
    end
  end

  // Bucket operations of the plan
  always_comb begin
    unique case (plan.action)
      ACT_WRITE: bkt_ops = 2'd1;
      ACT_UNLINK: bkt_ops = plan.prev_valid ? 2'd2 : 2'd1;
      ACT_MERGE: bkt_ops = 2'd2;
      default: bkt_ops = 2'd0;
    endcase
  end

  // Handles of moved orders
  always_comb begin
    oid.req_valid = applying && plan.action == ACT_MERGE && oid_sent < plan.move_count;
    oid.req = '0;
    oid.req.op = OID_SET_HANDLE;
    oid.req.instrument = level_instrument;
    oid.req.order_id = word.attr[plan.move_from[oid_sent[SLOT_W-1:0]]].order_id;
    oid.req.handle = '{valid: 1'b1, bucket: plan.prev, slot: plan.move_to[oid_sent[SLOT_W-1:0]]};
  end

  assign oid.rsp_ready = 1'b1;

  assign apply_done = applying && rec_sent == rec_beats
      && (del_sent || plan.deleted == '0) && bkt_sent == bkt_ops
      && (plan.action != ACT_MERGE || oid_sent == plan.move_count);

endmodule
