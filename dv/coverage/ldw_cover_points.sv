// Test-plan cover points, bound into ldw_top and the units
/* verilator lint_off DECLFILENAME */

// Each group is compiled only where its bind target is (make defines
// COVER_<module>), so a unit testbench hits the points of its own unit
`ifdef COVER_ldw_oid
`define COVER_ecc
`endif
`ifdef COVER_ldw_level
`define COVER_ecc
`endif
`ifdef COVER_ldw_bucket
`define COVER_ecc
`endif

`ifdef COVER_ldw_top
module ldw_cover_points
  import ldw_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [  RPT_BEAT_W-1:0] rpt_data,
    input logic [RPT_BEAT_W/8-1:0] rpt_keep,
    input logic                    rpt_valid,
    input logic                    rpt_ready,
    input logic                    commit_apply,
    input logic [  WALK_COUNT-1:0] walk_busy
);

  record_t [      RECORDS_PER_BEAT-1:0]                                    records;
  logic    [      RECORDS_PER_BEAT-1:0]                                    kept;
  logic    [POL_SKIP:POL_CANCEL_NEWEST][SCOPE_STP_GROUP:SCOPE_PARTICIPANT] stp_seen;
  logic    [   ORD_POST_ONLY:ORD_LIMIT]                                    accept_seen;
  logic    [RJ_ENGINE_FAULT:RJ_FRAMING]                                    reject_seen;
  logic                                                                    mass_cancel_seen;
  logic                                                                    mass_done_seen;

  assign records = rpt_data;
  for (genvar r = 0; r < RECORDS_PER_BEAT; r++) begin : g_kept
    assign kept[r] = rpt_keep[r*RECORD_W/8];
  end

  // Record classes leaving the report port
  always_comb begin
    stp_seen = '0;
    accept_seen = '0;
    reject_seen = '0;
    mass_cancel_seen = 1'b0;
    mass_done_seen = 1'b0;
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      if (rpt_valid && rpt_ready && kept[r]) begin
        case (records[r].rec_type)
          REC_STP: begin
            if (records[r].code inside {[8'(POL_CANCEL_NEWEST) : 8'(POL_SKIP)]} &&
                records[r].detail inside {[8'(SCOPE_PARTICIPANT) : 8'(SCOPE_STP_GROUP)]}) begin
              stp_seen[3'(records[r].code)][2'(records[r].detail)] = 1'b1;
            end
          end
          REC_ACK_ADD: begin
            if (records[r].detail inside {[ORD_LIMIT : ORD_POST_ONLY]}) begin
              accept_seen[3'(records[r].detail)] = 1'b1;
            end
          end
          REC_REJECT: begin
            if (records[r].code inside {[RJ_FRAMING : RJ_SCOPE]}) begin
              reject_seen[5'(records[r].code)] = 1'b1;
            end
          end
          REC_FAULT: begin
            if (records[r].code == RJ_ENGINE_FAULT) begin
              reject_seen[int'(RJ_ENGINE_FAULT)] = 1'b1;
            end
          end
          REC_MASS_CANCEL: mass_cancel_seen = 1'b1;
          REC_MASS_DONE: mass_done_seen = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // STP policy in each scope
  c_stp_newest_participant :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_NEWEST][SCOPE_PARTICIPANT]);
  c_stp_newest_firm :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_NEWEST][SCOPE_FIRM]);
  c_stp_newest_group :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_NEWEST][SCOPE_STP_GROUP]);
  c_stp_oldest_participant :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_OLDEST][SCOPE_PARTICIPANT]);
  c_stp_oldest_firm :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_OLDEST][SCOPE_FIRM]);
  c_stp_oldest_group :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_OLDEST][SCOPE_STP_GROUP]);
  c_stp_both_participant :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_BOTH][SCOPE_PARTICIPANT]);
  c_stp_both_firm :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_BOTH][SCOPE_FIRM]);
  c_stp_both_group :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_CANCEL_BOTH][SCOPE_STP_GROUP]);
  c_stp_decrement_participant :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_DECREMENT][SCOPE_PARTICIPANT]);
  c_stp_decrement_firm :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_DECREMENT][SCOPE_FIRM]);
  c_stp_decrement_group :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_DECREMENT][SCOPE_STP_GROUP]);
  c_stp_skip_participant :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_SKIP][SCOPE_PARTICIPANT]);
  c_stp_skip_firm :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_SKIP][SCOPE_FIRM]);
  c_stp_skip_group :
  cover property (@(posedge clk) disable iff (!rst_n) stp_seen[POL_SKIP][SCOPE_STP_GROUP]);

  // Order types accepted
  c_accept_limit :
  cover property (@(posedge clk) disable iff (!rst_n) accept_seen[int'(ORD_LIMIT)]);
  c_accept_market :
  cover property (@(posedge clk) disable iff (!rst_n) accept_seen[int'(ORD_MARKET)]);
  c_accept_ioc :
  cover property (@(posedge clk) disable iff (!rst_n) accept_seen[int'(ORD_IOC)]);
  c_accept_fok :
  cover property (@(posedge clk) disable iff (!rst_n) accept_seen[int'(ORD_FOK)]);
  c_accept_post_only :
  cover property (@(posedge clk) disable iff (!rst_n) accept_seen[int'(ORD_POST_ONLY)]);

  // Reject codes, ENGINE_FAULT from FAULT records
  c_reject_framing :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_FRAMING)]);
  c_reject_msg_type :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_MSG_TYPE)]);
  c_reject_order_type :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_ORDER_TYPE)]);
  c_reject_side :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_SIDE)]);
  c_reject_policy :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_POLICY)]);
  c_reject_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_SEQUENCE)]);
  c_reject_instrument :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_INSTRUMENT)]);
  c_reject_participant :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_PARTICIPANT)]);
  c_reject_quantity :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_QUANTITY)]);
  c_reject_price_band :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_PRICE_BAND)]);
  c_reject_closed :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_CLOSED)]);
  c_reject_halted :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_HALTED)]);
  c_reject_post_only :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_POST_ONLY)]);
  c_reject_duplicate_id :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_DUPLICATE_ID)]);
  c_reject_unknown_id :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_UNKNOWN_ID)]);
  c_reject_oid_full :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_OID_FULL)]);
  c_reject_level_full :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_LEVEL_FULL)]);
  c_reject_bucket_full :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_BUCKET_FULL)]);
  c_reject_fok_unfillable :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_FOK_UNFILLABLE)]);
  c_reject_scope :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_SCOPE)]);
  c_reject_engine_fault :
  cover property (@(posedge clk) disable iff (!rst_n) reject_seen[int'(RJ_ENGINE_FAULT)]);

  // Mass cancel
  c_mass_cancel_record :
  cover property (@(posedge clk) disable iff (!rst_n) mass_cancel_seen);
  c_mass_done_record :
  cover property (@(posedge clk) disable iff (!rst_n) mass_done_seen);

  // Epoch commit and report backpressure
  c_commit_while_walking :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && walk_busy != '0);
  c_report_stall_two_records :
  cover property (@(posedge clk) disable iff (!rst_n) rpt_valid && !rpt_ready && kept == '1);

endmodule

bind ldw_top ldw_cover_points u_cover_points (
    .clk         (clk),
    .rst_n       (rst_n),
    .rpt_data    (m_axis_rpt_tdata),
    .rpt_keep    (m_axis_rpt_tkeep),
    .rpt_valid   (m_axis_rpt_tvalid),
    .rpt_ready   (m_axis_rpt_tready),
    .commit_apply(tables.commit_apply),
    .walk_busy   ({u_walk.u_context1.busy, u_walk.u_context0.busy})
);
`endif

`ifdef COVER_ldw_ingress
module ldw_cover_ingress (
    input logic clk,
    input logic rst_n,
    input logic framing_error,
    input logic sequence_gap
);

  c_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) framing_error);
  c_sequence_gap :
  cover property (@(posedge clk) disable iff (!rst_n) sequence_gap);

endmodule

bind ldw_ingress ldw_cover_ingress u_cover_ingress (
    .clk          (clk),
    .rst_n        (rst_n),
    .framing_error(framing_error),
    .sequence_gap (sequence_gap)
);
`endif

`ifdef COVER_ldw_dispatch
module ldw_cover_dispatch
  import ldw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TAG_COUNT-1:0] tag_busy
);

  c_all_tags_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tag_busy == '1);

