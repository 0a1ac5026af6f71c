// Bucket port of the message executor. Context requests are arbitrated
// round robin into a register slice, and the chain frees of levels whose
// delete was answered OK wait in a short queue and go ahead of them. One free
// is at the store at a time, and its answer is dropped here.
module ldw_update_bucket_port
  import ldw_pkg::*;
  import ldw_update_pkg::*;
  import ldw_update_step_pkg::*;
#(
    parameter int FREE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    ldw_bucket_if.client bucket,

    input  logic        [TAG_COUNT-1:0] ctx_free_valid,
    input  chain_t      [TAG_COUNT-1:0] ctx_free_chain,
    input  instr_t      [TAG_COUNT-1:0] ctx_instrument,
    output logic        [TAG_COUNT-1:0] ctx_free_accept,
    input  logic        [TAG_COUNT-1:0] ctx_bkt_valid,
    input  bucket_cmd_t [TAG_COUNT-1:0] ctx_bkt_cmd,
    input  logic        [TAG_COUNT-1:0] ctx_bkt_wait,
    output logic        [TAG_COUNT-1:0] ctx_bkt_accept,

    output logic free_busy,
    output tag_t free_tag
);

  // Pending frees. A chain whose delete was answered OK waits here for the
  // bucket port, so its context can move on at once.
  typedef struct packed {
    tag_t   tag;
    instr_t instrument;
    chain_t chain;
  } free_entry_t;

  logic                                   free_push_valid;
  tag_t                                   free_push_tag;
  logic        [           TAG_COUNT-1:0] free_push_onehot;
  logic                                   free_room;
  logic                                   free_head_valid;
  free_entry_t                            free_head;
  logic                                   free_issue;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(FREE_DEPTH+1)-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A chain free waits until its phase's own bucket write has left the
  // context. Otherwise a write held back by a busy store can reach a bucket
  // that the free has already returned, because bkt_wait only covers requests
  // that are at the store.
  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_free_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_free_valid & ~ctx_bkt_valid),
      .accept      (free_push_valid && free_room),
      .grant_valid (free_push_valid),
      .grant_index (free_push_tag),
      .grant_onehot(free_push_onehot)
  );

  assign ctx_free_accept = free_room ? free_push_onehot : '0;

  ldw_fifo_flop #(
      .WIDTH($bits(free_entry_t)),
      .DEPTH(FREE_DEPTH)
  ) u_free_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(free_push_valid),
      .s_ready(free_room),
      .s_data({free_push_tag, ctx_instrument[free_push_tag], ctx_free_chain[free_push_tag]}),
      .m_valid(free_head_valid),
      .m_ready(free_issue),
      .m_data(free_head),
      .count(free_count)
  );

  // Bucket port. The winner goes through a register slice, so the server's
  // access mux and pending table start from a flop. A pending free goes
  // first, but only while no request of its tag is at the store, and one at
  // a time, so its answer is the only one on that tag and can be dropped.
  logic                        bkt_grant_valid;
  tag_t                        bkt_grant;
  logic        [TAG_COUNT-1:0] bkt_onehot;
  logic                        bkt_context_go;
  logic                        bkt_slice_open;
  logic                        bkt_slice_valid;
  tag_t                        bkt_slice_tag;
  bucket_cmd_t                 bkt_slice_cmd;
  bucket_cmd_t                 free_cmd;
  logic                        free_answer;

  assign bkt_slice_open = !bkt_slice_valid || bucket.req_ready;
  assign free_issue = bkt_slice_open && free_head_valid && !free_busy
      && !ctx_bkt_wait[free_head.tag];

  // A request on the tag of the free in flight waits for the free's answer
  assign bkt_context_go = bkt_slice_open && !free_issue
      && !(free_busy && bkt_grant_valid && (bkt_grant == free_tag));

  ldw_rr_arbiter #(
      .COUNT(TAG_COUNT)
  ) u_bucket_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (ctx_bkt_valid),
      .accept      (bkt_grant_valid && bkt_context_go),
      .grant_valid (bkt_grant_valid),
      .grant_index (bkt_grant),
      .grant_onehot(bkt_onehot)
  );

  assign ctx_bkt_accept = bkt_context_go ? bkt_onehot : '0;

  always_comb begin
    free_cmd = bucket_request(BKT_FREE_CHAIN, free_head.instrument, free_head.chain.head);
    free_cmd.tail = free_head.chain.tail;
    free_cmd.count = free_head.chain.count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bkt_slice_valid <= 1'b0;
    end else if (bkt_slice_open) begin
      bkt_slice_valid <= (bkt_grant_valid && bkt_context_go) || free_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (free_issue) begin
      bkt_slice_tag <= free_head.tag;
      bkt_slice_cmd <= free_cmd;
    end else if (bkt_grant_valid && bkt_context_go) begin
      bkt_slice_tag <= bkt_grant;
      bkt_slice_cmd <= ctx_bkt_cmd[bkt_grant];
    end
  end

  assign free_answer = bucket.rsp_valid && free_busy && (bucket.rsp.tag == free_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_busy <= 1'b0;
    end else if (free_issue) begin
      free_busy <= 1'b1;
    end else if (free_answer) begin
      free_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (free_issue) free_tag <= free_head.tag;
  end

  assign bucket.req_valid = bkt_slice_valid;
  assign bucket.req = bucket_wide(bkt_slice_cmd, bkt_slice_tag);
  assign bucket.rsp_ready = 1'b1;


endmodule
