# Bucket store unit tests, mostly at 64 buckets so the checker keeps its
# shadow free map, and a few at full size

BUCKET_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_bucket_if.sv \
  rtl/common/ldw_bucket_walk_if.sv \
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
  rtl/bucket/ldw_bucket_arbiter.sv \
  rtl/bucket/ldw_bucket_freelist.sv \
  rtl/bucket/ldw_bucket_pending.sv \
  rtl/bucket/ldw_bucket_ecc.sv \
  rtl/bucket/ldw_bucket_walk_request.sv \
  rtl/bucket/ldw_bucket_client_request.sv \
  rtl/bucket/ldw_bucket_respond.sv \
  rtl/bucket/ldw_bucket.sv \
  rtl/bucket/ldw_bucket_checker.sv

TBS += tb_bucket
tb_bucket_TOP := tb_bucket
tb_bucket_FILES := $(BUCKET_RTL_FILES) \
  dv/unit/bucket/tb_bucket_pkg.sv \
  dv/unit/bucket/tb_bucket.sv
# Lint style is held on the RTL by make lint, not on testbench classes
tb_bucket_FLAGS := -Wno-lint -Wno-style

BUCKET_TESTS := smoke random reuse exhaust walk_rate arbitration ecc reset

TESTS += $(BUCKET_TESTS:%=bucket_%) bucket_random_seed2 bucket_random_seed3
$(foreach t,$(BUCKET_TESTS),$(eval bucket_$(t)_TB := tb_bucket))
$(foreach t,$(BUCKET_TESTS),$(eval bucket_$(t)_ARGS := +seed=1 +test=$(t)))
bucket_random_seed2_TB := tb_bucket
bucket_random_seed2_ARGS := +seed=2 +test=random
bucket_random_seed3_TB := tb_bucket
bucket_random_seed3_ARGS := +seed=3 +test=random

TBS += tb_bucket_full
tb_bucket_full_TOP := tb_bucket
tb_bucket_full_FILES := $(tb_bucket_FILES)
tb_bucket_full_FLAGS := $(tb_bucket_FLAGS) -GBUCKET_COUNT=16384

BUCKET_FULL_TESTS := smoke random exhaust reset
TESTS += $(BUCKET_FULL_TESTS:%=bucket_full_%)
$(foreach t,$(BUCKET_FULL_TESTS),$(eval bucket_full_$(t)_TB := tb_bucket_full))
$(foreach t,$(BUCKET_FULL_TESTS),$(eval bucket_full_$(t)_ARGS := +seed=1 +test=$(t)))
