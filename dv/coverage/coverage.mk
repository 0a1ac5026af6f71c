# Line, branch and cover-point coverage of rtl/ over every test of make test.
# Include after the test rules, as it reads TBS and TESTS.

COV_DIR := $(BUILD)/coverage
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

define COV_TB_RULES
$(COV_DIR)/$(1)/$(1): $$($(1)_FILES) $(call cov_includes,$(1)) $(WAIVERS) $(COV_POINTS)
	@mkdir -p $(COV_DIR)/$(1)
	@echo "BUILD $(1) (coverage)"
	@verilator $(VERILATOR_FLAGS) $(SIM_FLAGS) $(COV_FLAGS) $$($(1)_FLAGS) $(EXTRA_FLAGS) \
	  $(call cov_defines,$(1)) --top-module $$($(1)_TOP) --Mdir $(COV_DIR)/$(1) -o $(1) \
	  $$($(1)_FILES) $(call cov_points,$(1)) \
	  > $(COV_DIR)/$(1)/build.log 2>&1 || { cat $(COV_DIR)/$(1)/build.log; exit 1; }
endef

# Same pass rule as make test. Verilator writes the data file only when the
# run ends through $$finish, so a crashed run leaves none.
define COV_TEST_RULES
$(COV_DIR)/results/$(1).status: $(COV_DIR)/$$($(1)_TB)/$$($(1)_TB) FORCE
	@mkdir -p $(COV_DIR)/results $(COV_DIR)/data
	@rm -f $(COV_DIR)/data/$(1).dat
	@seed=$$(or $$(patsubst +seed=%,%,$$(filter +seed=%,$$($(1)_ARGS))),1); \
	timeout $(TEST_TIMEOUT) $(COV_DIR)/$$($(1)_TB)/$$($(1)_TB) +verilator+rand+reset+2 \
	  +verilator+seed+$$$$seed +verilator+coverage+file+$(COV_DIR)/data/$(1).dat \
	  +test_name=$(1) $$($(1)_ARGS) > $(COV_DIR)/results/$(1).log 2>&1; \
	code=$$$$?; \
	passes=$$$$(grep -cx 'PASS $(1)' $(COV_DIR)/results/$(1).log); \
	if [ $$$$code -eq 0 ] && [ $$$$passes -eq 1 ]; then status=PASS; else status=FAIL; fi; \
	if [ -n "$(filter $(1),$(KNOWN_FAILURES))" ]; then \
	  if [ $$$$status = PASS ]; then status=FIXED; else status=KNOWN-FAIL; fi; \
	fi; \
	echo $$$$status > $$@; \
	echo "$$$$status $(1) (coverage)"
endef

$(foreach tb,$(TBS),$(eval $(call COV_TB_RULES,$(tb))))
$(foreach t,$(TESTS),$(eval $(call COV_TEST_RULES,$(t))))

COV_STATUS_FILES := $(TESTS:%=$(COV_DIR)/results/%.status)

# The top-level testbenches come first in TBS, so their long builds start first
coverage:
	@rm -rf $(COV_DIR)/results $(COV_DIR)/data $(COV_DIR)/annotated
	@$(if $(COV_STATUS_FILES),$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j $(JOBS) \
	  $(COV_STATUS_FILES) || true)
	@python3 $(COV_SCRIPT) --dir $(COV_DIR) --exclusions $(COV_EXCLUSIONS) --points $(COV_POINTS) \
	  --stimulus $(COV_STIMULUS) \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) $(TESTS)
