# Order-ID server unit tests. The default build has 64 rows and 8 instruments,
# the tiny build 4 rows for capacity, the full build the full table size.

include dv/unit/common/unit.mk

OID_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_oid_if.sv \
  rtl/common/ldw_oid_del_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/common/ldw_sweep_if.sv \
  $(COMMON_RTL_FILES) \
  rtl/oid/ldw_oid_pkg.sv \
  rtl/oid/ldw_oid_hash.sv \
  rtl/oid/ldw_oid_ways.sv \
  rtl/oid/ldw_oid_port.sv \
  rtl/oid/ldw_oid_delq.sv \
  rtl/oid/ldw_oid_pending.sv \
  rtl/oid/ldw_oid_stash.sv \
  rtl/oid/ldw_oid_kick.sv \
  rtl/oid/ldw_oid_decide.sv \
  rtl/oid/ldw_oid_events.sv \
  rtl/oid/ldw_oid_issue.sv \
  rtl/oid/ldw_oid_compare.sv \
  rtl/oid/ldw_oid_sweep.sv \
  rtl/oid/ldw_oid_status.sv \
  rtl/oid/ldw_oid.sv \
  rtl/oid/ldw_oid_checker.sv

OID_TB_FILES := $(OID_RTL_FILES) \
  rtl/cfg/ldw_cfg_errlog.sv \
  dv/unit/oid/oid_tb_if.sv \
  dv/unit/oid/oid_tb_pkg.sv \
  dv/unit/oid/tb_oid.sv

OID_TB_FLAGS := $(UNIT_TB_FLAGS) $(UNIT_TB_QUICK_BUILD) --timescale 1ns/1ps

$(call add_tb,tb_oid,tb_oid,$(OID_TB_FILES),$(OID_TB_FLAGS))
$(call add_tb,tb_oid_tiny,tb_oid,$(OID_TB_FILES),$(OID_TB_FLAGS) -GOID_ROWS=4)
$(call add_tb,tb_oid_full,tb_oid,$(OID_TB_FILES),$(OID_TB_FLAGS) -GOID_ROWS=16384 -GINSTR_COUNT=256)

OID_TESTS := basic random collide ecc queue_ecc reset rate ecc_contain ecc_burst queue_burst \
  ecc_repeat

$(call add_tests,oid,tb_oid,$(OID_TESTS))
$(call add_test,oid_random_seed2,tb_oid,+seed=2 +test=random)
$(call add_test,oid_random_seed3,tb_oid,+seed=3 +test=random)
$(call add_test,oid_capacity,tb_oid_tiny,+seed=1 +test=capacity)
$(call add_test,oid_fill,tb_oid_full,+seed=1 +test=fill)
$(call add_test,oid_random_tiny,tb_oid_tiny,+seed=1 +test=random_tiny)
$(call add_test,oid_random_tiny_seed2,tb_oid_tiny,+seed=2 +test=random_tiny)

# Delete queue under load, with the queue scoreboard on
OID_QUEUE_TESTS := queue_hold queue_marker queue_reset queue_rate queue_address \
  queue_address_skip queue_address_wrap queue_address_conflict queue_address_reset

$(call add_tests,oid,tb_oid,$(OID_QUEUE_TESTS))
$(call add_test,oid_random_watch,tb_oid,+seed=1 +test=random +watch)
$(call add_test,oid_reset_watch,tb_oid,+seed=1 +test=reset +watch)
$(call add_test,oid_queue_ecc_watch,tb_oid,+seed=1 +test=queue_ecc +watch)
$(call add_test,oid_queue_burst_watch,tb_oid,+seed=1 +test=queue_burst +watch)
$(call add_test,oid_random_tiny_watch,tb_oid_tiny,+seed=1 +test=random_tiny +watch)

# Recovery sweep
OID_SWEEP_TESTS := sweep sweep_kick sweep_queued sweep_ecc

$(call add_tests,oid,tb_oid,$(OID_SWEEP_TESTS))
