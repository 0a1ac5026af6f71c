// Bucket port of the purge worker. It offers the read of the next bucket,
// the writes and frees of an applied plan and the chain free of a deleted
// level, and holds the chosen request in a register that drives the port.
module ldw_purge_bucket_req
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
#(
    parameter int OUT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic reading,
    input logic applying,
    input logic finishing,

    input logic         [        OUT_W-1:0] bkt_outstanding,
    input instr_t                           level_instrument,
    input level_t                           level_index,
    input bucket_t                          current,
    // The plan's totals, its record list and the word's link are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input bucket_plan_t                     plan,
    input bucket_word_t                     word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [              1:0] bkt_sent,
    input logic         [              1:0] bkt_ops,
    input logic                             free_valid,
    input bucket_t                          head_new,
    input bucket_t                          tail_new,
    input logic         [CHAIN_COUNT_W-1:0] bucket_count,

    output logic                bkt_fire,
           ldw_bucket_if.client bkt
);

  logic        bkt_offer_valid;
  bucket_req_t bkt_offer;
  logic        bkt_out_valid;
  bucket_req_t bkt_out;

  assign bkt_fire = bkt_offer_valid && (!bkt_out_valid || bkt.req_ready);

  // Bucket operations of the plan, then the chain free of a deleted level
  // once its delete is answered LVL_OK
  always_comb begin
    bkt_offer_valid = 1'b0;
    bkt_offer = '0;
    bkt_offer.instrument = level_instrument;
    bkt_offer.level = level_index;
    if (reading) begin
      bkt_offer_valid = bkt_outstanding == '0;
      bkt_offer.op = BKT_READ;
      bkt_offer.bucket = current;
    end else if (applying) begin
      bkt_offer_valid = bkt_sent < bkt_ops;
      if (plan.action == ACT_WRITE) begin
        bkt_offer.op = BKT_WRITE;
        bkt_offer.bucket = plan.bucket;
        bkt_offer.enable.status = plan.cleared;
        bkt_offer.enable.link = plan.relink;
        bkt_offer.word.link.level = level_index;
        for (int p = 0; p < SLOT_COUNT; p++) bkt_offer.word.link.order[p] = SLOT_W'(p);
      end else if (bkt_sent == '0 && plan.prev_valid) begin
        bkt_offer.op = BKT_WRITE;
        bkt_offer.bucket = plan.prev;
        bkt_offer.enable.link = 1'b1;
        bkt_offer.word.link = plan.prev_link;
        if (plan.action == ACT_MERGE) begin
          bkt_offer.enable.attr   = plan.move_mask;
          bkt_offer.enable.status = plan.move_mask;
          for (int k = 0; k < SLOT_COUNT; k++) begin
            if (slot_count_t'(k) < plan.move_count) begin
              bkt_offer.word.attr[plan.move_to[k]]   = word.attr[plan.move_from[k]];
              bkt_offer.word.status[plan.move_to[k]] = word.status[plan.move_from[k]];
            end
          end
        end
      end else begin
        bkt_offer.op = BKT_FREE_CHAIN;
        bkt_offer.bucket = plan.bucket;
        bkt_offer.tail = plan.bucket;
        bkt_offer.count = CHAIN_COUNT_W'(1);
      end
    end else if (finishing) begin
      bkt_offer_valid = free_valid;
      bkt_offer.op = BKT_FREE_CHAIN;
      bkt_offer.bucket = head_new;
      bkt_offer.tail = tail_new;
      bkt_offer.count = bucket_count;
    end
  end

  // Request register
  // We drive the bucket port from here because the merge mux did not fit the
  // bucket sender share. A request counts as sent once the register takes it,
  // and bkt_outstanding includes it, so the next read, the drain and the
  // release also wait for the register to empty.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bkt_out_valid <= 1'b0;
    end else if (!bkt_out_valid || bkt.req_ready) begin
      bkt_out_valid <= bkt_offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bkt_fire) bkt_out <= bkt_offer;
  end

  assign bkt.req_valid = bkt_out_valid;
  assign bkt.req = bkt_out;

  assign bkt.rsp_ready = 1'b1;

endmodule
