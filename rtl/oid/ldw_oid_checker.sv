// Handshake, pending-row, stash, per-instrument count and sweep checks for ldw_oid
module ldw_oid_checker
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int COUNT_W = 6
) (
    // Whole structs come in, the checks read some of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  clear_done,
    // Client ports
    input logic                                                  upd_req_valid,
    input logic                                                  upd_req_ready,
    input oid_req_t                                              upd_req,
    input logic                                                  upd_rsp_valid,
    input logic                                                  upd_rsp_ready,
    input oid_rsp_t                                              upd_rsp,
    input logic                                                  prg_req_valid,
    input logic                                                  prg_req_ready,
    input oid_req_t                                              prg_req,
    input logic                                                  prg_rsp_valid,
    input logic                                                  prg_rsp_ready,
    input oid_rsp_t                                              prg_rsp,
    input logic                                                  walk_del_valid,
    input logic                                                  walk_del_ready,
    input oid_delete_row_t                                       walk_del_row,
    input logic                                                  prg_del_valid,
    input logic                                                  prg_del_ready,
    input oid_delete_row_t                                       prg_del_row,
    // Pipeline
    input logic                                                  issue_valid,
    input oid_work_t                                             issue_work,
    input logic                                                  r_valid,
    input oid_rows_t                                             r_rows,
    input logic                                                  c_valid,
    input oid_rows_t                                             c_rows,
    input logic                                                  d_valid,
    input oid_work_t                                             d_work,
    input logic            [      OID_WAYS-1:0][OID_ENTRIES-1:0] ram_write_en,
    input logic                                                  upd_rsp_push,
    input logic                                                  upd_rsp_room,
    input logic                                                  prg_rsp_push,
    input logic                                                  prg_rsp_room,
    // Per-instrument counts
    input logic            [   INSTR_COUNT-1:0]                  busy,
    input logic            [   INSTR_COUNT-1:0][    COUNT_W-1:0] count,
    input logic                                                  done_valid,
    // Stash and kick engine
    input oid_entry_t      [     OID_STASH-1:0]                  stash_entries,
    input logic            [   STASH_INDEX_W:0]                  stash_free_count,
    input oid_entry_t                                            victim,
    input logic            [  KICK_COUNT_W-1:0]                  victim_kicks,
    // ECC event buffers
    input logic                                                  table_event_valid,
    input logic                                                  table_event_ready,
    input logic                                                  queue_event_valid,
    input logic                                                  queue_event_ready,
    // Recovery sweep
    input logic                                                  sweep_active,
    input logic            [(1 << INSTR_W)-1:0]                  sweep_mask,
    input logic                                                  sweep_done,
    input logic                                                  sweep_masking,
    input logic            [     OID_STASH-1:0]                  sweep_stash_drop,
    input oid_entry_t      [      OID_WAYS-1:0][OID_ENTRIES-1:0] ram_write_data,
    input logic                                                  stash_write_valid,
    input oid_entry_t                                            stash_write_entry,
    input logic                                                  kick_capture_valid,
    input oid_entry_t                                            kick_capture_entry
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic logic rows_meet(oid_rows_t a, oid_rows_t b);
    logic meet;
    meet = 1'b0;
    for (int w = 0; w < OID_WAYS; w++) begin
      if (a[w] == b[w]) begin
        meet = 1'b1;
      end
    end
    return meet;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic waiting_op(oid_work_t work);
    return (work.source == WORK_UPD || work.source == WORK_PRG) &&
        (work.op == OID_INSERT || work.op == OID_LOOKUP);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Nothing is taken before the clear
  a_no_accept_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_done |-> !upd_req_ready && !prg_req_ready && !walk_del_ready && !prg_del_ready);

  a_no_issue_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_done |-> !issue_valid);

  // Client side of the handshakes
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

  a_walk_del_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_del_valid && !walk_del_ready |=> walk_del_valid && $stable(
      walk_del_row
  ));

  a_prg_del_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_del_valid && !prg_del_ready |=> prg_del_valid && $stable(
      prg_del_row
  ));

  // Server side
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

  a_upd_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) upd_rsp_push |-> upd_rsp_room);

  a_prg_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) prg_rsp_push |-> prg_rsp_room);

  a_one_delete_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_del_ready && prg_del_ready));

  // Pending rows: operations between read and write never share a row
  a_pending_rc :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && c_valid |-> !rows_meet(
      r_rows, c_rows
  ));

  a_pending_rd :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && d_valid |-> !rows_meet(
      r_rows, d_work.rows
  ));

  a_pending_cd :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid && d_valid |-> !rows_meet(
      c_rows, d_work.rows
  ));

  a_issue_clear_of_pending :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !(r_valid && rows_meet(
      issue_work.rows, r_rows
  )) && !(c_valid && rows_meet(
      issue_work.rows, c_rows
  )) && !(d_valid && rows_meet(
      issue_work.rows, d_work.rows
  )));

  // The entry RAMs are single-port
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> ram_write_en == '0);

  // Per-instrument counts
  logic [(1 << INSTR_W)-1:0] busy_padded;
  assign busy_padded = (1 << INSTR_W)'(busy);

  a_wait_for_instrument :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && waiting_op(
      issue_work
  ) |-> !busy_padded[issue_work.key.instrument]);

  a_count_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> count[d_work.key.instrument] != '0);

  // Three operations between issue and decide and eight queued deletes. A
  // count can gain five in a cycle, so a wrap check alone could be jumped.
  localparam int COUNT_LIMIT = 11;

  for (genvar i = 0; i < INSTR_COUNT; i++) begin : g_instrument
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[i]) <= COUNT_LIMIT);
  end

  // No ECC event is dropped
  a_table_event_fits :
  assert property (@(posedge clk) disable iff (!rst_n) table_event_valid |-> table_event_ready);

  a_queue_event_fits :
  assert property (@(posedge clk) disable iff (!rst_n) queue_event_valid |-> queue_event_ready);

  // Stash and victim
  a_reserved_stash_entry :
  assert property (@(posedge clk) disable iff (!rst_n) victim.valid |-> stash_free_count != '0);

  a_kick_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      victim.valid |-> 32'(victim_kicks) <= OID_KICK_LIMIT);

  for (genvar s = 0; s < OID_STASH; s++) begin : g_stash
    a_victim_not_in_stash :
    assert property (@(posedge clk) disable iff (!rst_n)
        victim.valid && stash_entries[s].valid |-> stash_entries[s].key != victim.key);

    for (genvar t = s + 1; t < OID_STASH; t++) begin : g_pair
      a_stash_keys_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          stash_entries[s].valid && stash_entries[t].valid |->
              stash_entries[s].key != stash_entries[t].key);
    end
  end

  // Sweep handshake
  a_sweep_mask_steady :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |=> !sweep_active || $stable(
      sweep_mask
  ));

  // The server ignores mask bits above its instruments
  logic [(1 << INSTR_W)-1:0] served_mask;
  assign served_mask = (1 << INSTR_W)'({INSTR_COUNT{1'b1}});

  a_sweep_mask_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> (sweep_mask & ~served_mask) == '0);

  a_sweep_active_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active && !sweep_done |=> sweep_active);

  a_sweep_done_after_active :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sweep_done) |-> sweep_active);

  a_sweep_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done && sweep_active |=> sweep_done);

  a_sweep_done_lowered :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done && !sweep_active |=> !sweep_done);

  // Nothing places a masked key while the sweep masks
  for (genvar w = 0; w < OID_WAYS; w++) begin : g_sweep_way
    for (genvar e = 0; e < OID_ENTRIES; e++) begin : g_sweep_entry
      a_sweep_no_masked_row_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          sweep_masking && ram_write_en[w][e] && ram_write_data[w][e].valid |->
              !sweep_mask[ram_write_data[w][e].key.instrument]);
    end
  end

  a_sweep_no_masked_stash_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_masking && stash_write_valid && stash_write_entry.valid |->
          !sweep_mask[stash_write_entry.key.instrument]);

  a_sweep_no_masked_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_masking && kick_capture_valid |-> !sweep_mask[kick_capture_entry.key.instrument]);

  a_sweep_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_stash_drop != '0 |-> !stash_write_valid);

  a_sweep_done_clean_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && victim.valid |-> !sweep_mask[victim.key.instrument]);

  for (genvar s = 0; s < OID_STASH; s++) begin : g_sweep_stash
    a_sweep_done_clean_stash :
    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_done && stash_entries[s].valid |-> !sweep_mask[stash_entries[s].key.instrument]);
  end

  c_sweep_done :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sweep_done));

  c_kick_chain_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      victim.valid && 32'(victim_kicks) == OID_KICK_LIMIT);

  c_stash_full :
  cover property (@(posedge clk) disable iff (!rst_n) stash_free_count == '0);

endmodule

bind ldw_oid ldw_oid_checker #(
    .INSTR_COUNT(INSTR_COUNT),
    .COUNT_W    (PENDING_COUNT_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .clear_done        (clear_done),
    .upd_req_valid     (upd.req_valid),
    .upd_req_ready     (upd.req_ready),
    .upd_req           (upd.req),
    .upd_rsp_valid     (upd.rsp_valid),
    .upd_rsp_ready     (upd.rsp_ready),
    .upd_rsp           (upd.rsp),
    .prg_req_valid     (prg.req_valid),
    .prg_req_ready     (prg.req_ready),
    .prg_req           (prg.req),
    .prg_rsp_valid     (prg.rsp_valid),
    .prg_rsp_ready     (prg.rsp_ready),
    .prg_rsp           (prg.rsp),
    .walk_del_valid    (walk_del.valid),
    .walk_del_ready    (walk_del.ready),
    .walk_del_row      (walk_del.row),
    .prg_del_valid     (prg_del.valid),
    .prg_del_ready     (prg_del.ready),
    .prg_del_row       (prg_del.row),
    .issue_valid       (issue_valid),
    .issue_work        (issue_work),
    .r_valid           (r_valid),
    .r_rows            (r_work.rows),
    .c_valid           (c_valid),
    .c_rows            (c_work.rows),
    .d_valid           (d_valid),
    .d_work            (d_work),
    .ram_write_en      (ram_write_en),
    .upd_rsp_push      (upd_rsp_push),
    .upd_rsp_room      (u_upd.rsp_fifo_ready),
    .prg_rsp_push      (prg_rsp_push),
    .prg_rsp_room      (u_prg.rsp_fifo_ready),
    .busy              (busy),
    .count             (pending_count),
    .done_valid        (pending_done_valid),
    .stash_entries     (stash_entries),
    .stash_free_count  (stash_free_count),
    .victim            (victim),
    .victim_kicks      (kick_request_kicks),
    .table_event_valid (table_event_valid),
    .table_event_ready (u_status.u_events.table_ready),
    .queue_event_valid (delq_event_valid),
    .queue_event_ready (u_status.u_events.queue_ready),
    .sweep_active      (sweep.active),
    .sweep_mask        (sweep.mask),
    .sweep_done        (sweep.done),
    .sweep_masking     (sweep_masking),
    .sweep_stash_drop  (sweep_stash_drop),
    .ram_write_data    (ram_write_data),
    .stash_write_valid (stash_write_valid),
    .stash_write_entry (stash_write_entry),
    .kick_capture_valid(kick_capture_valid),
    .kick_capture_entry(kick_capture_entry)
);
