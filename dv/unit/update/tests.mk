# Update unit smoke test against behavioural servers and a reference book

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
  rtl/common/ldw_rr_arbiter.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/update/ldw_update_first.sv \
  rtl/update/ldw_update_start.sv \
  rtl/update/ldw_update_rest.sv \
  rtl/update/ldw_update_engine.sv \
  rtl/update/ldw_update_context.sv \
  rtl/update/ldw_update.sv \
  rtl/update/ldw_update_checker.sv \
  rtl/common/ldw_rr_arbiter_checker.sv

TBS += tb_ldw_update
tb_ldw_update_TOP := tb_ldw_update
tb_ldw_update_FILES := $(UPDATE_RTL_FILES) dv/unit/update/tb_ldw_update.sv
# Lint style is held on the RTL by make lint, not on the testbench. The tests'
# initial block becomes one coroutine of about 16 MB of C++, which gcc takes
# over ten CPU-minutes to compile at -Os and half a minute at -O0.
tb_ldw_update_FLAGS := -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0

TESTS += update_smoke
update_smoke_TB := tb_ldw_update
update_smoke_ARGS := +seed=1

TESTS += update_smoke_seed2
update_smoke_seed2_TB := tb_ldw_update
update_smoke_seed2_ARGS := +seed=2

TESTS += update_covered_merge
update_covered_merge_TB := tb_ldw_update
update_covered_merge_ARGS := +seed=1 +covered_merge

TESTS += update_covered_reuse
update_covered_reuse_TB := tb_ldw_update
update_covered_reuse_ARGS := +seed=1 +covered_reuse

# Uncorrectable responses after a covered order's removal, one per server
TESTS += update_fault_held_delta
update_fault_held_delta_TB := tb_ldw_update
update_fault_held_delta_ARGS := +seed=1 +fault_held_delta +fault_server=level +fault_at=1

# Uncorrectable read responses at random in random traffic
TESTS += update_fault_midphase
update_fault_midphase_TB := tb_ldw_update
update_fault_midphase_ARGS := +seed=1 +fault_midphase +fault_server=any +fault_percent=2

TESTS += update_fault_midphase_seed2
update_fault_midphase_seed2_TB := tb_ldw_update
update_fault_midphase_seed2_ARGS := +seed=2 +fault_midphase +fault_server=any +fault_percent=2

# Reset in the middle of random traffic, six times, then normal traffic
TESTS += update_reset_midphase
update_reset_midphase_TB := tb_ldw_update
update_reset_midphase_ARGS := +seed=1 +reset_midphase

# Uncorrectable answers to level creates, bucket placements and walks
TESTS += update_fault_writes
update_fault_writes_TB := tb_ldw_update
update_fault_writes_ARGS := +seed=1 +fault_midphase +fault_server=any +fault_ops=write +fault_percent=2

TESTS += update_fault_level_create
update_fault_level_create_TB := tb_ldw_update
update_fault_level_create_ARGS := +seed=1 +fault_midphase +fault_server=level +fault_ops=write +fault_percent=5

TESTS += update_fault_walk
update_fault_walk_TB := tb_ldw_update
update_fault_walk_ARGS := +seed=1 +fault_midphase +fault_server=walk +fault_ops=write +fault_percent=5

TESTS += update_fault_walk_seed2
update_fault_walk_seed2_TB := tb_ldw_update
update_fault_walk_seed2_ARGS := +seed=2 +fault_midphase +fault_server=walk +fault_ops=write +fault_percent=5

TESTS += update_fault_bucket_place
update_fault_bucket_place_TB := tb_ldw_update
update_fault_bucket_place_ARGS := +seed=1 +fault_midphase +fault_server=bucket +fault_ops=write +fault_percent=5

# Allocation error after the add created its level, then a sell at that price
TESTS += update_fault_rest_alloc
update_fault_rest_alloc_TB := tb_ldw_update
update_fault_rest_alloc_ARGS := +seed=1 +fault_rest_alloc

# Placement errors on levels that already exist
TESTS += update_fault_bucket_place_old
update_fault_bucket_place_old_TB := tb_ldw_update
update_fault_bucket_place_old_ARGS := +seed=1 +fault_midphase +fault_server=bucket +fault_ops=write +fault_percent=30 +fault_old_levels

# Level deletes answered with a fault keep their chain, answered OK free it once,
# and a free waits behind no tag that a new message uses
TESTS += update_free_after_delete
update_free_after_delete_TB := tb_ldw_update
update_free_after_delete_ARGS := +seed=1 +free_cases

# Seven emptied levels answered at once, more than the pending-free queue holds
TESTS += update_free_queue_full
update_free_queue_full_TB := tb_ldw_update
update_free_queue_full_ARGS := +seed=1 +free_queue_full

# Reset with frees queued and more waiting, then normal traffic
TESTS += update_free_reset
update_free_reset_TB := tb_ldw_update
update_free_reset_ARGS := +seed=1 +free_reset

# Uncorrectable answers to level deletes, order-ID deletes and handle writes
TESTS += update_fault_deletes
update_fault_deletes_TB := tb_ldw_update
update_fault_deletes_ARGS := +seed=1 +fault_midphase +fault_server=any +fault_ops=delete +fault_percent=3

TESTS += update_fault_deletes_seed2
update_fault_deletes_seed2_TB := tb_ldw_update
update_fault_deletes_seed2_ARGS := +seed=2 +fault_midphase +fault_server=any +fault_ops=delete +fault_percent=3

TESTS += update_fault_level_delete
update_fault_level_delete_TB := tb_ldw_update
update_fault_level_delete_ARGS := +seed=1 +fault_midphase +fault_server=level +fault_ops=delete +fault_percent=10
