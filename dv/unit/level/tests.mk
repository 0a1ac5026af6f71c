# Level server unit tests. The default build has 8 instruments, 128 levels and
# 16 sets per bank so that sets and the pool fill up, the full build runs the
# full sizes.

LEVEL_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/common/ldw_secded_pkg.sv \
  rtl/common/ldw_secded_enc.sv \
  rtl/common/ldw_secded_dec.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/common/ldw_ram_secded.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_banked.sv \
  rtl/common/ldw_fifo.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/common/ldw_fifo_banked_checker.sv \
  rtl/level/ldw_level_pkg.sv \
  rtl/level/ldw_level_hash.sv \
  rtl/level/ldw_level_search.sv \
  rtl/level/ldw_level_set.sv \
  rtl/level/ldw_level_side.sv \
  rtl/level/ldw_level_pool.sv \
  rtl/level/ldw_level_ecc.sv \
  rtl/level/ldw_level_issue.sv \
  rtl/level/ldw_level_ports.sv \
  rtl/level/ldw_level_respond.sv \
  rtl/level/ldw_level_events.sv \
  rtl/level/ldw_level_result.sv \
  rtl/level/ldw_level.sv \
  rtl/level/ldw_level_checker.sv

LEVEL_TB_FILES := $(LEVEL_RTL_FILES) \
  dv/unit/level/tb_level_if.sv \
  dv/unit/level/tb_level_pkg.sv \
  dv/unit/level/tb_level.sv

# Lint style is held on the RTL by make lint, not on testbench classes
LEVEL_TB_FLAGS := -Wno-lint -Wno-style --timescale 1ns/1ps

TBS += tb_level tb_level_full
tb_level_TOP := tb_level
tb_level_FILES := $(LEVEL_TB_FILES)
tb_level_FLAGS := $(LEVEL_TB_FLAGS)
tb_level_full_TOP := tb_level
tb_level_full_FILES := $(LEVEL_TB_FILES)
tb_level_full_FLAGS := $(LEVEL_TB_FLAGS) -GINSTR_COUNT=256 -GLEVEL_COUNT=16384 -GLEVEL_SETS=4096

LEVEL_TESTS := basic random stream collision pool band ecc ecc_burst reset next_delete \
  delete_fault

TESTS += $(LEVEL_TESTS:%=level_%) level_random_seed2 level_band_seed2 level_full_basic \
  level_full_random
$(foreach t,$(LEVEL_TESTS),$(eval level_$(t)_TB := tb_level))
$(foreach t,$(LEVEL_TESTS),$(eval level_$(t)_ARGS := +seed=1 +test=$(t)))
level_random_seed2_TB := tb_level
level_random_seed2_ARGS := +seed=2 +test=random
level_band_seed2_TB := tb_level
level_band_seed2_ARGS := +seed=2 +test=band
level_full_basic_TB := tb_level_full
level_full_basic_ARGS := +seed=1 +test=basic
level_full_random_TB := tb_level_full
level_full_random_ARGS := +seed=1 +test=random
