# Coverage flags of every testbench build, and the report over the data that
# make test leaves: line, branch and cover-point coverage of rtl/
COV_DIR := $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
# Coverage counters split blocks that Verilator otherwise orders as one, so
# UNOPTFLAT can appear here and not in the plain build. It costs speed only.
COV_FLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT
COV_POINTS := dv/coverage/ldw_cover_points.sv
COV_STIMULUS := dv/top/ldw_tb_stim_cover.svh
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_SCRIPT := dv/coverage/coverage_report.py
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90

# Testbench classes are included into packages, so a change to an include
# file next to any source of a testbench rebuilds it
cov_includes = $(wildcard $(addsuffix *.svh,$(sort $(dir $($(1)_FILES)))))

# Modules the cover points bind into. A testbench that compiles one gets the
# cover-point file with COVER_<module> defined.
COV_BIND_FILES := \
  rtl/top/ldw_top.sv \
  rtl/ingress/ldw_ingress.sv \
  rtl/dispatch/ldw_dispatch.sv \
  rtl/update/ldw_update.sv \
  rtl/oid/ldw_oid.sv \
  rtl/level/ldw_level.sv \
  rtl/bucket/ldw_bucket.sv \
  rtl/bucket/ldw_bucket_arbiter.sv \
  rtl/walk/ldw_walk_context.sv

cov_defines = $(foreach f,$(filter $(COV_BIND_FILES),$($(1)_FILES)),+define+COVER_$(basename $(notdir $(f))))
cov_points = $(if $(call cov_defines,$(1)),$(COV_POINTS))

.PHONY: coverage

# Runs only the tests without a current result, so after make test it only
# reports. The top-level testbenches come first in TBS, so their long builds
# start first.
coverage:
	@rm -rf $(COV_DIR)/annotated
	@$(if $(STATUS_FILES),$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -s --no-print-directory -k -j $(JOBS) \
	  $(STATUS_FILES) || true)
	@python3 $(COV_SCRIPT) --dir $(COV_DIR) --results $(RESULTS) --exclusions $(COV_EXCLUSIONS) \
	  --points $(COV_POINTS) --stimulus $(COV_STIMULUS) \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) $(TESTS)
