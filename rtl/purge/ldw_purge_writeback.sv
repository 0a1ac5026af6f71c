// Level write-back and loss counts of the purge worker. We sum what the walk
// removed and kept, then rewrite or delete the level record and send its
// delta. Orders and buckets the walk could not account for are reported as
// lost once the level is finished. In a recovery pass a refused delete is
// sent once more, since the word that failed it has been written back.
// Outside a recovery a level that was held, or whose chain was cut in this
// pass, is written or deleted with hold.
module ldw_purge_writeback
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic level_read,
    input logic marking,
    input logic releasing,
    input logic retry,
    input logic body_lost,
    input logic held,
    input logic level_wait,
    input logic totals,
    input logic finishing,

    input level_t     level_index,
    input instr_t     level_instrument,
    input level_rec_t record,

    // Only the plan's counts and quantities are summed here
    /* verilator lint_off UNUSEDSIGNAL */
    input bucket_plan_t plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         apply_done,

    input bucket_t                        head_new,
    input bucket_t                        tail_new,
    input slot_mask_t                     tail_free_new,
    input logic       [CHAIN_COUNT_W-1:0] bucket_count,
    input logic       [CHAIN_COUNT_W-1:0] reached,
    input logic                           changed,
    input logic                           chain_cut,
    input epoch_t                         delta_epoch,

    output logic          lvl_req_valid,
    input  logic          lvl_req_ready,
    output level_req_t    lvl_req,
    input  logic          lvl_rsp_valid,
    input  level_status_e lvl_rsp_status,

    input  logic bkt_fire,
    output logic free_valid,

    ldw_dlt_if.producer dlt,

    output logic level_finish,

    output logic                     lost_valid,
    output logic [CHAIN_COUNT_W-1:0] lost_buckets,
    output logic [LEVEL_COUNT_W-1:0] lost_orders
);

  logic [LEVEL_COUNT_W-1:0] removed_count;
  logic [LEVEL_TOTAL_W-1:0] removed_total;
  logic [LEVEL_COUNT_W-1:0] kept_count;
  logic [LEVEL_TOTAL_W-1:0] kept_total;
  logic [LEVEL_COUNT_W-1:0] count_new;
  logic [LEVEL_TOTAL_W-1:0] total_new;
  logic [  LEVEL_COUNT_W:0] lost_difference;
  logic [LEVEL_COUNT_W-1:0] lost_count;
  logic [CHAIN_COUNT_W-1:0] cut_count;
  logic                     level_sent;
  logic                     delete_answered;
  logic                     delete_failed;
  logic                     delete_retried;
  logic                     free_sent;
  logic                     dlt_sent;
  logic                     level_delete;
  logic                     level_write;
  logic                     delta_due;
  logic                     lvl_fire;

  assign lvl_fire = lvl_req_valid && lvl_req_ready;

  // Removed totals, added once the bucket is handed off so that the adder
  // tree of the plan and the running sum sit in different stages
  always_ff @(posedge clk) begin
    if (level_wait) begin
      removed_count <= '0;
      removed_total <= '0;
      kept_count <= '0;
      kept_total <= '0;
    end else if (apply_done) begin
      removed_count <= removed_count + LEVEL_COUNT_W'(plan.record_count);
      removed_total <= removed_total + LEVEL_TOTAL_W'(plan.removed_quantity);
      kept_count <= kept_count + LEVEL_COUNT_W'(plan.live_count);
      kept_total <= kept_total + LEVEL_TOTAL_W'(plan.live_quantity);
    end
  end

  // Totals come from the orders the walk kept. Orders in damaged slots and
  // behind a damaged link are counted lost, and so are the buckets cut off.
  always_ff @(posedge clk) begin
    count_new <= kept_count;
    total_new <= kept_total;
    lost_difference <= {1'b0, record.order_count} - {1'b0, removed_count} - {1'b0, kept_count};
    cut_count <= chain_cut ? record.bucket_count - reached : '0;
  end

  assign lost_count = lost_difference[LEVEL_COUNT_W] ? '0 : lost_difference[LEVEL_COUNT_W-1:0];

  // Hand-off counters
  always_ff @(posedge clk) begin
    if (totals) begin
      level_sent <= 1'b0;
      delete_answered <= 1'b0;
      delete_failed <= 1'b0;
      delete_retried <= 1'b0;
      free_sent <= 1'b0;
      dlt_sent <= 1'b0;
    end else if (finishing) begin
      if (lvl_fire) level_sent <= 1'b1;
      if (bkt_fire) free_sent <= 1'b1;
      if (dlt.valid && dlt.ready) dlt_sent <= 1'b1;

      // The first answer in S_LEVEL is the delete's. A refused delete is
      // followed by a write of the record, sent in place of the delete. A
      // level whose body was lost is left alone instead, because a write
      // would claim a chain that is not known.
      if (level_delete && level_sent && !delete_answered && lvl_rsp_valid) begin
        if (lvl_rsp_status != LVL_OK && retry && !delete_retried) begin
          delete_retried <= 1'b1;
          level_sent <= 1'b0;
        end else begin
          delete_answered <= 1'b1;
          if (lvl_rsp_status != LVL_OK) begin
            delete_failed <= 1'b1;
            level_sent <= body_lost;
          end
        end
      end
    end
  end

  // Chain free of a deleted level, once its delete is answered LVL_OK
  assign free_valid = level_delete && delete_answered && !delete_failed && bucket_count != '0
      && !free_sent;

  // Level record and delta. A level left with no order is deleted, one that
  // was already empty included, and every delete sends a delta.
  assign level_delete = count_new == '0;
  assign level_write = !level_delete && changed;
  assign delta_due = level_delete || removed_count != '0 || count_new != record.order_count
      || total_new != record.total_quantity;

  always_comb begin
    lvl_req_valid = 1'b0;
    lvl_req = '0;
    lvl_req.instrument = level_instrument;
    lvl_req.side = record.side;
    lvl_req.price = record.price;
    lvl_req.level = level_index;
    lvl_req.record = record;
    if (level_read) begin
      lvl_req_valid = 1'b1;
      lvl_req.op = LVL_READ;
    end else if (marking) begin
      // Lost-identity mark or release, neither of which names an owner
      lvl_req_valid = 1'b1;
      lvl_req.op = releasing ? LVL_RELEASE : LVL_HOLD;
      lvl_req.instrument = '0;
      lvl_req.side = SIDE_BUY;
      lvl_req.price = '0;
      lvl_req.record = '0;
    end else if (finishing) begin
      lvl_req_valid = (level_delete || level_write) && !level_sent;
      lvl_req.op = (level_delete && !delete_failed) ? LVL_DELETE : LVL_WRITE;
      lvl_req.hold = !retry && (held || chain_cut);
      if (lvl_req.op == LVL_WRITE) begin
        lvl_req.record.head = head_new;
        lvl_req.record.tail = tail_new;
        lvl_req.record.tail_free = tail_free_new;
        lvl_req.record.bucket_count = bucket_count;
        lvl_req.record.order_count = count_new;
        lvl_req.record.total_quantity = total_new;
      end
    end
  end

  assign dlt.valid = finishing && delta_due && !dlt_sent;
  always_comb begin
    dlt.delta = '0;
    dlt.delta.side = 8'(record.side);
    dlt.delta.instrument = level_instrument;
    dlt.delta.epoch = delta_epoch;
    dlt.delta.price = record.price;
    if (!level_delete) begin
      dlt.delta.total_quantity = total_new;
      dlt.delta.order_count = (count_new > LEVEL_COUNT_W'(16'hffff)) ? 16'hffff : count_new[15:0];
    end
  end

  assign level_finish = finishing && (level_sent || !(level_delete || level_write))
      && (!level_delete || (delete_answered
      && (free_sent || delete_failed || bucket_count == '0))) && (dlt_sent || !delta_due);

  // Loss counts of the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_valid <= 1'b0;
    end else begin
      lost_valid <= level_finish && !(body_lost && delete_failed)
          && (cut_count != '0 || lost_count != '0);
    end
  end

  always_ff @(posedge clk) begin
    lost_buckets <= cut_count;
    lost_orders  <= lost_count;
  end

endmodule
