rtl/common/ldw_fifo_checker.sv
rtl/common/ldw_rr_arbiter_checker.sv
rtl/common/ldw_fifo_banked_checker.sv
rtl/level/ldw_level_checker.sv
rtl/level/ldw_level_ecc_checker.sv
rtl/walk/ldw_walk_checker.sv
rtl/oid/ldw_oid_checker.sv
rtl/purge/ldw_purge_checker.sv
rtl/bucket/ldw_bucket_checker.sv
rtl/ingress/ldw_ingress_checker.sv
rtl/dispatch/ldw_dispatch_checker.sv
rtl/cfg/ldw_cfg_checker.sv
rtl/report/ldw_report_checker.sv
rtl/update/ldw_update_checker.sv
rtl/stp/ldw_stp_checker.sv
