# Dispatch unit tests, on six instruments so that hazards are frequent

include dv/unit/common/unit.mk

DISPATCH_TB_FILES := \
  rtl/common/ldw_secded_pkg.sv \
  rtl/common/ldw_secded_enc.sv \
  rtl/common/ldw_secded_dec.sv \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_msg_if.sv \
  rtl/common/ldw_table_if.sv \
  rtl/common/ldw_reanchor_if.sv \
  rtl/common/ldw_hazard_if.sv \
  rtl/common/ldw_token_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_ecc_if.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/update/ldw_update_pkg.sv \
  rtl/update/ldw_update_step_pkg.sv \
  rtl/update/ldw_update_first.sv \
  rtl/dispatch/ldw_dispatch_input.sv \
  rtl/dispatch/ldw_dispatch_queue.sv \
  rtl/dispatch/ldw_dispatch_payload.sv \
  rtl/dispatch/ldw_dispatch.sv \
  rtl/dispatch/ldw_dispatch_checker.sv \
  dv/unit/dispatch/tb_ldw_dispatch.sv

# The saved table copies are whole packed tables, which SIDEEFFECT flags wrongly
$(call add_tb,tb_ldw_dispatch,tb_ldw_dispatch,$(DISPATCH_TB_FILES),$(UNIT_TB_FLAGS) -Wno-SIDEEFFECT)

$(call add_test,dispatch_latency,tb_ldw_dispatch)
$(call add_test,dispatch_hazard,tb_ldw_dispatch)
$(call add_test,dispatch_random,tb_ldw_dispatch,+seed=1)
$(call add_test,dispatch_random_seed2,tb_ldw_dispatch,+seed=2 +scenario=dispatch_random)
$(call add_test,dispatch_queue_full,tb_ldw_dispatch)
$(call add_test,dispatch_oldest,tb_ldw_dispatch)
$(call add_test,dispatch_commit,tb_ldw_dispatch,+seed=3)
$(call add_test,dispatch_reset,tb_ldw_dispatch,+seed=4)
$(call add_test,dispatch_reanchor_filter,tb_ldw_dispatch)
$(call add_test,dispatch_recovery_wait,tb_ldw_dispatch)
$(call add_test,dispatch_recovery_random,tb_ldw_dispatch,+seed=11)
$(call add_test,dispatch_wait_release,tb_ldw_dispatch)
$(call add_test,dispatch_ecc_corrected,tb_ldw_dispatch,+seed=5)
$(call add_test,dispatch_ecc_add,tb_ldw_dispatch,+seed=6)
$(call add_test,dispatch_ecc_cancel,tb_ldw_dispatch,+seed=7)
$(call add_test,dispatch_ecc_mass_cancel,tb_ldw_dispatch,+seed=8)
$(call add_test,dispatch_ecc_reanchor,tb_ldw_dispatch,+seed=9)
$(call add_test,dispatch_ecc_both_words,tb_ldw_dispatch,+seed=10)
