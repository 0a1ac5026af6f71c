# Level server unit tests. The default build has 8 instruments, 128 levels and
# 16 sets per bank so that sets and the pool fill up, the full build runs the
# full sizes.

include dv/unit/common/unit.mk

LEVEL_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/common/ldw_sweep_if.sv \
  $(COMMON_RTL_FILES) \
  rtl/level/ldw_level_pkg.sv \
  rtl/level/ldw_level_hash.sv \
  rtl/level/ldw_level_search.sv \
  rtl/level/ldw_level_set.sv \
  rtl/level/ldw_level_side.sv \
  rtl/level/ldw_level_pool.sv \
  rtl/level/ldw_level_records.sv \
  rtl/level/ldw_level_row.sv \
  rtl/level/ldw_level_sweep.sv \
  rtl/level/ldw_level_ecc.sv \
  rtl/level/ldw_level_issue.sv \
  rtl/level/ldw_level_ports.sv \
  rtl/level/ldw_level_respond.sv \
  rtl/level/ldw_level_events.sv \
  rtl/level/ldw_level_result.sv \
  rtl/level/ldw_level_decide.sv \
  rtl/level/ldw_level.sv \
  rtl/level/ldw_level_checker.sv \
  rtl/level/ldw_level_ecc_checker.sv

LEVEL_TB_FILES := $(LEVEL_RTL_FILES) \
  dv/unit/level/tb_level_if.sv \
  dv/unit/level/tb_level_pkg.sv \
  dv/unit/level/tb_level.sv

LEVEL_TB_FLAGS := $(UNIT_TB_FLAGS) --timescale 1ns/1ps

$(call add_tb,tb_level,tb_level,$(LEVEL_TB_FILES),$(LEVEL_TB_FLAGS))
$(call add_tb,tb_level_full,tb_level,$(LEVEL_TB_FILES), \
  $(LEVEL_TB_FLAGS) -GINSTR_COUNT=256 -GLEVEL_COUNT=16384 -GLEVEL_SETS=4096)

LEVEL_TESTS := basic random stream collision pool band ecc ecc_burst reset next_delete starve \
  delete_fault hash_set records free_stack sweep sweep_damaged held held_random

$(call add_tests,level,tb_level,$(LEVEL_TESTS))
$(call add_test,level_random_seed2,tb_level,+seed=2 +test=random)
$(call add_test,level_band_seed2,tb_level,+seed=2 +test=band)
$(call add_test,level_full_basic,tb_level_full,+seed=1 +test=basic)
$(call add_test,level_full_random,tb_level_full,+seed=1 +test=random)
$(call add_test,level_full_sweep,tb_level_full,+seed=1 +test=sweep)

# Answer and event queues against their FIFO-based reference, and the set
# sweep write-back for every instrument code at the sizes that are built
LEVEL_QUEUE_FILES := $(LEVEL_RTL_FILES) \
  dv/unit/level/tb_level_queues_ref.sv \
  dv/unit/level/tb_level_queues.sv

$(call add_tb,tb_level_queues,tb_level_queues,$(LEVEL_QUEUE_FILES), \
  $(LEVEL_TB_FLAGS) $(UNIT_TB_QUICK_BUILD))

LEVEL_QUEUE_TESTS := ecc_random ecc_burst ecc_reset rsp_random rsp_full rsp_reset
$(call add_tests,level_queue,tb_level_queues,$(LEVEL_QUEUE_TESTS))

LEVEL_PICK_FILES := $(LEVEL_RTL_FILES) dv/unit/level/tb_level_sweep_pick.sv

$(call add_tb,tb_level_sweep_pick,tb_level_sweep_pick,$(LEVEL_PICK_FILES),$(LEVEL_TB_FLAGS))
$(call add_tb,tb_level_sweep_pick_16,tb_level_sweep_pick,$(LEVEL_PICK_FILES), \
  $(LEVEL_TB_FLAGS) -GINSTR_COUNT=16)
$(call add_tb,tb_level_sweep_pick_256,tb_level_sweep_pick,$(LEVEL_PICK_FILES), \
  $(LEVEL_TB_FLAGS) -GINSTR_COUNT=256)
$(call add_tb,tb_level_sweep_pick_12,tb_level_sweep_pick,$(LEVEL_PICK_FILES), \
  $(LEVEL_TB_FLAGS) -GINSTR_COUNT=12)
$(call add_tb,tb_level_sweep_pick_100,tb_level_sweep_pick,$(LEVEL_PICK_FILES), \
  $(LEVEL_TB_FLAGS) -GINSTR_COUNT=100)

$(foreach size,8 16 256 12 100,$(foreach name,codes random, \
  $(call add_test,level_sweep_pick_$(name)_$(size), \
    tb_level_sweep_pick$(if $(filter 8,$(size)),,_$(size)),+seed=1 +test=$(name))))

# Set sweep of the whole server at the layout size and at instrument counts
# that are not powers of two, with entries of unserved codes planted. These
# short tests build without C++ optimization, as the queue testbench does.
$(foreach size,16 12 100,$(call add_tb,tb_level_$(size),tb_level,$(LEVEL_TB_FILES), \
  $(LEVEL_TB_FLAGS) $(UNIT_TB_QUICK_BUILD) -GINSTR_COUNT=$(size)))
$(foreach size,16 12 100,$(call add_test,level_sweep_served_$(size), \
  tb_level_$(size),+seed=1 +test=served))
$(call add_test,level_sweep_pick_writes_8,tb_level_sweep_pick,+seed=1 +test=writes)
$(call add_test,level_sweep_pick_writes_256,tb_level_sweep_pick_256,+seed=1 +test=writes)
