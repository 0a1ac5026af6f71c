# Configuration unit tests, at 16 instruments and 32 participants, and the
# reset values once at full size

include dv/unit/common/unit.mk

CFG_UNIT_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_table_if.sv \
  rtl/common/ldw_reanchor_if.sv \
  rtl/common/ldw_msg_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/cfg/ldw_cfg_tables.sv \
  rtl/cfg/ldw_cfg_counters.sv \
  rtl/cfg/ldw_cfg_losses.sv \
  rtl/cfg/ldw_cfg_errlog.sv \
  rtl/cfg/ldw_cfg.sv \
  rtl/cfg/ldw_cfg_checker.sv \
  dv/unit/cfg/tb_ldw_cfg.sv

# LOST_LEVELS is forced near its top to test saturation, which Verilator
# sees as a second driver
CFG_TB_FLAGS := $(UNIT_TB_FLAGS) $(UNIT_TB_QUICK_BUILD) -Wno-MULTIDRIVEN

$(call add_tb,tb_ldw_cfg,tb_ldw_cfg,$(CFG_UNIT_FILES),$(CFG_TB_FLAGS))
$(call add_tb,tb_ldw_cfg_full,tb_ldw_cfg,$(CFG_UNIT_FILES), \
  $(CFG_TB_FLAGS) -GINSTRUMENTS=256 -GPARTICIPANTS=1024)

$(call add_test,cfg_reset_values,tb_ldw_cfg)
$(call add_test,cfg_access,tb_ldw_cfg)
$(call add_test,cfg_reanchor,tb_ldw_cfg)
$(call add_test,cfg_reanchor_order,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_reanchor_held,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_commit_order,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_reanchor_registered,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_commit_sequenced,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_timing,tb_ldw_cfg)
$(call add_test,cfg_random,tb_ldw_cfg,+seed=1)
$(call add_test,cfg_random_seed2,tb_ldw_cfg,+seed=2 +scenario=cfg_random)
$(call add_test,cfg_loss_counters,tb_ldw_cfg)
$(call add_test,cfg_shared_fault,tb_ldw_cfg)
$(call add_test,cfg_lost_levels,tb_ldw_cfg)
$(call add_test,cfg_recovery_lock,tb_ldw_cfg)
$(call add_test,cfg_halt_race,tb_ldw_cfg)
$(call add_test,cfg_shared_fault_full,tb_ldw_cfg_full,+scenario=cfg_shared_fault)
$(call add_test,cfg_recovery_lock_full,tb_ldw_cfg_full,+scenario=cfg_recovery_lock)
$(call add_test,cfg_reset_values_full,tb_ldw_cfg_full,+scenario=cfg_reset_values)
