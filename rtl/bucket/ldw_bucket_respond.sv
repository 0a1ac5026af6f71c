// Update and purge answers of the bucket store. The read stage forms one
// answer per cycle and queues it for its client. A client is granted only
// while its queue has room for every answer queued or in the read stage, not
// counting one that leaves in the same cycle, so no request ready waits for
// rsp_ready. Three entries keep an update client that always takes its
// answers going at one access a cycle. Like the walk answer valids, the
// answer valids are gated with the store's port_open rather than rst_n, and
// they equal the queue's own m_valid in every cycle.
module ldw_bucket_respond
  import ldw_pkg::*;
#(
    parameter  int UPD_DEPTH = 3,
    parameter  int PRG_DEPTH = 1,
    localparam int CLIENTS   = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         port_open,
    input  logic           [CLIENTS-1:0] push,
    input  tag_t                         tag,
    input  bucket_t                      bucket,
    input  slot_t                        slot,
    input  logic                         bad_op,
    input  logic                         full,
    input  logic                         alloc,
    input  bucket_t                      alloc_bucket,
    input  bucket_word_t                 read_word,
    input  bucket_enable_t               read_corrected,
    input  bucket_enable_t               read_uncorrectable,
    output logic           [CLIENTS-1:0] credit,
    output logic           [CLIENTS-1:0] rsp_valid,
    input  logic           [CLIENTS-1:0] rsp_ready,
    output bucket_rsp_t    [CLIENTS-1:0] rsp_data
);

  bucket_rsp_t response;

  always_comb begin
    response.tag = tag;
    response.bucket = bucket;
    response.slot = slot;
    response.word = read_word;
    response.corrected = read_corrected;
    response.uncorrectable = read_uncorrectable;
    if (bad_op || read_uncorrectable != '0) begin
      response.status = BKT_FAULT;
    end else if (full) begin
      response.status = BKT_FULL;
    end else begin
      response.status = BKT_OK;
      if (alloc) begin
        response.bucket = alloc_bucket;
        response.slot   = '0;
      end
    end
  end

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    localparam int DEPTH = (c == 0) ? UPD_DEPTH : PRG_DEPTH;
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic [COUNT_W-1:0] count;
    // Read only by the bound checker, the credits keep the queue from filling
    // and the port's valid is formed from the count
    /* verilator lint_off UNUSEDSIGNAL */
    logic push_ready;
    logic queue_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    ldw_fifo #(
        .WIDTH($bits(bucket_rsp_t)),
        .DEPTH(DEPTH),
        .IMPL ("FLOP")
    ) u_response_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(push[c]),
        .s_ready(push_ready),
        .s_data (response),
        .m_valid(queue_valid),
        .m_ready(rsp_ready[c]),
        .m_data (rsp_data[c]),
        .count  (count)
    );

    assign rsp_valid[c] = count != '0 && port_open;

    assign credit[c] = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(push[c]) < (COUNT_W + 1)'(DEPTH);
  end

endmodule
