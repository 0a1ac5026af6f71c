# Bucket store unit tests, mostly at 64 buckets so the checker keeps its
# shadow free map, and a few at full size

include dv/unit/common/unit.mk

BUCKET_RTL_FILES := \
  rtl/common/ldw_pkg.sv \
  rtl/common/ldw_bucket_if.sv \
  rtl/common/ldw_bucket_walk_if.sv \
  rtl/common/ldw_ecc_if.sv \
  $(COMMON_RTL_FILES) \
  rtl/bucket/ldw_bucket_arbiter.sv \
  rtl/bucket/ldw_bucket_freelist.sv \
  rtl/bucket/ldw_bucket_pending.sv \
  rtl/bucket/ldw_bucket_ecc.sv \
  rtl/bucket/ldw_bucket_walk_request.sv \
  rtl/bucket/ldw_bucket_client_request.sv \
  rtl/bucket/ldw_bucket_respond.sv \
  rtl/bucket/ldw_bucket.sv \
  rtl/bucket/ldw_bucket_checker.sv

BUCKET_TB_FILES := $(BUCKET_RTL_FILES) \
  dv/unit/bucket/tb_bucket_pkg.sv \
  dv/unit/bucket/tb_bucket.sv

$(call add_tb,tb_bucket,tb_bucket,$(BUCKET_TB_FILES),$(UNIT_TB_FLAGS))

BUCKET_TESTS := smoke random reuse exhaust walk_rate arbitration ecc reset freelist_cut

$(call add_tests,bucket,tb_bucket,$(BUCKET_TESTS))
$(call add_test,bucket_random_seed2,tb_bucket,+seed=2 +test=random)
$(call add_test,bucket_random_seed3,tb_bucket,+seed=3 +test=random)

$(call add_tb,tb_bucket_full,tb_bucket,$(BUCKET_TB_FILES),$(UNIT_TB_FLAGS) -GBUCKET_COUNT=16384)

$(call add_tests,bucket_full,tb_bucket_full,smoke random exhaust reset)
