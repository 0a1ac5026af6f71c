// Bucket store assertions: port handshakes, the purge share, one access per
// cycle and, at small sizes, exclusive ownership of every bucket.
module ldw_bucket_checker
  import ldw_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int BUCKET_COUNT = ldw_pkg::BUCKET_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SHADOW_LIMIT = 1024
) (
    // The shadow block is left out at large sizes and reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    input logic clear_done,
    input logic [BUCKET_W:0] free_count,
    input logic loss_valid,
    input loss_t loss,
    input logic prefetch_uncorrectable,

    // Walk ports
    input logic             walk0_req_valid,
    input logic             walk0_req_ready,
    input bucket_walk_req_t walk0_req,
    input logic             walk0_rsp_valid,
    input logic             walk1_req_valid,
    input logic             walk1_req_ready,
    input bucket_walk_req_t walk1_req,
    input logic             walk1_rsp_valid,

    // Update and purge ports
    input logic        upd_req_valid,
    input logic        upd_req_ready,
    input bucket_req_t upd_req,
    input logic        upd_rsp_valid,
    input logic        upd_rsp_ready,
    input bucket_rsp_t upd_rsp,
    input logic        prg_req_valid,
    input logic        prg_req_ready,
    input bucket_req_t prg_req,
    input logic        prg_rsp_valid,
    input logic        prg_rsp_ready,
    input bucket_rsp_t prg_rsp,
    input logic        upd_answer_push,
    input logic        upd_answer_room,
    input logic        prg_answer_push,
    input logic        prg_answer_room,
    input logic        upd_queue_valid,
    input logic        prg_queue_valid,

    // Arbitration
    input logic [WALK_COUNT-1:0] walk_write_grant,
    input logic [WALK_COUNT-1:0] walk_read_grant,
    input logic                  upd_grant,
    input logic                  prg_grant,
    input logic                  writeback_grant,
    input logic                  prefetch_grant,
    input logic                  prg_access,

    // Granted access and free-list events
    input bucket_t                          access_address,
    input logic                             access_link_write,
    input bucket_link_t                     access_link,
    input logic                             live_write,
    input logic                             splice_grant,
    input bucket_t                          splice_head,
    input logic         [CHAIN_COUNT_W-1:0] splice_count,
    input logic                             alloc_pop,
    input bucket_t                          alloc_bucket,

    input logic       ecc_valid,
    input ecc_event_t ecc_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  // No transfer before the store is ready
  a_closed_until_clear :
  assert property (@(posedge clk) !clear_done |->
      !walk0_req_ready && !walk1_req_ready && !upd_req_ready && !prg_req_ready);

  // One access per cycle
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_write_grant, walk_read_grant, upd_grant, prg_grant, writeback_grant, prefetch_grant}
  ));

  // Purge share, write-backs of purge requests included
  for (genvar k = 1; k < PURGE_PORT_WINDOW; k++) begin : g_purge_cap
    a_purge_cap :
    assert property (@(posedge clk) disable iff (!rst_n) prg_access |-> ##k !prg_access);
  end

  // Walk reads answer in exactly the next cycle
  a_walk0_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk0_req_valid && walk0_req_ready && walk0_req.op == BW_READ |=> walk0_rsp_valid);
  a_walk0_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk0_req_valid && walk0_req_ready && walk0_req.op == BW_READ) |=> !walk0_rsp_valid);
  a_walk1_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk1_req_valid && walk1_req_ready && walk1_req.op == BW_READ |=> walk1_rsp_valid);
  a_walk1_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk1_req_valid && walk1_req_ready && walk1_req.op == BW_READ) |=> !walk1_rsp_valid);

  // Answer valids low in every reset cycle, and equal to their queues' valids
  a_answers_idle_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !walk0_rsp_valid && !walk1_rsp_valid && !upd_rsp_valid && !prg_rsp_valid);
  a_upd_answer_queue :
  assert property (@(posedge clk) disable iff (!rst_n) upd_rsp_valid == upd_queue_valid);
  a_prg_answer_queue :
  assert property (@(posedge clk) disable iff (!rst_n) prg_rsp_valid == prg_queue_valid);

  // Requests held until taken
  a_walk0_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk0_req_valid && !walk0_req_ready |=> walk0_req_valid && $stable(
      walk0_req
  ));
  a_walk1_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk1_req_valid && !walk1_req_ready |=> walk1_req_valid && $stable(
      walk1_req
  ));
  a_upd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_req_valid && !upd_req_ready |=> upd_req_valid && $stable(
      upd_req
  ));
  a_prg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_req_valid && !prg_req_ready |=> prg_req_valid && $stable(
      prg_req
  ));

  // Answers held under backpressure
  a_upd_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_rsp_valid && !upd_rsp_ready |=> upd_rsp_valid && $stable(
      upd_rsp
  ));
  a_prg_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_rsp_valid && !prg_rsp_ready |=> prg_rsp_valid && $stable(
      prg_rsp
  ));

  // Every answer finds room in its queue
  a_upd_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) upd_answer_push |-> upd_answer_room);
  a_prg_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) prg_answer_push |-> prg_answer_room);

  // ECC events name a bucket RAM
  a_ecc_ram :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_valid |->
      ecc_event.ram_id inside {RAM_BUCKET_LINK, RAM_BUCKET_ATTR, RAM_BUCKET_STAT});

  c_purge_granted :
  cover property (@(posedge clk) disable iff (!rst_n) prg_grant);
  c_both_walk_reads :
  cover property (@(posedge clk) disable iff (!rst_n)
      walk_read_grant[0] ##1 walk_read_grant[1] ##1 walk_read_grant[0]);

  // A cut is reported once, after an uncorrectable head link read, and
  // counts buckets only
  a_cut_after_bad_link :
  assert property (@(posedge clk) disable iff (!rst_n) loss_valid |-> $past(
      prefetch_grant, 2
  ) && $past(
      prefetch_uncorrectable
  ));

  a_cut_counts_buckets :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_valid |-> !loss.level && loss.orders == '0 && loss.buckets != '0);

  // Ownership. A shadow free map and shadow next pointers follow every link
  // write, so a bucket is never both free and reachable from a live one.
  // Bucket numbers keep the full width and index maps of BUCKET_COUNT entries
  /* verilator lint_off WIDTHTRUNC */
  if (BUCKET_COUNT <= SHADOW_LIMIT) begin : g_shadow

    logic    [BUCKET_COUNT-1:0] free_map;
    logic    [BUCKET_COUNT-1:0] free_next;
    logic    [BUCKET_COUNT-1:0] has_next_map;
    bucket_t                    next_map     [BUCKET_COUNT];
    logic    [BUCKET_COUNT-1:0] chain_map;
    logic                       chain_ok;

    // Buckets of a splice, followed from its head
    always_comb begin
      bucket_t position;
      chain_map = '0;
      chain_ok  = splice_count != '0;
      position  = splice_head;
      for (int i = 0; i < BUCKET_COUNT; i++) begin
        if (CHAIN_COUNT_W'(i) < splice_count) begin
          if (int'(position) >= BUCKET_COUNT || free_map[position] || chain_map[position]) begin
            chain_ok = 1'b0;
          end else begin
            chain_map[position] = 1'b1;
            if (CHAIN_COUNT_W'(i + 1) < splice_count) begin
              if (!has_next_map[position]) begin
                chain_ok = 1'b0;
              end
              position = next_map[position];
            end
          end
        end
      end
      if (position != access_address) begin
        chain_ok = 1'b0;
      end
    end

    always_comb begin
      free_next = free_map;
      if (splice_grant) begin
        free_next = free_next | chain_map;
      end
      if (alloc_pop) begin
        free_next[alloc_bucket] = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_map <= '1;
        has_next_map <= '0;
      end else begin
        if (access_link_write && int'(access_address) < BUCKET_COUNT) begin
          has_next_map[access_address] <= access_link.has_next;
          next_map[access_address] <= access_link.next;
        end
        free_map <= free_next;

        // A new bucket ends its level until its own link write lands
        if (alloc_pop) begin
          has_next_map[alloc_bucket] <= 1'b0;
        end
      end
    end

    a_alloc_from_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_pop |-> free_map[alloc_bucket]);

    a_splice_live_chain :
    assert property (@(posedge clk) disable iff (!rst_n) splice_grant |-> chain_ok);

    a_write_live :
    assert property (@(posedge clk) disable iff (!rst_n) live_write |-> !free_map[access_address]);

    a_link_to_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_write && access_link_write && access_link.has_next |-> !free_map[access_link.next]);

    for (genvar b = 0; b < BUCKET_COUNT; b++) begin : g_bucket
      a_free_not_linked :
      assert property (@(posedge clk) disable iff (!rst_n)
          !free_map[b] && has_next_map[b] |-> !free_map[next_map[b]]);
    end

    // Buckets cut off the free list stay free in the shadow map
    logic [BUCKET_W:0] cut_total;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cut_total <= '0;
      end else if (loss_valid) begin
        cut_total <= cut_total + loss.buckets;
      end
    end

    // The count follows the shadow map one cycle later
    a_free_count :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> free_count + cut_total == $past(
        (BUCKET_W + 1)'($countones(free_map))
    ));

  end
  /* verilator lint_on WIDTHTRUNC */

endmodule

bind ldw_bucket ldw_bucket_checker #(
    .BUCKET_COUNT(BUCKET_COUNT)
) u_bucket_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .clear_done            (clear_done),
    .free_count            (free_count),
    .loss_valid            (loss_valid),
    .loss                  (loss),
    .prefetch_uncorrectable(raw_uncorrectable.link),
    .walk0_req_valid       (walk0.req_valid),
    .walk0_req_ready       (walk0.req_ready),
    .walk0_req             (walk0.req),
    .walk0_rsp_valid       (walk0.rsp_valid),
    .walk1_req_valid       (walk1.req_valid),
    .walk1_req_ready       (walk1.req_ready),
    .walk1_req             (walk1.req),
    .walk1_rsp_valid       (walk1.rsp_valid),
    .upd_req_valid         (upd.req_valid),
    .upd_req_ready         (upd.req_ready),
    .upd_req               (upd.req),
    .upd_rsp_valid         (upd.rsp_valid),
    .upd_rsp_ready         (upd.rsp_ready),
    .upd_rsp               (upd.rsp),
    .prg_req_valid         (prg.req_valid),
    .prg_req_ready         (prg.req_ready),
    .prg_req               (prg.req),
    .prg_rsp_valid         (prg.rsp_valid),
    .prg_rsp_ready         (prg.rsp_ready),
    .prg_rsp               (prg.rsp),
    .upd_answer_push       (response_push[0]),
    .upd_answer_room       (u_respond.g_client[0].push_ready),
    .prg_answer_push       (response_push[1]),
    .prg_answer_room       (u_respond.g_client[1].push_ready),
    .upd_queue_valid       (u_respond.g_client[0].queue_valid),
    .prg_queue_valid       (u_respond.g_client[1].queue_valid),
    .walk_write_grant      (walk_write_grant),
    .walk_read_grant       (walk_read_grant),
    .upd_grant             (upd_grant),
    .prg_grant             (prg_grant),
    .writeback_grant       (writeback_grant),
    .prefetch_grant        (prefetch_grant),
    .prg_access            (prg_access),
    .access_address        (access.address),
    .access_link_write     (access.write.link),
    .access_link           (access.word.link),
    .live_write            (live_write),
    .splice_grant          (splice_grant),
    .splice_head           (splice_head),
    .splice_count          (splice_count),
    .alloc_pop             (alloc_pop),
    .alloc_bucket          (alloc_bucket),
    .ecc_valid             (ecc.valid),
    .ecc_event             (ecc.ecc)
);
