# Walk unit tests, with behavioural bucket and level servers in the testbench

WALK_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_walk_if.sv \
  rtl/common/ldw_bucket_walk_if.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_oid_del_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_dlt_if.sv \
  rtl/common/ldw_secded_pkg.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_banked.sv \
  rtl/common/ldw_fifo.sv \
  rtl/common/ldw_rr_arbiter.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/common/ldw_fifo_banked_checker.sv \
  rtl/common/ldw_rr_arbiter_checker.sv \
  rtl/walk/ldw_walk_pkg.sv \
  rtl/stp/ldw_stp.sv \
  rtl/walk/ldw_walk_front.sv \
  rtl/walk/ldw_walk_fill.sv \
  rtl/walk/ldw_walk_emit.sv \
  rtl/walk/ldw_walk_context.sv \
  rtl/walk/ldw_walk_share.sv \
  rtl/walk/ldw_walk.sv \
  rtl/walk/ldw_walk_checker.sv \
  rtl/stp/ldw_stp_checker.sv

TBS += tb_walk
tb_walk_TOP := tb_ldw_walk
tb_walk_FILES := $(WALK_RTL_FILES) \
  dv/unit/walk/tb_walk_pkg.sv \
  dv/unit/walk/tb_ldw_walk.sv
# Lint style is held on the RTL by make lint, not on testbench classes
tb_walk_FLAGS := -Wno-lint -Wno-style

WALK_TESTS := policies skip_bucket decrement_equal cancel_oldest_chain fok_own fok_policies filters \
  key_zero unlink ecc_fault random reset skip_rate sweep_1000 response_time \
  delete_fault delete_delayed reset_pending

TESTS += $(WALK_TESTS:%=walk_%) walk_random_seed2 walk_random_seed3
$(foreach t,$(WALK_TESTS),$(eval walk_$(t)_TB := tb_walk))
$(foreach t,$(WALK_TESTS),$(eval walk_$(t)_ARGS := +seed=1 +test=$(t)))
walk_random_seed2_TB := tb_walk
walk_random_seed2_ARGS := +seed=2 +test=random
walk_random_seed3_TB := tb_walk
walk_random_seed3_ARGS := +seed=3 +test=random
