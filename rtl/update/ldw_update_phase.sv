// Request and response bookkeeping for one phase of an update context
module ldw_update_phase
  import ldw_pkg::*;
  import ldw_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   start,
    input  logic   clear_fault,
    input  phase_t phase,
    output logic   done,
    output logic   fault_seen,

    output logic     oid_req_valid,
    output oid_req_t oid_req,
    input  logic     oid_req_accept,
    input  logic     oid_rsp_valid,
    input  oid_rsp_t oid_rsp,

    output logic       lvl_req_valid,
    output level_req_t lvl_req,
    input  logic       lvl_req_accept,
    input  logic       lvl_rsp_valid,
    input  level_rsp_t lvl_rsp,

    output logic        bkt_req_valid,
    output bucket_req_t bkt_req,
    input  logic        bkt_req_accept,
    input  logic        bkt_rsp_valid,
    input  bucket_rsp_t bkt_rsp,

    output logic walk_request,
    input logic walk_grant,
    input logic walk_rsp_valid,
    input walk_rsp_t walk_rsp,

    output logic      rec_valid,
    output rec_beat_t rec_beat,
    input  logic      rec_accept,

    output logic   dlt_valid,
    output delta_t dlt,
    input  logic   dlt_accept,

    output logic             reanchor_valid,
    output reanchor_result_e reanchor_result,
    input  logic             reanchor_accept,

    output oid_rsp_t    oid_rsp_q,
    output level_rsp_t  lvl_rsp_q  [2],
    output bucket_rsp_t bkt_rsp_q,
    output walk_rsp_t   walk_rsp_q
);

  logic             oid_valid;
  logic             oid_wait;
  logic             lvl_valid;
  logic             lvl_next_valid;
  level_req_t       lvl_next;
  logic       [1:0] lvl_wait;
  logic             lvl_index;
  logic             bkt_valid;
  logic             bkt_wait;
  logic             walk_valid;
  logic             walk_wait;
  logic             rec_pending;
  logic             dlt_pending;
  logic             dlt_next_valid;
  delta_t           dlt_next;
  logic             reanchor_pending;
  logic             lvl_taken;

  assign lvl_taken = lvl_valid && lvl_req_accept;

  assign done = !oid_valid && !oid_wait && !lvl_valid && !lvl_next_valid && (lvl_wait == '0)
      && !bkt_valid && !bkt_wait && !walk_valid && !walk_wait && !rec_pending && !dlt_pending
      && !dlt_next_valid && !reanchor_pending;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oid_valid <= 1'b0;
      oid_wait <= 1'b0;
      lvl_valid <= 1'b0;
      lvl_next_valid <= 1'b0;
      lvl_wait <= '0;
      lvl_index <= 1'b0;
      bkt_valid <= 1'b0;
      bkt_wait <= 1'b0;
      walk_valid <= 1'b0;
      walk_wait <= 1'b0;
      rec_pending <= 1'b0;
      dlt_pending <= 1'b0;
      dlt_next_valid <= 1'b0;
      reanchor_pending <= 1'b0;
      fault_seen <= 1'b0;
    end else begin
      // Requests leave as they are taken
      if (oid_valid && oid_req_accept) begin
        oid_valid <= 1'b0;
        oid_wait  <= 1'b1;
      end
      if (lvl_taken) begin
        lvl_valid <= lvl_next_valid;
        lvl_next_valid <= 1'b0;
      end
      if (bkt_valid && bkt_req_accept) begin
        bkt_valid <= 1'b0;
        bkt_wait  <= 1'b1;
      end
      if (walk_valid && walk_grant) begin
        walk_valid <= 1'b0;
        walk_wait  <= 1'b1;
      end
      if (rec_pending && rec_accept) rec_pending <= 1'b0;
      if (dlt_pending && dlt_accept) begin
        dlt_pending <= dlt_next_valid;
        dlt_next_valid <= 1'b0;
      end
      if (reanchor_pending && reanchor_accept) reanchor_pending <= 1'b0;

      // Responses, with uncorrectable data noted
      if (oid_rsp_valid) begin
        oid_wait <= 1'b0;
        if (oid_rsp.status == OID_FAULT) fault_seen <= 1'b1;
      end
      lvl_wait <= lvl_wait + (lvl_taken ? 2'd1 : 2'd0) - (lvl_rsp_valid ? 2'd1 : 2'd0);
      if (lvl_rsp_valid) begin
        lvl_index <= 1'b1;
        if (lvl_rsp.status == LVL_FAULT) fault_seen <= 1'b1;
      end
      if (bkt_rsp_valid) begin
        bkt_wait <= 1'b0;
        if (bkt_rsp.status == BKT_FAULT || bkt_rsp.uncorrectable != '0) fault_seen <= 1'b1;
      end
      if (walk_rsp_valid) begin
        walk_wait <= 1'b0;
        if (walk_rsp.fault) fault_seen <= 1'b1;
      end

      // A new phase starts only once the last one has settled
      if (start) begin
        oid_valid <= phase.oid_valid;
        lvl_valid <= phase.lvl_valid;
        lvl_next_valid <= phase.lvl_next_valid;
        lvl_index <= 1'b0;
        bkt_valid <= phase.bkt_valid;
        walk_valid <= phase.walk;
        rec_pending <= phase.rec_valid;
        dlt_pending <= phase.dlt_valid;
        dlt_next_valid <= phase.dlt_next_valid;
        reanchor_pending <= phase.reanchor_valid;
      end
      if (clear_fault) fault_seen <= 1'b0;
    end
  end

  // Payloads
  always_ff @(posedge clk) begin
    if (start) begin
      oid_req <= phase.oid;
      lvl_req <= phase.lvl;
      lvl_next <= phase.lvl_next;
      bkt_req <= phase.bkt;
      rec_beat <= phase.rec;
      dlt <= phase.dlt;
      dlt_next <= phase.dlt_next;
      reanchor_result <= phase.reanchor_result;
    end else begin
      if (lvl_taken) lvl_req <= lvl_next;
      if (dlt_pending && dlt_accept) dlt <= dlt_next;
    end
    if (oid_rsp_valid) oid_rsp_q <= oid_rsp;
    if (lvl_rsp_valid) lvl_rsp_q[lvl_index] <= lvl_rsp;
    if (bkt_rsp_valid) bkt_rsp_q <= bkt_rsp;
    if (walk_rsp_valid) walk_rsp_q <= walk_rsp;
  end

  assign oid_req_valid = oid_valid;
  assign lvl_req_valid = lvl_valid;
  assign bkt_req_valid = bkt_valid;
  assign walk_request = walk_valid;
  assign rec_valid = rec_pending;
  assign dlt_valid = dlt_pending;
  assign reanchor_valid = reanchor_pending;

endmodule
