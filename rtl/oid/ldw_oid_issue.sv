// Issue stage of the order-ID pipeline and its stage registers. A kick step
// goes first, then the port heads, the delete queue and the stash moves take
// turns, and a candidate is held back while its rows are between read and
// write. A recovery sweep row takes a slot when nothing else is ready and
// goes ahead of everything when it has waited three cycles. The chosen
// operation then moves through the read, compare and decide registers one
// stage per cycle.
module ldw_oid_issue
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int INSTR_COUNT   = ldw_pkg::INSTR_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter  int EVENT_DEPTH   = 4,
    localparam int EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear_done,
    input  logic       [EVENT_COUNT_W-1:0] table_event_count,
    input  logic       [  INSTR_COUNT-1:0] busy,
    input  logic                           d_writes,
    // Port heads
    input  logic                           upd_head_valid,
    input  oid_req_t                       upd_head_req,
    input  oid_rows_t                      upd_head_rows,
    input  logic                           upd_head_credit,
    input  logic                           prg_head_valid,
    input  oid_req_t                       prg_head_req,
    input  oid_rows_t                      prg_head_rows,
    input  logic                           prg_head_credit,
    // Delete queue head
    input  logic                           delq_head_valid,
    input  oid_key_t                       delq_head_key,
    input  handle_t                        delq_head_handle,
    input  oid_rows_t                      delq_head_rows,
    // Stash moves and kick steps, whose valid bits are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           stash_move_valid,
    input  logic       [STASH_INDEX_W-1:0] stash_move_index,
    input  oid_entry_t [    OID_STASH-1:0] stash_entries,
    input  oid_rows_t  [    OID_STASH-1:0] stash_rows,
    input  logic                           kick_request_valid,
    input  oid_rows_t                      kick_request_rows,
    input  logic                           kick_request_from_way,
    input  logic       [ KICK_COUNT_W-1:0] kick_request_kicks,
    input  oid_entry_t                     victim,
    /* verilator lint_on UNUSEDSIGNAL */
    // Recovery sweep
    input  logic                           sweep_hold,
    input  logic                           sweep_row_valid,
    input  logic                           sweep_row_urgent,
    input  oid_row_t                       sweep_row,
    // Grants
    output logic                           upd_issue,
    output logic                           prg_issue,
    output logic                           delq_issue,
    output logic                           kick_issue,
    output logic                           sweep_issue,
    output logic                           issue_valid,
    output oid_work_t                      issue_work,
    // Stage registers
    output logic                           r_valid,
    output oid_work_t                      r_work,
    output logic                           c_valid,
    output oid_work_t                      c_work,
    output logic                           d_valid,
    output oid_work_t                      d_work
);

  // Round-robin order of the issue candidates below the kick engine
  localparam int CAND_UPD = 0;
  localparam int CAND_PRG = 1;
  localparam int CAND_DELQ = 2;
  localparam int CAND_MOVE = 3;
  localparam int CANDIDATES = 4;

  logic      [        CANDIDATES-1:0] candidate_ready;
  logic      [        CANDIDATES-1:0] grant;
  logic      [$clog2(CANDIDATES)-1:0] rr_pointer;
  logic                               event_room;
  logic                               issue_open;
  logic                               upd_waits;
  logic                               prg_waits;
  oid_rows_t                          sweep_rows;
  logic                               sweep_ready;
  logic                               sweep_first;

  function automatic logic rows_conflict(oid_rows_t rows, logic r_busy, oid_rows_t r_rows,
                                         logic c_busy, oid_rows_t c_rows, logic d_busy,
                                         oid_rows_t d_rows);
    logic conflict;
    conflict = 1'b0;
    for (int w = 0; w < OID_WAYS; w++) begin
      if ((r_busy && rows[w] == r_rows[w]) || (c_busy && rows[w] == c_rows[w]) ||
          (d_busy && rows[w] == d_rows[w])) begin
        conflict = 1'b1;
      end
    end
    return conflict;
  endfunction

  function automatic logic waits_for_instrument(oid_op_e op, instr_t instrument,
                                                logic [INSTR_COUNT-1:0] busy_now);
    logic [(1 << INSTR_W)-1:0] padded;
    padded = (1 << INSTR_W)'(busy_now);
    return (op == OID_INSERT || op == OID_LOOKUP) && padded[instrument];
  endfunction

  // Issue stalls while the decide stage writes, because the entry RAMs are
  // single-port and every issue reads all eight of them. It also stalls
  // while the operations in flight could fill the event buffer.
  assign event_room = 32'(table_event_count) + 32'(r_valid) + 32'(c_valid) + 32'(d_valid) <
      EVENT_DEPTH;
  assign issue_open = clear_done && event_room && !(d_valid && d_writes) && !sweep_hold;

  assign upd_waits = waits_for_instrument(upd_head_req.op, upd_head_req.instrument, busy);
  assign prg_waits = waits_for_instrument(prg_head_req.op, prg_head_req.instrument, busy);

  assign candidate_ready[CAND_UPD] = upd_head_valid && upd_head_credit && !upd_waits &&
      !rows_conflict(
      upd_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_PRG] = prg_head_valid && prg_head_credit && !prg_waits &&
      !rows_conflict(
      prg_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_DELQ] = delq_head_valid && !rows_conflict(
      delq_head_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign candidate_ready[CAND_MOVE] = stash_move_valid && !rows_conflict(
      stash_rows[stash_move_index], r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );

  // Sweep rows, the same row index in both ways
  always_comb begin
    for (int w = 0; w < OID_WAYS; w++) begin
      sweep_rows[w] = sweep_row;
    end
  end

  assign sweep_ready = sweep_row_valid && !rows_conflict(
      sweep_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );
  assign sweep_first = sweep_ready && sweep_row_urgent;

  assign kick_issue = issue_open && !sweep_first && kick_request_valid && !rows_conflict(
      kick_request_rows, r_valid, r_work.rows, c_valid, c_work.rows, d_valid, d_work.rows
  );

  // Kick steps first, then round robin
  always_comb begin
    logic [$clog2(CANDIDATES)-1:0] index;
    grant = '0;
    index = '0;
    if (issue_open && !kick_issue && !sweep_first) begin
      for (int k = CANDIDATES - 1; k >= 0; k--) begin
        index = rr_pointer + $clog2(CANDIDATES)'(k);
        if (candidate_ready[index]) begin
          grant = '0;
          grant[index] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_pointer <= '0;
    end else begin
      for (int k = 0; k < CANDIDATES; k++) begin
        if (grant[k]) begin
          rr_pointer <= $clog2(CANDIDATES)'((k + 1) % CANDIDATES);
        end
      end
    end
  end

  assign upd_issue   = grant[CAND_UPD];
  assign prg_issue   = grant[CAND_PRG];
  assign delq_issue  = grant[CAND_DELQ];
  assign sweep_issue = issue_open && sweep_ready && !kick_issue && grant == '0;
  assign issue_valid = kick_issue || sweep_issue || grant != '0;

  always_comb begin
    issue_work = '0;
    if (sweep_issue) begin
      issue_work.source = WORK_SWEEP;
      issue_work.rows   = sweep_rows;
    end else if (kick_issue) begin
      issue_work.source = WORK_KICK;
      issue_work.key = victim.key;
      issue_work.handle = victim.handle;
      issue_work.rows = kick_request_rows;
      issue_work.from_way = kick_request_from_way;
      issue_work.kicks = kick_request_kicks;
    end else if (grant[CAND_UPD]) begin
      issue_work.source = WORK_UPD;
      issue_work.op = upd_head_req.op;
      issue_work.tag = upd_head_req.tag;
      issue_work.key = {upd_head_req.instrument, upd_head_req.order_id};
      issue_work.handle = upd_head_req.handle;
      issue_work.rows = upd_head_rows;
    end else if (grant[CAND_PRG]) begin
      issue_work.source = WORK_PRG;
      issue_work.op = prg_head_req.op;
      issue_work.tag = prg_head_req.tag;
      issue_work.key = {prg_head_req.instrument, prg_head_req.order_id};
      issue_work.handle = prg_head_req.handle;
      issue_work.rows = prg_head_rows;
    end else if (grant[CAND_DELQ]) begin
      issue_work.source = WORK_DELQ;
      issue_work.op = OID_DELETE;
      issue_work.key = delq_head_key;
      issue_work.handle = delq_head_handle;
      issue_work.rows = delq_head_rows;
    end else begin
      issue_work.source = WORK_MOVE;
      issue_work.key = stash_entries[stash_move_index].key;
      issue_work.handle = stash_entries[stash_move_index].handle;
      issue_work.rows = stash_rows[stash_move_index];
      issue_work.stash_index = stash_move_index;
    end
  end

  // Stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      c_valid <= 1'b0;
      d_valid <= 1'b0;
    end else begin
      r_valid <= issue_valid;
      c_valid <= r_valid;
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    r_work <= issue_work;
    c_work <= r_work;
    d_work <= c_work;
  end

endmodule
