# Order-ID server unit tests. The default build has 64 rows and 8 instruments,
# the tiny build 4 rows for capacity, the full build the full table size.

OID_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_oid_if.sv \
  rtl/common/ldw_oid_del_if.sv \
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
  rtl/oid/ldw_oid_pkg.sv \
  rtl/oid/ldw_oid_hash.sv \
  rtl/oid/ldw_oid_ways.sv \
  rtl/oid/ldw_oid_port.sv \
  rtl/oid/ldw_oid_delq.sv \
  rtl/oid/ldw_oid_pending.sv \
  rtl/oid/ldw_oid_stash.sv \
  rtl/oid/ldw_oid_kick.sv \
  rtl/oid/ldw_oid_decide.sv \
  rtl/oid/ldw_oid_events.sv \
  rtl/oid/ldw_oid.sv \
  rtl/oid/ldw_oid_checker.sv

OID_TB_FILES := $(OID_RTL_FILES) \
  rtl/cfg/ldw_cfg_errlog.sv \
  dv/unit/oid/oid_tb_if.sv \
  dv/unit/oid/oid_tb_pkg.sv \
  dv/unit/oid/tb_oid.sv

# Lint style is held on the RTL by make lint, not on testbench classes
OID_TB_FLAGS := -Wno-lint -Wno-style --timescale 1ns/1ps

TBS += tb_oid tb_oid_tiny tb_oid_full
tb_oid_TOP := tb_oid
tb_oid_FILES := $(OID_TB_FILES)
tb_oid_FLAGS := $(OID_TB_FLAGS)
tb_oid_tiny_TOP := tb_oid
tb_oid_tiny_FILES := $(OID_TB_FILES)
tb_oid_tiny_FLAGS := $(OID_TB_FLAGS) -GOID_ROWS=4
tb_oid_full_TOP := tb_oid
tb_oid_full_FILES := $(OID_TB_FILES)
tb_oid_full_FLAGS := $(OID_TB_FLAGS) -GOID_ROWS=16384 -GINSTR_COUNT=256

OID_TESTS := basic random collide ecc queue_ecc reset rate ecc_contain ecc_burst queue_burst

TESTS += $(OID_TESTS:%=oid_%) oid_random_seed2 oid_random_seed3 oid_capacity oid_fill
$(foreach t,$(OID_TESTS),$(eval oid_$(t)_TB := tb_oid))
$(foreach t,$(OID_TESTS),$(eval oid_$(t)_ARGS := +seed=1 +test=$(t)))
oid_random_seed2_TB := tb_oid
oid_random_seed2_ARGS := +seed=2 +test=random
oid_random_seed3_TB := tb_oid
oid_random_seed3_ARGS := +seed=3 +test=random
TESTS += oid_random_tiny oid_random_tiny_seed2
oid_random_tiny_TB := tb_oid_tiny
oid_random_tiny_ARGS := +seed=1 +test=random_tiny
oid_random_tiny_seed2_TB := tb_oid_tiny
oid_random_tiny_seed2_ARGS := +seed=2 +test=random_tiny
oid_capacity_TB := tb_oid_tiny
oid_capacity_ARGS := +seed=1 +test=capacity
oid_fill_TB := tb_oid_full
oid_fill_ARGS := +seed=1 +test=fill
