# Walk unit tests, with behavioural bucket and level servers in the testbench

include dv/unit/common/unit.mk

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
  rtl/walk/ldw_walk_ports.sv \
  rtl/walk/ldw_walk_context.sv \
  rtl/walk/ldw_walk_share.sv \
  rtl/walk/ldw_walk_shares.sv \
  rtl/walk/ldw_walk.sv \
  rtl/walk/ldw_walk_checker.sv \
  rtl/stp/ldw_stp_checker.sv

$(call add_tb,tb_walk,tb_ldw_walk,$(WALK_RTL_FILES) \
  dv/unit/walk/tb_walk_pkg.sv \
  dv/unit/walk/tb_ldw_walk.sv,$(UNIT_TB_FLAGS))

WALK_TESTS := policies skip_bucket decrement_equal cancel_oldest_chain fok_own fok_policies filters \
  key_zero unlink ecc_fault random reset skip_rate sweep_1000 response_time \
  delete_fault delete_delayed reset_pending

$(call add_tests,walk,tb_walk,$(WALK_TESTS))
$(call add_test,walk_random_seed2,tb_walk,+seed=2 +test=random)
$(call add_test,walk_random_seed3,tb_walk,+seed=3 +test=random)
