// One entry of the executor's context table, owned by one dispatch tag. It
// holds the message state that the step engine writes, tracks which requests
// of the current phase are still to be taken or answered, and keeps the
// response fields that the next step reads.
module ldw_update_context
  import ldw_pkg::*;
  import ldw_update_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   load,
    input token_t token,
    input logic   step,
    input state_e step_state,
    input order_t step_order,
    // Records and deltas of a phase go to the shared queues
    /* verilator lint_off UNUSEDSIGNAL */
    input phase_t step_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   release_grant,

    output state_e   state,
    output token_t   tok,
    output order_t   order,
    output kept_t    kept,
    output logic     fault_seen,
    output logic     settled,
    output pending_t pending,
    output logic     lvl_second,

    output logic     oid_valid,
    output oid_cmd_t oid_cmd,
    input  logic     oid_accept,
    input  logic     oid_rsp_valid,
    // Tags were matched at the ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  oid_rsp_t oid_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       lvl_valid,
    output level_cmd_t lvl_cmd,
    input  logic       lvl_accept,
    input  logic       lvl_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  level_rsp_t lvl_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         bkt_valid,
    output bucket_cmd_t  bkt_cmd,
    input  logic         bkt_accept,
    input  logic         bkt_rsp_valid,
    input  bucket_kept_t bkt_rsp,
    input  logic         bkt_fault,

    output logic   free_valid,
    output chain_t free_chain,
    input  logic   free_accept,

    output logic      walk_request,
    input  logic      walk_grant,
    input  logic      walk_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_rsp_t walk_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic rec_accept,
    input logic dlt_accept,

    output logic             reanchor_valid,
    output reanchor_result_e reanchor_result,
    input  logic             reanchor_accept
);

  logic             oid_wait;
  logic             lvl_next_valid;
  level_cmd_t       lvl_next;
  logic       [1:0] lvl_wait;
  logic             lvl_index;
  logic             bkt_wait;
  logic             free_wait;
  logic             walk_wait;
  logic             lvl_taken;
  logic             rec_valid;
  logic             dlt_valid;
  logic             done;

  assign lvl_taken = lvl_valid && lvl_accept;

  assign done = !oid_valid && !oid_wait && !lvl_valid && !lvl_next_valid && (lvl_wait == '0)
      && !bkt_valid && !bkt_wait && !free_wait && !free_valid && !walk_request && !walk_wait
      && !rec_valid && !dlt_valid && !reanchor_valid;

  assign settled = done && (state != ST_IDLE) && (state != ST_RELEASE);

  assign pending.quiet = !oid_valid && !lvl_valid && !lvl_next_valid && !bkt_valid
      && !walk_request && (state != ST_IDLE) && (state != ST_RELEASE);
  assign pending.oid_wait = oid_wait;
  assign pending.lvl_wait = lvl_wait;
  assign pending.bkt_wait = bkt_wait;
  assign pending.free_wait = free_wait;
  assign pending.free_valid = free_valid;
  assign pending.walk_wait = walk_wait;
  assign pending.rec_valid = rec_valid;
  assign pending.dlt_valid = dlt_valid;
  assign pending.reanchor_valid = reanchor_valid;
  assign lvl_second = lvl_index;

  // Message state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      order.fault_sent <= 1'b0;
      order.held_valid <= 1'b0;
      order.target_pending <= 1'b0;
    end else begin
      if (load || step) begin
        state <= step_state;
        order <= step_order;
      end
      if (release_grant) state <= ST_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (load) tok <= token;
  end

  // Phase tracker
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
      free_wait <= 1'b0;
      free_valid <= 1'b0;
      walk_request <= 1'b0;
      walk_wait <= 1'b0;
      rec_valid <= 1'b0;
      dlt_valid <= 1'b0;
      reanchor_valid <= 1'b0;
      fault_seen <= 1'b0;
    end else begin
      // Requests leave as they are taken
      if (oid_valid && oid_accept) begin
        oid_valid <= 1'b0;
        oid_wait  <= 1'b1;
      end
      if (lvl_taken) begin
        lvl_valid <= lvl_next_valid;
        lvl_next_valid <= 1'b0;
      end
      if (bkt_valid && bkt_accept) begin
        bkt_valid <= 1'b0;
        bkt_wait  <= 1'b1;
      end
      if (walk_request && walk_grant) begin
        walk_request <= 1'b0;
        walk_wait <= 1'b1;
      end
      if (rec_valid && rec_accept) rec_valid <= 1'b0;
      if (dlt_valid && dlt_accept) dlt_valid <= 1'b0;
      if (reanchor_valid && reanchor_accept) reanchor_valid <= 1'b0;

      // Responses, with uncorrectable data noted
      if (oid_rsp_valid) oid_wait <= 1'b0;
      lvl_wait <= lvl_wait + (lvl_taken ? 2'd1 : 2'd0) - (lvl_rsp_valid ? 2'd1 : 2'd0);
      if (lvl_rsp_valid) lvl_index <= 1'b1;
      if (bkt_rsp_valid) bkt_wait <= 1'b0;
      if (walk_rsp_valid) walk_wait <= 1'b0;

      // The delete is the first level request of its phase. Only an OK answer
      // lets the chain go, any other answer leaves it with the level.
      if (lvl_rsp_valid && !lvl_index && free_wait) begin
        free_wait  <= 1'b0;
        free_valid <= lvl_rsp.status == LVL_OK;
      end
      if (free_valid && free_accept) free_valid <= 1'b0;
      fault_seen <= fault_after(
          fault_seen,
          oid_rsp_valid,
          oid_rsp,
          lvl_rsp_valid,
          lvl_rsp,
          bkt_rsp_valid,
          bkt_fault,
          walk_rsp_valid,
          walk_rsp
      );

      // A new phase starts only once the last one has settled
      if (load || step) begin
        oid_valid <= step_phase.oid_valid;
        lvl_valid <= step_phase.lvl_valid;
        lvl_next_valid <= step_phase.lvl_next_valid;
        lvl_index <= 1'b0;
        bkt_valid <= step_phase.bkt_valid;
        free_wait <= step_phase.free_valid;
        walk_request <= step_phase.walk;
        rec_valid <= step_phase.rec_valid;
        dlt_valid <= step_phase.dlt_valid;
        reanchor_valid <= step_phase.reanchor_valid;
      end
      if (load) fault_seen <= 1'b0;
    end
  end

  // Payloads
  always_ff @(posedge clk) begin
    if (load || step) begin
      oid_cmd <= step_phase.oid;
      lvl_cmd <= step_phase.lvl;
      lvl_next <= step_phase.lvl_next;
      bkt_cmd <= step_phase.bkt;
      free_chain <= step_phase.free;
      reanchor_result <= step_phase.reanchor_result;
    end else if (lvl_taken) begin
      lvl_cmd <= lvl_next;
    end
  end

  // Kept response fields
  always_ff @(posedge clk) begin
    kept <= kept_after(
        kept,
        oid_rsp_valid,
        oid_rsp,
        lvl_rsp_valid,
        lvl_index,
        lvl_rsp,
        bkt_rsp_valid,
        bkt_rsp,
        walk_rsp_valid,
        walk_rsp
    );
  end

endmodule
