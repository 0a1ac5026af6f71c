# Purge unit tests on a 16-level, 64-bucket book

include dv/unit/common/unit.mk

PURGE_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_hazard_if.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_bucket_if.sv \
  rtl/common/ldw_oid_if.sv \
  rtl/common/ldw_oid_del_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_dlt_if.sv \
  rtl/common/ldw_sweep_if.sv \
  rtl/purge/ldw_purge_pkg.sv \
  rtl/purge/ldw_purge_filters.sv \
  rtl/purge/ldw_purge_scan.sv \
  rtl/purge/ldw_purge_plan.sv \
  rtl/purge/ldw_purge_apply.sv \
  rtl/purge/ldw_purge_bucket_req.sv \
  rtl/purge/ldw_purge_writeback.sv \
  rtl/purge/ldw_purge_level.sv \
  rtl/purge/ldw_purge_holes.sv \
  rtl/purge/ldw_purge_cleanup.sv \
  rtl/purge/ldw_purge.sv \
  rtl/purge/ldw_purge_checker.sv

$(call add_tb,tb_purge,tb_purge,$(PURGE_RTL_FILES) dv/unit/purge/tb_purge.sv,$(UNIT_TB_FLAGS))

PURGE_TESTS := basic scopes compact compact_only watermark reuse ecc compact_idle ecc_compact ecc_link ecc_epoch
PURGE_TESTS += delete_fault link_cut link_cut_empty attr_bad empty_level
PURGE_TESTS += recovery recovery_delete_twice recovery_instrument recovery_slow recovery_twice
PURGE_TESTS += recovery_reset recovery_busy held_keep held_empty held_damaged
PURGE_TESTS += in_flight

$(call add_tests,purge,tb_purge,$(PURGE_TESTS))
$(call add_test,purge_scopes_seed2,tb_purge,+seed=2 +test=scopes)
$(call add_test,purge_compact_seed2,tb_purge,+seed=2 +test=compact)

# Books whose damaged head slots would otherwise be empty, and whose
# instrument 0 would otherwise have no chain of two
$(call add_test,purge_ecc_seed6,tb_purge,+seed=6 +test=ecc)
$(call add_test,purge_ecc_seed15,tb_purge,+seed=15 +test=ecc)
$(call add_test,purge_ecc_link_seed11,tb_purge,+seed=11 +test=ecc_link)
$(call add_test,purge_ecc_link_seed15,tb_purge,+seed=15 +test=ecc_link)

# Long bucket-port holds behind the worker's output register
$(call add_test,purge_hold_scopes,tb_purge,+seed=2 +test=scopes +hold)
$(call add_test,purge_hold_compact,tb_purge,+seed=1 +test=compact +hold)
$(call add_test,purge_hold_delete_fault,tb_purge,+seed=1 +test=delete_fault +hold)
$(call add_test,purge_hold_ecc,tb_purge,+seed=1 +test=ecc +hold)
$(call add_test,purge_hold_ecc_link,tb_purge,+seed=1 +test=ecc_link +hold)
$(call add_test,purge_hold_reset,tb_purge,+seed=1 +test=hold_reset)

# A one-record beat held at the report port while a freed filter slot opens
# again with a new generation
$(call add_test,purge_beat_hold,tb_purge,+test=beat_hold)