endmodule

bind ldw_dispatch ldw_cover_dispatch u_cover_dispatch (
    .clk     (clk),
    .rst_n   (rst_n),
    .tag_busy(u_queue.tag_busy)
);
`endif

`ifdef COVER_ldw_update
module ldw_cover_update
  import ldw_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             result_valid,
    input reanchor_result_e result
);

  c_reanchor_applied :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result == REANCHOR_APPLIED);
  c_reanchor_refused :
  cover property (@(posedge clk) disable iff (!rst_n) result_valid && result == REANCHOR_OUT_OF_BAND);

endmodule

bind ldw_update ldw_cover_update u_cover_update (
    .clk         (clk),
    .rst_n       (rst_n),
    .result_valid(reanchor.result_valid),
    .result      (reanchor.result)
);
`endif

// ECC events. The flow merges points by source line, so an event in any of
// the three storage units hits these.
`ifdef COVER_ecc
module ldw_cover_ecc (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic uncorrectable
);

  c_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !uncorrectable);
  c_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) valid && uncorrectable);

endmodule
`endif

`ifdef COVER_ldw_oid
module ldw_cover_oid
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    capture_valid,
    input logic [KICK_COUNT_W-1:0] capture_kicks,
    input logic [ STASH_INDEX_W:0] stash_free_count
);

  // The first victim of a chain is captured with a count of 1
  c_kick_chain :
  cover property (@(posedge clk) disable iff (!rst_n) capture_valid && capture_kicks > 1);
  c_stash_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) stash_free_count < (STASH_INDEX_W + 1)'(OID_STASH));

