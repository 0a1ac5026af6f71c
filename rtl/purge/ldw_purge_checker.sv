// Purge assertions
module ldw_purge_checker
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   grant_req,
    input instr_t grant_instrument,
    input logic   grant,
    input logic   release_valid,

    input logic    open_valid,
    input logic    open_ready,
    input filter_t open_filter,
    input filter_t filters[FILTER_COUNT],

    input logic          bkt_valid,
    input logic          bkt_ready,
    input bucket_req_t   bkt_req,
    input logic          lvl_valid,
    input logic          lvl_ready,
    input level_req_t    lvl_req,
    input logic          lvl_rsp_valid,
    input level_status_e lvl_rsp_status,
    input logic          oid_valid,
    input logic          oid_ready,
    input oid_req_t      oid_req,

    input logic            del_valid,
    input logic            del_ready,
    input oid_delete_row_t del_row,
    input logic            dlt_valid,
    input logic            dlt_ready,
    input delta_t          dlt_delta,
    input logic            rec_valid,
    input logic            rec_ready,
    input rec_beat_t       rec_beat,

    input epoch_t active_epoch,

    input filter_mask_t                 finished,
    input filter_mask_t                 joined,
    input filter_mask_t                 retire,
    input logic         [TAG_COUNT-1:0] busy,
    input logic                         done_valid,
    input logic         [ FILTER_W-1:0] done_slot,

    input filter_mask_t recovery,
    input filter_mask_t cleaning,
    input logic         recovery_open,

    input logic                      oid_sweep_active,
    input logic                      oid_sweep_done,
    input logic [(1 << INSTR_W)-1:0] oid_sweep_mask,
    input logic                      level_sweep_active,
    input logic                      level_sweep_done,
    input logic [(1 << INSTR_W)-1:0] level_sweep_mask
);

  logic                                held;
  instr_t                              held_instrument;
  logic   [$clog2(FILTER_COUNT+1)-1:0] open_count;
  logic                                rec_has_done;
  logic                                rec_has_cancel;

  // Hazard shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_instrument <= '0;
    end else if (grant) begin
      held <= 1'b1;
      held_instrument <= grant_instrument;
    end else if (release_valid) begin
      held <= 1'b0;
    end
  end

  always_comb begin
    open_count = '0;
    for (int f = 0; f < FILTER_COUNT; f++) begin
      open_count = open_count + filters[f].valid;
    end
    rec_has_done   = 1'b0;
    rec_has_cancel = 1'b0;
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      if (r < int'(rec_beat.count)) begin
        rec_has_done   = rec_has_done || rec_beat.records[r].rec_type == REC_MASS_DONE;
        rec_has_cancel = rec_has_cancel || rec_beat.records[r].rec_type == REC_MASS_CANCEL;
      end
    end
  end

  // Grant handshake
  assert property (@(posedge clk) disable iff (!rst_n) grant_req && !grant |=> grant_req && $stable(
      grant_instrument
  ));
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> grant_req && !held);
  assert property (@(posedge clk) disable iff (!rst_n) grant_req |-> !held);
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> held);

  // Nothing touches a level before its instrument is held
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid |-> held && bkt_req.instrument == held_instrument);
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && !(lvl_req.op inside {LVL_READ, LVL_HOLD, LVL_RELEASE})
      |-> held && lvl_req.instrument == held_instrument);

  // A lost-identity mark or a release names no owner and comes only from a
  // recovery pass, which never holds a level
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && lvl_req.op inside {LVL_HOLD, LVL_RELEASE}
      |-> !lvl_req.record.valid && recovery != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && lvl_req.hold |-> lvl_req.op inside {LVL_WRITE, LVL_DELETE});
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_valid |-> held && oid_req.op == OID_SET_HANDLE && oid_req.instrument == held_instrument);
  assert property (@(posedge clk) disable iff (!rst_n) del_valid |-> held);
  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_valid |-> held && dlt_delta.instrument == held_instrument);
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_has_cancel |-> held);

  // Chain free after the delete's answer. The worker has nothing else
  // outstanding on the level port while its delete is, so the next answer
  // is the delete's. A refused delete may be sent once more in a recovery.
  logic       delete_open;
  logic       delete_refused;
  logic [1:0] delete_refusals;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delete_open <= 1'b0;
      delete_refused <= 1'b0;
      delete_refusals <= '0;
    end else begin
      if (lvl_valid && lvl_ready && lvl_req.op == LVL_DELETE) begin
        delete_open <= 1'b1;
      end else if (lvl_rsp_valid && delete_open) begin
        delete_open <= 1'b0;
        delete_refused <= lvl_rsp_status != LVL_OK;
        if (lvl_rsp_status != LVL_OK) delete_refusals <= delete_refusals + 1'b1;
      end
      if (release_valid) begin
        delete_refused  <= 1'b0;
        delete_refusals <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && bkt_req.op == BKT_FREE_CHAIN |-> !delete_open && !delete_refused);
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && lvl_req.op == LVL_DELETE |-> !delete_open
      && (!delete_refused || (delete_refusals == 2'd1 && recovery != '0)));

  // Filter slots
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open_ready |=> open_valid && $stable(
      open_filter
  ));
  assert property (@(posedge clk) disable iff (!rst_n) int'(open_count) <= FILTER_COUNT);
  assert property (@(posedge clk) disable iff (!rst_n) open_ready == (int'(open_count) < FILTER_COUNT));
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && open_ready |=> open_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n) (finished & joined) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (cleaning & (joined | finished)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) (cleaning & ~recovery) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) recovery_open == (recovery != '0));

  // Cleanup handshakes. A request rises only on an idle server, holds its
  // mask, and falls only once its server is done.
  assert property (@(posedge clk) disable iff (!rst_n) $rose(oid_sweep_active) |-> !oid_sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      level_sweep_active
  ) |-> !level_sweep_done);
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_sweep_active && !oid_sweep_done |=> oid_sweep_active);
  assert property (@(posedge clk) disable iff (!rst_n)
      level_sweep_active && !level_sweep_done |=> level_sweep_active);
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_sweep_active |=> !oid_sweep_active || $stable(
      oid_sweep_mask
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      level_sweep_active |=> !level_sweep_active || $stable(
      level_sweep_mask
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_sweep_active || level_sweep_active |-> cleaning != '0);
  assert property (@(posedge clk) disable iff (!rst_n) oid_sweep_mask == level_sweep_mask);

  // The level server cleans through the purge's request path, so the purge
  // has nothing on its level port while that sweep runs
  assert property (@(posedge clk) disable iff (!rst_n) level_sweep_active |-> !lvl_valid);
  assert property (@(posedge clk) disable iff (!rst_n) level_sweep_active |-> !lvl_rsp_valid);

  // MASS_DONE only for a retired filter, alone in its beat
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_has_done |-> done_valid && finished[done_slot]
      && filters[done_slot].valid && rec_beat.count == 2'd1
      && rec_beat.records[0].other == 64'(filters[done_slot].generation));
  assert property (@(posedge clk) disable iff (!rst_n)
      finished[done_slot] && done_valid |-> filters[done_slot].valid);

  // MASS_DONE after every context busy at the retire has been idle
  logic [FILTER_COUNT-1:0][TAG_COUNT-1:0] in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        in_flight[f] <= retire[f] ? busy : in_flight[f] & busy;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> in_flight[done_slot] == '0);

  // Compaction delta epoch. With no filter joined the pass cannot be a mass
  // cancel's, so a new delta shows the epoch active in the cycle before.
  logic   dlt_valid_q;
  epoch_t active_epoch_q;

  always_ff @(posedge clk) begin
    dlt_valid_q <= dlt_valid;
    active_epoch_q <= active_epoch;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_valid && !dlt_valid_q && joined == '0 |-> dlt_delta.epoch == active_epoch_q);

  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      bkt_valid && !bkt_ready |=> bkt_valid && $stable(
      bkt_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      oid_valid && !oid_ready |=> oid_valid && $stable(
      oid_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      del_valid && !del_ready |=> del_valid && $stable(
      del_row
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_valid && !dlt_ready |=> dlt_valid && $stable(
      dlt_delta
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_beat
  ));

endmodule

bind ldw_purge ldw_purge_checker u_purge_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .grant_req         (hazard.grant_req),
    .grant_instrument  (hazard.grant_instrument),
    .grant             (hazard.grant),
    .release_valid     (hazard.release_valid),
    .open_valid        (hazard.open_valid),
    .open_ready        (hazard.open_ready),
    .open_filter       (hazard.open_filter),
    .filters           (filters),
    .bkt_valid         (bkt.req_valid),
    .bkt_ready         (bkt.req_ready),
    .bkt_req           (bkt.req),
    .lvl_valid         (lvl.req_valid),
    .lvl_ready         (lvl.req_ready),
    .lvl_req           (lvl.req),
    .lvl_rsp_valid     (lvl.rsp_valid),
    .lvl_rsp_status    (lvl.rsp.status),
    .oid_valid         (oid.req_valid),
    .oid_ready         (oid.req_ready),
    .oid_req           (oid.req),
    .del_valid         (del.valid),
    .del_ready         (del.ready),
    .del_row           (del.row),
    .dlt_valid         (dlt.valid),
    .dlt_ready         (dlt.ready),
    .dlt_delta         (dlt.delta),
    .rec_valid         (rec.valid),
    .rec_ready         (rec.ready),
    .rec_beat          (rec.beat),
    .active_epoch      (active_epoch),
    .finished          (finished),
    .joined            (joined),
    .retire            (retire),
    .busy              (busy),
    .done_valid        (done_valid),
    .done_slot         (done_slot),
    .recovery          (recovery),
    .cleaning          (cleaning),
    .recovery_open     (recovery_open),
    .oid_sweep_active  (oid_sweep.active),
    .oid_sweep_done    (oid_sweep.done),
    .oid_sweep_mask    (oid_sweep.mask),
    .level_sweep_active(level_sweep.active),
    .level_sweep_done  (level_sweep.done),
    .level_sweep_mask  (level_sweep.mask)
);
