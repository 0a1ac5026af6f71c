// Free buckets: a high-water counter for buckets never handed out since reset,
// a list linked through the link words, and a short prefetch queue that
// allocation pops. The queue is filled from the counter first and then from
// the list head with one link read at a time, so an allocation never waits on
// a link read. Freeing a chain splices it in front of the list head.
module ldw_bucket_freelist
  import ldw_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int BUCKET_COUNT   = ldw_pkg::BUCKET_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int PREFETCH_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // List head read
    output logic         prefetch_request,
    output logic         prefetch_urgent,
    output bucket_t      prefetch_bucket,
    input  logic         prefetch_grant,
    input  bucket_link_t prefetch_link,
    input  logic         prefetch_uncorrectable,

    // Chain splice
    output logic                             splice_ready,
    input  logic                             splice_grant,
    input  bucket_t                          splice_head,
    input  logic         [CHAIN_COUNT_W-1:0] splice_count,
    output bucket_link_t                     splice_link,

    // Allocation
    output logic    alloc_available,
    output logic    alloc_exhausted,
    output bucket_t alloc_bucket,
    input  logic    alloc_pop,

    output logic [BUCKET_W:0] free_count,

    // Buckets cut off the list
    output logic  loss_valid,
    output loss_t loss
);

  localparam int COUNT_W = BUCKET_W + 1;
  localparam int QUEUE_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  logic    [      COUNT_W-1:0] high_water;
  logic                        high_water_left;
  bucket_t                     list_head;
  logic                        list_valid;
  logic    [      COUNT_W-1:0] list_count;
  logic                        head_in_flight;

  logic                        queue_push;
  logic                        queue_push_ready;
  bucket_t                     queue_push_bucket;
  logic    [QUEUE_COUNT_W-1:0] queue_count;
  logic                        queue_has_room;

  assign high_water_left = high_water < COUNT_W'(BUCKET_COUNT);
  assign queue_has_room = queue_count < QUEUE_COUNT_W'(PREFETCH_DEPTH);

  // List head read into the queue, once the counter is used up
  assign prefetch_request = !high_water_left && list_valid && !head_in_flight && queue_has_room;
  assign prefetch_urgent = !alloc_available;
  assign prefetch_bucket = list_head;

  // A splice must see the settled head, so it waits out a head read
  assign splice_ready = !head_in_flight;
  assign splice_link = '{has_next: list_valid, next: list_head, level: '0, order: '0};

  assign alloc_exhausted = !alloc_available && !high_water_left && !list_valid && !head_in_flight;

  // Queue fill
  always_comb begin
    queue_push = 1'b0;
    queue_push_bucket = list_head;
    if (head_in_flight) begin
      queue_push = 1'b1;
    end else if (high_water_left && queue_has_room) begin
      queue_push = 1'b1;
      queue_push_bucket = bucket_t'(high_water);
    end
  end

  ldw_fifo #(
      .WIDTH(BUCKET_W),
      .DEPTH(PREFETCH_DEPTH),
      .IMPL ("FLOP")
  ) u_prefetch_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_push_ready),
      .s_data (queue_push_bucket),
      .m_valid(alloc_available),
      .m_ready(alloc_pop),
      .m_data (alloc_bucket),
      .count  (queue_count)
  );

  // List state. An uncorrectable head link cuts the list there, because
  // the rest of it can no longer be found. The head bucket itself is kept,
  // and the rest of the count is reported lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_water <= '0;
      list_head <= '0;
      list_valid <= 1'b0;
      list_count <= '0;
      head_in_flight <= 1'b0;
      loss_valid <= 1'b0;
    end else begin
      head_in_flight <= prefetch_grant;

      if (queue_push && !head_in_flight) begin
        high_water <= high_water + 1'b1;
      end

      loss_valid <= 1'b0;

      if (head_in_flight) begin
        list_head <= prefetch_link.next;
        if (prefetch_uncorrectable && list_count > COUNT_W'(1)) begin
          loss_valid <= 1'b1;
        end
        if (prefetch_uncorrectable || !prefetch_link.has_next) begin
          list_valid <= 1'b0;
          list_count <= '0;
        end else if (list_count != '0) begin
          list_count <= list_count - 1'b1;
        end
      end else if (splice_grant) begin
        list_head  <= splice_head;
        list_valid <= 1'b1;
        list_count <= list_count + COUNT_W'(splice_count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_in_flight) begin
      loss.level   <= 1'b0;
      loss.buckets <= list_count - 1'b1;
      loss.orders  <= '0;
    end
  end

  // Free total for the compaction low-water mark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= '0;
    end else begin
      free_count <= (COUNT_W'(BUCKET_COUNT) - high_water) + list_count + COUNT_W'(queue_count);
    end
  end

  logic unused_link_fields;
  assign unused_link_fields = ^{queue_push_ready, prefetch_link.level, prefetch_link.order};

endmodule
