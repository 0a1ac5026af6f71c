// Ports of one walk context. Small FIFOs in front of every port let a
// stalled port hold the pipeline without losing a read response. The bucket
// port carries the chain reads and the write-backs of the same context. The
// level port tags its requests with the context number, takes the answers
// with that tag and routes each to the front end, to the held chain frees or
// nowhere, by the order in which they were sent. The chain of an emptied
// level waits in a two-entry store until its delete is answered, and goes to
// the bucket port only on LVL_OK.
module ldw_walk_ports
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
#(
    parameter int CONTEXT = 0
) (
    input logic clk,
    input logic rst_n,

    ldw_bucket_walk_if.client bkt,
    ldw_level_if.client       lvl,
    ldw_oid_del_if.client     del,
    ldw_rec_if.producer       rec,
    ldw_dlt_if.producer       dlt,

    // Only the fields that records, deletes, deltas and requests take are read
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_cmd_t command,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      start,

    // Front end
    input  logic       read_valid,
    output logic       read_ready,
    input  bucket_t    read_bucket,
    input  logic       front_lvl_valid,
    output logic       front_lvl_ready,
    input  level_req_t front_lvl_req,
    output logic       front_rsp_valid,

    // Back end
    input  logic              emit_rec_valid,
    output logic              emit_rec_ready,
    input  walk_beat_t        emit_rec_beat,
    input  logic              emit_del_valid,
    output logic              emit_del_ready,
    input  walk_delete_t      emit_del_row,
    input  logic              emit_op_valid,
    output logic              emit_op_ready,
    input  walk_bucket_op_t   emit_op,
    input  logic              emit_free_valid,
    output logic              emit_free_ready,
    input  chain_t            emit_free_chain,
    input  logic              emit_lvl_valid,
    output logic              emit_lvl_ready,
    input  walk_level_write_t emit_lvl_req,
    input  logic              emit_dlt_valid,
    output logic              emit_dlt_ready,
    input  walk_delta_t       emit_dlt_delta,

    output logic idle,
    output logic delete_fault
);

  localparam int REC_DEPTH = 2;
  localparam int DEL_DEPTH = 2;
  localparam int OP_DEPTH = 2;
  localparam int LVL_DEPTH = 1;
  localparam int DLT_DEPTH = 1;
  localparam int EXPECT_DEPTH = 4;
  localparam int HOLD_DEPTH = 2;
  localparam int HOLD_INDEX_W = $clog2(HOLD_DEPTH);

  // Chain frees held for their level's delete answer. The pointers carry a
  // wrap bit above the index.
  chain_t                                         hold_chain      [HOLD_DEPTH];
  logic              [            HOLD_DEPTH-1:0] hold_ok;
  logic              [            HOLD_INDEX_W:0] hold_write;
  logic              [            HOLD_INDEX_W:0] hold_answer;
  logic              [            HOLD_INDEX_W:0] hold_release;
  logic                                           hold_empty;
  logic                                           hold_full;
  logic                                           release_valid;
  logic                                           release_push;
  logic                                           release_fire;
  walk_bucket_op_t                                release_op;
  logic                                           delete_answered;
  logic                                           op_in_valid;
  logic                                           op_in_ready;
  walk_bucket_op_t                                op_in;

  // Port FIFOs
  logic              [   $clog2(REC_DEPTH+1)-1:0] rec_count;
  logic              [   $clog2(DEL_DEPTH+1)-1:0] del_count;
  logic              [    $clog2(OP_DEPTH+1)-1:0] op_count;
  logic              [   $clog2(LVL_DEPTH+1)-1:0] lvl_count;
  logic              [   $clog2(DLT_DEPTH+1)-1:0] dlt_count;
  logic              [$clog2(EXPECT_DEPTH+1)-1:0] expect_count;
  logic                                           op_head_valid;
  logic                                           op_head_ready;
  walk_bucket_op_t                                op_head;
  logic                                           lvl_head_valid;
  logic                                           lvl_head_ready;
  walk_level_write_t                              lvl_head;
  level_req_t                                     lvl_write;
  walk_beat_t                                     rec_head;
  walk_delete_t                                   del_head;
  walk_delta_t                                    dlt_head;
  side_e                                          resting_side;

  // Port selection
  logic                                           bkt_hold;
  logic                                           bkt_hold_op;
  logic                                           bkt_pick_op;
  logic                                           lvl_hold;
  logic                                           lvl_hold_back;
  logic                                           lvl_pick_back;
  logic                                           lvl_room;
  logic                                           expect_ready;
  logic                                           expect_valid;
  logic                                           expect_front;
  logic                                           expect_delete;
  logic                                           lvl_fire;
  logic                                           answer_valid;

  assign idle = rec_count == '0 && del_count == '0 && op_count == '0 && lvl_count == '0
      && dlt_count == '0 && expect_count == '0 && hold_empty;

  // Port FIFOs
  ldw_fifo #(
      .WIDTH($bits(walk_beat_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit_rec_valid),
      .s_ready(emit_rec_ready),
      .s_data (emit_rec_beat),
      .m_valid(rec.valid),
      .m_ready(rec.ready),
      .m_data (rec_head),
      .count  (rec_count)
  );

  ldw_fifo #(
      .WIDTH($bits(walk_delete_t)),
      .DEPTH(DEL_DEPTH)
  ) u_del_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit_del_valid),
      .s_ready(emit_del_ready),
      .s_data (emit_del_row),
      .m_valid(del.valid),
      .m_ready(del.ready),
      .m_data (del_head),
      .count  (del_count)
  );

  ldw_fifo #(
      .WIDTH($bits(walk_delta_t)),
      .DEPTH(DLT_DEPTH)
  ) u_dlt_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit_dlt_valid),
      .s_ready(emit_dlt_ready),
      .s_data (emit_dlt_delta),
      .m_valid(dlt.valid),
      .m_ready(dlt.ready),
      .m_data (dlt_head),
      .count  (dlt_count)
  );

  // Held chain frees. An answer goes to the oldest entry still waiting for
  // one, and entries leave in order once answered: to the bucket op FIFO on
  // LVL_OK, dropped otherwise. A full store stalls the back end at the level
  // step of the next emptied level.
  assign hold_empty = hold_write == hold_release;
  assign hold_full = hold_write == {~hold_release[HOLD_INDEX_W], hold_release[HOLD_INDEX_W-1:0]};
  assign emit_free_ready = !hold_full;
  assign delete_answered = answer_valid && expect_valid && expect_delete;
  assign release_valid = hold_answer != hold_release;
  assign release_push = release_valid && hold_ok[hold_release[HOLD_INDEX_W-1:0]];
  assign release_fire = release_valid && (!release_push || op_in_ready);

  always_comb begin
    chain_t chain;
    chain = hold_chain[hold_release[HOLD_INDEX_W-1:0]];
    release_op = '0;
    release_op.free = 1'b1;
    release_op.bucket = chain.head;
    release_op.tail = chain.tail;
    release_op.count = chain.count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_write <= '0;
      hold_answer <= '0;
      hold_release <= '0;
      hold_ok <= '0;
      delete_fault <= 1'b0;
    end else begin
      if (emit_free_valid) begin
        hold_write <= hold_write + 1'b1;
      end
      if (delete_answered) begin
        hold_ok[hold_answer[HOLD_INDEX_W-1:0]] <= lvl.rsp.status == LVL_OK;
        hold_answer <= hold_answer + 1'b1;
      end
      if (release_fire) begin
        hold_release <= hold_release + 1'b1;
      end
      if (start) begin
        delete_fault <= 1'b0;
      end else if (delete_answered && lvl.rsp.status != LVL_OK) begin
        delete_fault <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_free_valid) begin
      hold_chain[hold_write[HOLD_INDEX_W-1:0]] <= emit_free_chain;
    end
  end

  // A released free goes ahead of the back end, so the store drains
  assign op_in_valid = release_push || emit_op_valid;
  assign op_in = release_push ? release_op : emit_op;
  assign emit_op_ready = op_in_ready && !release_push;

  // The bucket port reads the count in place of m_valid, which is gated by
  // reset
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_fifo #(
      .WIDTH($bits(walk_bucket_op_t)),
      .DEPTH(OP_DEPTH)
  ) u_op_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(op_in_valid),
      .s_ready(op_in_ready),
      .s_data (op_in),
      .m_valid(),
      .m_ready(op_head_ready),
      .m_data (op_head),
      .count  (op_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  ldw_fifo #(
      .WIDTH($bits(walk_level_write_t)),
      .DEPTH(LVL_DEPTH)
  ) u_lvl_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(emit_lvl_valid),
      .s_ready(emit_lvl_ready),
      .s_data (emit_lvl_req),
      .m_valid(lvl_head_valid),
      .m_ready(lvl_head_ready),
      .m_data (lvl_head),
      .count  (lvl_count)
  );

  // Records, deletes and deltas take the command's fields on the way out.
  // The FIFOs drain before the response, so the command is still in place.
  assign resting_side = opposite(command.side);

  always_comb begin
    rec.beat = '0;
    rec.beat.count = rec_head.count;
    for (int k = 0; k < RECORDS_PER_BEAT; k++) begin
      walk_record_t compact;
      record_t      record;
      compact = rec_head.records[k];
      record = '0;
      record.epoch = command.epoch;
      record.instrument = command.instrument;
      record.flags[FLAG_TERMINAL] = compact.aggressor_end;
      record.flags[FLAG_TERMINAL_OTHER] = compact.resting_end;
      record.flags[FLAG_SIDE] = command.side;
      record.order_id = command.order_id;
      record.other = 64'(compact.order_id);
      record.price = rec_head.price;
      record.quantity = compact.quantity;
      unique case (compact.outcome)
        OUT_TRADE: record.rec_type = REC_TRADE;
        OUT_COVERED: begin
          record.rec_type = REC_MASS_CANCEL;
          record.flags = '0;
          record.flags[FLAG_TERMINAL] = 1'b1;
          record.flags[FLAG_SIDE] = resting_side;
          record.order_id = compact.order_id;
          record.other = 64'(compact.value);
        end
        default: begin
          record.rec_type = REC_STP;
          record.code = code_t'(command.policy);
          record.detail = 8'(command.scope);
          record.price = compact.value;
        end
      endcase
      if (k < int'(rec_head.count)) begin
        rec.beat.records[k] = record;
      end
    end
  end

  // An empty slot goes out as zero. Its order ID can be unwritten bucket data,
  // and the delete queue's SECDED decoder would spread those unknown bits.
  always_comb begin
    for (int p = 0; p < SLOT_COUNT; p++) begin
      del.row[p] = '0;
      if (del_head.valid[p]) begin
        del.row[p].valid = 1'b1;
        del.row[p].instrument = command.instrument;
        del.row[p].order_id = del_head.order_id[p];
        del.row[p].handle.valid = 1'b1;
        del.row[p].handle.bucket = del_head.bucket;
        del.row[p].handle.slot = del_head.slot[p];
      end
    end
  end

  always_comb begin
    dlt.delta = '0;
    dlt.delta.side = 8'(resting_side);
    dlt.delta.instrument = command.instrument;
    dlt.delta.epoch = command.epoch;
    dlt.delta.price = dlt_head.price;
    dlt.delta.total_quantity = dlt_head.total_quantity;
    dlt.delta.order_count = dlt_head.order_count;
  end

  // Bucket port. A chain read goes first because it can only come every
  // other cycle, so write-backs and frees take the cycles in between and the
  // chain keeps its pace. A request that was shown and not taken keeps its
  // source until it is taken.
  //
  // The request valid comes from registers only, because reset arrives too
  // late to gate it. It can stay high in the first cycle of a reset, and the
  // store holds its ready low then, so nothing is taken.
  assign op_head_valid = op_count != '0;
  assign bkt_pick_op = bkt_hold ? bkt_hold_op : !read_valid;
  assign bkt.req_valid = op_head_valid || read_valid;
  assign op_head_ready = bkt_pick_op && bkt.req_ready;
  assign read_ready = !bkt_pick_op && bkt.req_ready;

  always_comb begin
    bkt.req = '0;
    bkt.req.instrument = command.instrument;
    if (bkt_pick_op) begin
      bkt.req.op = op_head.free ? BW_FREE_CHAIN : BW_WRITE;
      bkt.req.bucket = op_head.bucket;
      bkt.req.enable.link = op_head.link_enable;
      bkt.req.enable.status = op_head.status_enable;
      bkt.req.word.link = op_head.link;
      bkt.req.word.status = op_head.status;
      bkt.req.tail = op_head.tail;
      bkt.req.count = op_head.count;
    end else begin
      bkt.req.op = BW_READ;
      bkt.req.bucket = read_bucket;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bkt_hold <= 1'b0;
      bkt_hold_op <= 1'b0;
    end else begin
      bkt_hold <= bkt.req_valid && !bkt.req_ready;
      bkt_hold_op <= bkt_pick_op;
    end
  end

  // Level port, back-end writes ahead of front-end lookups. The pick reads
  // the count in place of m_valid, so that reset stays off the payload mux.
  // The two differ only in reset, when the request valid is low.
  assign lvl_room = expect_ready;
  assign lvl_pick_back = lvl_hold ? lvl_hold_back : lvl_count != '0;
  assign lvl.req_valid = (lvl_head_valid || front_lvl_valid) && lvl_room && rst_n;
  assign lvl_fire = lvl.req_valid && lvl.req_ready;
  assign lvl_head_ready = lvl_pick_back && lvl_fire;
  assign front_lvl_ready = !lvl_pick_back && lvl_fire;

  always_comb begin
    lvl_write = '0;
    lvl_write.op = lvl_head.remove ? LVL_DELETE : LVL_WRITE;
    lvl_write.instrument = command.instrument;
    lvl_write.side = resting_side;
    lvl_write.price = lvl_head.entry.price;
    lvl_write.level = lvl_head.entry.level;
    lvl_write.record.valid = 1'b1;
    lvl_write.record.instrument = command.instrument;
    lvl_write.record.side = resting_side;
    lvl_write.record.price = lvl_head.entry.price;
    lvl_write.record.head = lvl_head.entry.head;
    lvl_write.record.tail = lvl_head.entry.tail;
    lvl_write.record.tail_free = lvl_head.entry.tail_free;
    lvl_write.record.bucket_count = lvl_head.entry.bucket_count;
    lvl_write.record.order_count = lvl_head.entry.order_count;
    lvl_write.record.total_quantity = lvl_head.entry.total_quantity;
  end

  always_comb begin
    lvl.req = lvl_pick_back ? lvl_write : front_lvl_req;
    lvl.req.tag = tag_t'(CONTEXT);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lvl_hold <= 1'b0;
      lvl_hold_back <= 1'b0;
    end else begin
      lvl_hold <= lvl.req_valid && !lvl.req_ready;
      lvl_hold_back <= lvl_pick_back;
    end
  end

  // Both contexts see every level answer, and each takes those with its own
  // tag
  assign answer_valid = lvl.rsp_valid && lvl.rsp.tag == tag_t'(CONTEXT);

  // Who sent each level request still waiting for its response, and whether
  // it was a delete
  ldw_fifo #(
      .WIDTH(2),
      .DEPTH(EXPECT_DEPTH)
  ) u_expect (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lvl_fire),
      .s_ready(expect_ready),
      .s_data ({!lvl_pick_back, lvl_pick_back && lvl_head.remove}),
      .m_valid(expect_valid),
      .m_ready(answer_valid),
      .m_data ({expect_front, expect_delete}),
      .count  (expect_count)
  );

  assign lvl.rsp_ready   = 1'b1;
  assign front_rsp_valid = answer_valid && expect_valid && expect_front;

endmodule
