# Update unit smoke test against behavioural servers and a reference book

include dv/unit/common/unit.mk

UPDATE_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_token_if.sv \
  rtl/common/ldw_oid_if.sv \
  rtl/common/ldw_level_if.sv \
  rtl/common/ldw_bucket_if.sv \
  rtl/common/ldw_walk_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_dlt_if.sv \
  rtl/common/ldw_reanchor_if.sv \
  rtl/update/ldw_update_pkg.sv \
  rtl/update/ldw_update_step_pkg.sv \
  rtl/common/ldw_rr_arbiter.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/update/ldw_update_first.sv \
  rtl/update/ldw_update_start.sv \
  rtl/update/ldw_update_rest.sv \
  rtl/update/ldw_update_engine.sv \
  rtl/update/ldw_update_context.sv \
  rtl/update/ldw_update_bucket_port.sv \
  rtl/update/ldw_update_walk_port.sv \
  rtl/update/ldw_update.sv \
  rtl/update/ldw_update_checker.sv \
  rtl/common/ldw_rr_arbiter_checker.sv

# The tests' initial block becomes one coroutine of about 16 MB of C++, which
# gcc takes over ten CPU-minutes to compile at -Os and half a minute at -O0
$(call add_tb,tb_ldw_update,tb_ldw_update,$(UPDATE_RTL_FILES) dv/unit/update/tb_ldw_update.sv, \
  $(UNIT_TB_FLAGS) -MAKEFLAGS OPT_FAST=-O0)

$(call add_test,update_smoke,tb_ldw_update,+seed=1)
$(call add_test,update_smoke_seed2,tb_ldw_update,+seed=2)
$(call add_test,update_covered_merge,tb_ldw_update,+seed=1 +covered_merge)
$(call add_test,update_covered_reuse,tb_ldw_update,+seed=1 +covered_reuse)

# Uncorrectable responses after a covered order's removal, one per server
$(call add_test,update_fault_held_delta,tb_ldw_update, \
  +seed=1 +fault_held_delta +fault_server=level +fault_at=1)

# Uncorrectable read responses at random in random traffic
$(call add_test,update_fault_midphase,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=any +fault_percent=2)
$(call add_test,update_fault_midphase_seed2,tb_ldw_update, \
  +seed=2 +fault_midphase +fault_server=any +fault_percent=2)

# Reset in the middle of random traffic, six times, then normal traffic
$(call add_test,update_reset_midphase,tb_ldw_update,+seed=1 +reset_midphase)

# Uncorrectable answers to level creates, bucket placements and walks
$(call add_test,update_fault_writes,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=any +fault_ops=write +fault_percent=2)
$(call add_test,update_fault_level_create,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=level +fault_ops=write +fault_percent=5)
$(call add_test,update_fault_walk,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=walk +fault_ops=write +fault_percent=5)
$(call add_test,update_fault_walk_seed2,tb_ldw_update, \
  +seed=2 +fault_midphase +fault_server=walk +fault_ops=write +fault_percent=5)
$(call add_test,update_fault_bucket_place,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=bucket +fault_ops=write +fault_percent=5)

# Allocation error after the add created its level, then a sell at that price
$(call add_test,update_fault_rest_alloc,tb_ldw_update,+seed=1 +fault_rest_alloc)

# Placement errors on levels that already exist
$(call add_test,update_fault_bucket_place_old,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=bucket +fault_ops=write +fault_percent=30 +fault_old_levels)

# Level deletes answered with a fault keep their chain, answered OK free it once,
# and a free waits behind no tag that a new message uses
$(call add_test,update_free_after_delete,tb_ldw_update,+seed=1 +free_cases)

# Seven emptied levels answered at once, more than the pending-free queue holds
$(call add_test,update_free_queue_full,tb_ldw_update,+seed=1 +free_queue_full)

# Reset with frees queued and more waiting, then normal traffic
$(call add_test,update_free_reset,tb_ldw_update,+seed=1 +free_reset)

# Uncorrectable answers to level deletes, order-ID deletes and handle writes
$(call add_test,update_fault_deletes,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=any +fault_ops=delete +fault_percent=3)
$(call add_test,update_fault_deletes_seed2,tb_ldw_update, \
  +seed=2 +fault_midphase +fault_server=any +fault_ops=delete +fault_percent=3)
$(call add_test,update_fault_level_delete,tb_ldw_update, \
  +seed=1 +fault_midphase +fault_server=level +fault_ops=delete +fault_percent=10)

# Level deletes answered OK while the bucket write of the same phase waits
# behind a write held at the store, for cancels and for requeues
$(call add_test,update_free_write_order,tb_ldw_update,+seed=1 +test=free_write_order)
$(call add_test,update_free_write_requeue,tb_ldw_update,+seed=1 +test=free_write_requeue)

# Reset while several contexts hold a free and a waiting write, then normal traffic
$(call add_test,update_free_write_reset,tb_ldw_update,+seed=1 +test=free_write_reset)

# Adds and requeues whose crossing test meets covered orders, of every kind
$(call add_test,update_covered_cross,tb_ldw_update,+seed=1 +test=covered_cross)

# Crossing adds and requeues under a participant filter, live or covered at the head
$(call add_test,update_covered_head,tb_ldw_update,+seed=1 +test=covered_head)

# Empty head buckets, a covered requeue head, covered asks only, and storage
# errors in the covered-order check of a crossing add or requeue
$(call add_test,update_covered_head_chain,tb_ldw_update,+seed=1 +test=covered_head_chain)
