# Configuration unit tests, at 16 instruments and 32 participants, and the
# reset values once at full size

CFG_UNIT_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_table_if.sv \
  rtl/common/ldw_reanchor_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/cfg/ldw_cfg_tables.sv \
  rtl/cfg/ldw_cfg_counters.sv \
  rtl/cfg/ldw_cfg_errlog.sv \
  rtl/cfg/ldw_cfg.sv \
  rtl/cfg/ldw_cfg_checker.sv \
  dv/unit/cfg/tb_ldw_cfg.sv

TBS += tb_ldw_cfg tb_ldw_cfg_full
tb_ldw_cfg_TOP := tb_ldw_cfg
tb_ldw_cfg_FILES := $(CFG_UNIT_FILES)
# Lint style is held on the RTL by make lint, not on the testbench
tb_ldw_cfg_FLAGS := -Wno-lint -Wno-style
tb_ldw_cfg_full_TOP := tb_ldw_cfg
tb_ldw_cfg_full_FILES := $(CFG_UNIT_FILES)
tb_ldw_cfg_full_FLAGS := -Wno-lint -Wno-style -GINSTRUMENTS=256 -GPARTICIPANTS=1024

TESTS += cfg_reset_values cfg_access cfg_reanchor cfg_timing cfg_random cfg_random_seed2
TESTS += cfg_loss_counters
TESTS += cfg_reset_values_full
cfg_reset_values_TB := tb_ldw_cfg
cfg_access_TB := tb_ldw_cfg
cfg_reanchor_TB := tb_ldw_cfg
cfg_timing_TB := tb_ldw_cfg
cfg_loss_counters_TB := tb_ldw_cfg
cfg_random_TB := tb_ldw_cfg
cfg_random_ARGS := +seed=1
cfg_random_seed2_TB := tb_ldw_cfg
cfg_random_seed2_ARGS := +seed=2 +scenario=cfg_random
cfg_reset_values_full_TB := tb_ldw_cfg_full
cfg_reset_values_full_ARGS := +scenario=cfg_reset_values
