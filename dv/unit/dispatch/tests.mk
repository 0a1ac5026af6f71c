# Dispatch unit tests, on six instruments so that hazards are frequent

TBS += tb_ldw_dispatch
tb_ldw_dispatch_TOP := tb_ldw_dispatch
tb_ldw_dispatch_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_msg_if.sv \
  rtl/common/ldw_table_if.sv \
  rtl/common/ldw_reanchor_if.sv \
  rtl/common/ldw_hazard_if.sv \
  rtl/common/ldw_token_if.sv \
  rtl/common/ldw_rec_if.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/dispatch/ldw_dispatch.sv \
  rtl/dispatch/ldw_dispatch_checker.sv \
  dv/unit/dispatch/tb_ldw_dispatch.sv
# Lint style is held on the RTL by make lint, not on the testbench. The
# saved table copies are whole packed tables, which SIDEEFFECT flags wrongly.
tb_ldw_dispatch_FLAGS := -Wno-lint -Wno-style -Wno-SIDEEFFECT

TESTS += dispatch_latency dispatch_hazard dispatch_random dispatch_random_seed2 \
  dispatch_queue_full dispatch_oldest dispatch_commit dispatch_reset dispatch_reanchor_filter
dispatch_latency_TB := tb_ldw_dispatch
dispatch_hazard_TB := tb_ldw_dispatch
dispatch_random_TB := tb_ldw_dispatch
dispatch_random_ARGS := +seed=1
dispatch_random_seed2_TB := tb_ldw_dispatch
dispatch_random_seed2_ARGS := +seed=2 +scenario=dispatch_random
dispatch_queue_full_TB := tb_ldw_dispatch
dispatch_oldest_TB := tb_ldw_dispatch
dispatch_commit_TB := tb_ldw_dispatch
dispatch_commit_ARGS := +seed=3
dispatch_reset_TB := tb_ldw_dispatch
dispatch_reset_ARGS := +seed=4
dispatch_reanchor_filter_TB := tb_ldw_dispatch
