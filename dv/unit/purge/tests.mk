# Purge unit tests on a 16-level, 64-bucket book

PURGE_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_hazard_if.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_bucket_if.sv \
  rtl/common/ldw_oid_if.sv \
  rtl/common/ldw_oid_del_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_dlt_if.sv \
  rtl/purge/ldw_purge_pkg.sv \
  rtl/purge/ldw_purge_filters.sv \
  rtl/purge/ldw_purge_scan.sv \
  rtl/purge/ldw_purge_plan.sv \
  rtl/purge/ldw_purge_level.sv \
  rtl/purge/ldw_purge_holes.sv \
  rtl/purge/ldw_purge.sv \
  rtl/purge/ldw_purge_checker.sv

TBS += tb_purge
tb_purge_TOP := tb_purge
tb_purge_FILES := $(PURGE_RTL_FILES) dv/unit/purge/tb_purge.sv
# Lint style is held on the RTL by make lint, not on the testbench
tb_purge_FLAGS := -Wno-lint -Wno-style

PURGE_TESTS := basic scopes compact compact_only watermark reuse ecc compact_idle ecc_compact ecc_link ecc_epoch
PURGE_TESTS += delete_fault link_cut link_cut_empty attr_bad empty_level

TESTS += $(PURGE_TESTS:%=purge_%) purge_scopes_seed2 purge_compact_seed2
$(foreach t,$(PURGE_TESTS),$(eval purge_$(t)_TB := tb_purge))
$(foreach t,$(PURGE_TESTS),$(eval purge_$(t)_ARGS := +seed=1 +test=$(t)))
purge_scopes_seed2_TB := tb_purge
purge_scopes_seed2_ARGS := +seed=2 +test=scopes
purge_compact_seed2_TB := tb_purge
purge_compact_seed2_ARGS := +seed=2 +test=compact