endmodule

bind ldw_oid ldw_cover_oid u_cover_oid (
    .clk             (clk),
    .rst_n           (rst_n),
    .capture_valid   (kick_capture_valid),
    .capture_kicks   (kick_capture_kicks),
    .stash_free_count(stash_free_count)
);

bind ldw_oid ldw_cover_ecc u_cover_ecc (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (ecc.valid),
    .uncorrectable(ecc.ecc.uncorrectable)
);
`endif

`ifdef COVER_ldw_level
module ldw_cover_level (
    input logic clk,
    input logic rst_n,
    input logic create_ok,
    input logic write_bank
);

  c_level_create_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) create_ok && write_bank);

endmodule

bind ldw_level ldw_cover_level u_cover_level (
    .clk       (clk),
    .rst_n     (rst_n),
    .create_ok (u_decide.s3.valid && u_decide.create_ok3),
    .write_bank(u_decide.set_write_bank3)
);

bind ldw_level ldw_cover_ecc u_cover_ecc (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (ecc.valid),
    .uncorrectable(ecc.ecc.uncorrectable)
);
`endif

`ifdef COVER_ldw_bucket
bind ldw_bucket ldw_cover_ecc u_cover_ecc (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (ecc.valid),
    .uncorrectable(ecc.ecc.uncorrectable)
);
`endif

`ifdef COVER_ldw_bucket_arbiter
module ldw_cover_bucket_arbiter (
    input logic clk,
    input logic rst_n,
    input logic upd_grant,
    input logic upd_starved,
    input logic prg_valid,
    input logic prg_grant,
    input logic prg_starved,
    input logic prg_window_open
);

  c_bucket_starved_grant :
  cover property (@(posedge clk) disable iff (!rst_n) (upd_grant && upd_starved) || (prg_grant && prg_starved));
  c_purge_cap_hold :
  cover property (@(posedge clk) disable iff (!rst_n) prg_valid && !prg_window_open);

endmodule

bind ldw_bucket_arbiter ldw_cover_bucket_arbiter u_cover_bucket_arbiter (
    .clk            (clk),
    .rst_n          (rst_n),
    .upd_grant      (upd_grant),
    .upd_starved    (upd_starved),
    .prg_valid      (prg_valid),
    .prg_grant      (prg_grant),
    .prg_starved    (prg_starved),
    .prg_window_open(prg_window_open)
);
`endif

`ifdef COVER_ldw_walk_context
module ldw_cover_walk
  import ldw_pkg::*;
  import ldw_walk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          classify,
    input slot_action_e [SLOT_COUNT-1:0] actions
);

  c_four_skip_slots :
  cover property (@(posedge clk) disable iff (!rst_n) classify && actions == {SLOT_COUNT{ACT_SKIP}});

endmodule

bind ldw_walk_context ldw_cover_walk u_cover_walk (
    .clk     (clk),
    .rst_n   (rst_n),
    .classify(head_valid && head_ready),
    .actions (actions)
);
`endif
