rtl/common/ldw_secded_pkg.sv
rtl/common/ldw_secded_enc.sv
rtl/common/ldw_secded_dec.sv
rtl/common/ldw_ram_1p.sv
rtl/common/ldw_ram_secded.sv
rtl/common/ldw_fifo_flop.sv
rtl/common/ldw_fifo_banked.sv
rtl/common/ldw_fifo.sv
rtl/common/ldw_rr_arbiter.sv
rtl/common/ldw_pkg.sv
rtl/common/ldw_msg_if.sv
rtl/common/ldw_token_if.sv
rtl/common/ldw_table_if.sv
rtl/common/ldw_reanchor_if.sv
rtl/common/ldw_hazard_if.sv
rtl/common/ldw_walk_if.sv
rtl/common/ldw_oid_if.sv
rtl/common/ldw_oid_del_if.sv
rtl/common/ldw_level_if.sv
rtl/common/ldw_bucket_if.sv
rtl/common/ldw_bucket_walk_if.sv
rtl/common/ldw_rec_if.sv
rtl/common/ldw_dlt_if.sv
rtl/common/ldw_ecc_if.sv
rtl/common/ldw_sweep_if.sv
rtl/level/ldw_level_pkg.sv
rtl/level/ldw_level_hash.sv
rtl/level/ldw_level_search.sv
rtl/level/ldw_level_set.sv
rtl/level/ldw_level_side.sv
rtl/level/ldw_level_pool.sv
rtl/level/ldw_level_records.sv
rtl/level/ldw_level_row.sv
rtl/level/ldw_level_sweep.sv
rtl/level/ldw_level_ecc.sv
rtl/level/ldw_level_issue.sv
rtl/level/ldw_level_ports.sv
rtl/level/ldw_level_respond.sv
rtl/level/ldw_level_events.sv
rtl/level/ldw_level_result.sv
rtl/level/ldw_level_decide.sv
rtl/level/ldw_level.sv
rtl/walk/ldw_walk_pkg.sv
rtl/stp/ldw_stp.sv
rtl/walk/ldw_walk_front.sv
rtl/walk/ldw_walk_fill.sv
rtl/walk/ldw_walk_emit.sv
rtl/walk/ldw_walk_ports.sv
rtl/walk/ldw_walk_context.sv
rtl/walk/ldw_walk_share.sv
rtl/walk/ldw_walk_shares.sv
rtl/walk/ldw_walk.sv
rtl/oid/ldw_oid_pkg.sv
rtl/oid/ldw_oid_hash.sv
rtl/oid/ldw_oid_ways.sv
rtl/oid/ldw_oid_port.sv
rtl/oid/ldw_oid_delq.sv
rtl/oid/ldw_oid_pending.sv
rtl/oid/ldw_oid_stash.sv
rtl/oid/ldw_oid_kick.sv
rtl/oid/ldw_oid_decide.sv
rtl/oid/ldw_oid_events.sv
rtl/oid/ldw_oid_issue.sv
rtl/oid/ldw_oid_compare.sv
rtl/oid/ldw_oid_sweep.sv
rtl/oid/ldw_oid_status.sv
rtl/oid/ldw_oid.sv
rtl/purge/ldw_purge_pkg.sv
rtl/purge/ldw_purge_filters.sv
rtl/purge/ldw_purge_scan.sv
rtl/purge/ldw_purge_plan.sv
rtl/purge/ldw_purge_apply.sv
rtl/purge/ldw_purge_bucket_req.sv
rtl/purge/ldw_purge_writeback.sv
rtl/purge/ldw_purge_level.sv
rtl/purge/ldw_purge_holes.sv
rtl/purge/ldw_purge_cleanup.sv
rtl/purge/ldw_purge.sv
rtl/bucket/ldw_bucket_arbiter.sv
rtl/bucket/ldw_bucket_freelist.sv
rtl/bucket/ldw_bucket_pending.sv
rtl/bucket/ldw_bucket_ecc.sv
rtl/bucket/ldw_bucket_walk_request.sv
rtl/bucket/ldw_bucket_client_request.sv
rtl/bucket/ldw_bucket_respond.sv
rtl/bucket/ldw_bucket.sv
rtl/ingress/ldw_ingress.sv
rtl/dispatch/ldw_dispatch_input.sv
rtl/dispatch/ldw_dispatch_queue.sv
rtl/dispatch/ldw_dispatch_payload.sv
rtl/dispatch/ldw_dispatch.sv
rtl/cfg/ldw_cfg_counters.sv
rtl/cfg/ldw_cfg_losses.sv
rtl/cfg/ldw_cfg_errlog.sv
rtl/cfg/ldw_cfg_tables.sv
rtl/cfg/ldw_cfg.sv
rtl/report/ldw_report_merge.sv
rtl/report/ldw_report.sv
rtl/update/ldw_update_pkg.sv
rtl/update/ldw_update_step_pkg.sv
rtl/update/ldw_update_first.sv
rtl/update/ldw_update_start.sv
rtl/update/ldw_update_rest.sv
rtl/update/ldw_update_engine.sv
rtl/update/ldw_update_context.sv
rtl/update/ldw_update_bucket_port.sv
rtl/update/ldw_update_walk_port.sv
rtl/update/ldw_update.sv
rtl/top/ldw_top.sv
