# Ludlow-STP lint, simulation and elaboration
#
# Testbenches and tests are declared in dv/unit/<unit>/tests.mk and
# dv/top/tests.mk, which this file includes, so adding a test never means
# editing it. A tests.mk looks like this:
#
#   TBS += tb_fifo
#   tb_fifo_TOP   := tb_fifo
#   tb_fifo_FILES := $(RTL_FILES) $(SVA_FILES) dv/unit/common/tb_fifo.sv
#   tb_fifo_FLAGS := +incdir+dv/common          (optional, extra Verilator flags)
#
#   TESTS += fifo_random
#   fifo_random_TB   := tb_fifo
#   fifo_random_ARGS := +seed=1 +test=random
#
# The unit tests.mk files declare the same through add_tb, add_test and
# add_tests of dv/unit/common/unit.mk.
#
# A test passes when its binary exits cleanly and prints exactly one line
# "PASS <test>". The value of +seed= (default 1) also seeds Verilator.
# Every testbench is built with coverage counters, so one run of a test gives
# both its result and its coverage data (dv/coverage/coverage.mk).

SHELL := /bin/bash

BUILD ?= build
RESULTS := $(BUILD)/results
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
VERILATOR_JOBS ?= $(if $(filter 1 2 3,$(NPROC)),$(NPROC),4)
TEST_TIMEOUT ?= 1200
EXTRA_FLAGS ?=

# Compiler cache for the generated C++, shared with the mutant copies of the
# tree, which then compile only the files a mutant changes
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# Constrained randomize() in the top-level testbench goes to an SMT solver.
# Yices answers the message constraints about five times faster than the
# default z3.
export VERILATOR_SOLVER ?= yices-smt2 --incremental

# File lists hold one path per line, with // or # comments
read_list = $(shell sed -e 's,//.*,,' -e 's,\#.*,,' $(1) 2>/dev/null)

RTL_FILES := $(call read_list,rtl/ldw.f)
SVA_FILES := $(call read_list,rtl/ldw_sva.f)
FAKERAM_FILES := $(call read_list,rtl/common/fakeram/fakeram_models.f)
WAIVERS := rtl/lint_waivers.vlt
KNOWN_FAILURES_FILE := dv/known_failures.txt
KNOWN_FAILURES := $(shell sed -e 's,\#.*,,' $(KNOWN_FAILURES_FILE) 2>/dev/null | awk 'NF { print $$1 }')
FORMAT_FILES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null | sort)

# Until ldw_top is in the file list every module without a parent is a top,
# which Verilator reports as MULTITOP
TOP := $(if $(filter rtl/top/ldw_top.sv,$(RTL_FILES)),ldw_top)
VERILATOR_TOP := $(if $(TOP),--top-module $(TOP),-Wno-MULTITOP)
SLANG_TOP := $(if $(TOP),--top $(TOP))

VERILATOR_FLAGS := -Wall $(WAIVERS) --x-assign unique --x-initial unique
SIM_FLAGS := --binary --timing --assert -O2 -j $(VERILATOR_JOBS)
SLANG_FLAGS := -Werror --quiet

TBS :=
TESTS :=
include $(sort $(wildcard dv/unit/*/tests.mk dv/top/tests.mk))
include dv/coverage/coverage.mk

.PHONY: all lint lint-verilator lint-slang lint-format testbenches test elab formal mutants clean FORCE
.DEFAULT_GOAL := all

all: lint test elab

# Lint, on the simulation view with checkers and on the synthesis view
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only $(VERILATOR_FLAGS) $(VERILATOR_TOP) $(RTL_FILES) $(SVA_FILES)
	verilator --lint-only $(VERILATOR_FLAGS) $(VERILATOR_TOP) +define+SYNTHESIS \
	  $(RTL_FILES) $(FAKERAM_FILES)

lint-slang:
	slang $(SLANG_FLAGS) $(SLANG_TOP) $(RTL_FILES) $(SVA_FILES)
	slang $(SLANG_FLAGS) $(SLANG_TOP) -DSYNTHESIS $(RTL_FILES) $(FAKERAM_FILES)

lint-format:
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file || status=1; \
	done; \
	exit $$status

# Simulation
define TB_RULES
$(BUILD)/$(1)/$(1): $$($(1)_FILES) $(call cov_includes,$(1)) $(WAIVERS) $(COV_POINTS)
	@mkdir -p $(BUILD)/$(1)
	@echo "BUILD $(1)"
	@verilator $(VERILATOR_FLAGS) $(SIM_FLAGS) $(COV_FLAGS) $$($(1)_FLAGS) $(EXTRA_FLAGS) \
	  $(call cov_defines,$(1)) --top-module $$($(1)_TOP) --Mdir $(BUILD)/$(1) -o $(1) \
	  $$($(1)_FILES) $(call cov_points,$(1)) \
	  > $(BUILD)/$(1)/build.log 2>&1 || { cat $(BUILD)/$(1)/build.log; exit 1; }
endef

# A test always leaves a status file, so the summary sees every outcome.
# Verilator writes the coverage data only when the run ends through $finish.
# make test-<name> always runs the test again, make coverage only when its
# result is missing or older than the testbench.
RERUN := $(if $(filter test-%,$(MAKECMDGOALS)),FORCE)

define TEST_RULES
$(RESULTS)/$(1).status: $(BUILD)/$$($(1)_TB)/$$($(1)_TB) $(RERUN)
	@mkdir -p $(RESULTS) $(COV_DATA)
	@rm -f $(COV_DATA)/$(1).dat
	@seed=$$(or $$(patsubst +seed=%,%,$$(filter +seed=%,$$($(1)_ARGS))),1); \
	timeout $(TEST_TIMEOUT) $(BUILD)/$$($(1)_TB)/$$($(1)_TB) +verilator+rand+reset+2 \
	  +verilator+seed+$$$$seed +verilator+coverage+file+$(COV_DATA)/$(1).dat \
	  +test_name=$(1) $$($(1)_ARGS) > $(RESULTS)/$(1).log 2>&1; \
	code=$$$$?; \
	passes=$$$$(grep -cx 'PASS $(1)' $(RESULTS)/$(1).log); \
	if [ $$$$code -eq 0 ] && [ $$$$passes -eq 1 ]; then status=PASS; \
	elif [ $$$$code -eq 124 ]; then status=TIMEOUT; else status=FAIL; fi; \
	if [ -n "$(filter $(1),$(KNOWN_FAILURES))" ]; then \
	  if [ $$$$status = PASS ]; then status=FIXED; else status=KNOWN-FAIL; fi; \
	fi; \
	echo $$$$status > $$@; \
	echo "$$$$status $(1)"

.PHONY: test-$(1)
test-$(1): $(RESULTS)/$(1).status
	@! grep -qx -e FAIL -e TIMEOUT $$<
endef

$(foreach tb,$(TBS),$(eval $(call TB_RULES,$(tb))))
$(foreach t,$(TESTS),$(eval $(call TEST_RULES,$(t))))

STATUS_FILES := $(TESTS:%=$(RESULTS)/%.status)
TB_BINARIES := $(foreach tb,$(TBS),$(BUILD)/$(tb)/$(tb))

# Every testbench, without running a test. The top-level testbenches come
# first in TBS, so their long builds start first.
testbenches:
	@$(if $(TB_BINARIES),$(MAKE) --no-print-directory -k -j $(JOBS) $(TB_BINARIES))

test:
	@rm -rf $(STATUS_FILES) $(COV_DATA)
	@$(if $(STATUS_FILES),$(MAKE) --no-print-directory -k -j $(JOBS) $(STATUS_FILES) || true)
	@passed=0; failed=0; known=0; \
	for t in $(TESTS); do \
	  status=$$(cat $(RESULTS)/$$t.status 2>/dev/null || echo NOT-RUN); \
	  case "$$status: $(KNOWN_FAILURES) " in NOT-RUN:*" $$t "*) status=KNOWN-FAIL ;; esac; \
	  case $$status in \
	    PASS) passed=$$((passed + 1)) ;; \
	    FIXED) passed=$$((passed + 1)); \
	      echo "FIXED $$t passes, remove it from $(KNOWN_FAILURES_FILE)" ;; \
	    KNOWN-FAIL) known=$$((known + 1)); echo "KNOWN-FAIL $$t" ;; \
	    *) failed=$$((failed + 1)); echo "$$status $$t (log $(RESULTS)/$$t.log)" ;; \
	  esac; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures"; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]

# Elaboration of the synthesis view, failing on latches, loops and bad drivers
ELAB_SCRIPT := read_slang $(SLANG_TOP) $(RTL_FILES) $(FAKERAM_FILES); \
  hierarchy -check $(if $(TOP),-top $(TOP)); \
  proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
  check -assert

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)'

# Proofs at small sizes
formal:
	formal/run.sh

# Deliberate one-line faults, each applied to a copy of the tree. The copies
# build their testbench after the unmutated one has filled the compiler cache.
MUTANT_UNITS ?= ingress dispatch oid level bucket walk stp update purge report cfg
MUTANT_TESTS := $(shell awk -F '\t' '$$1 ~ /^M/ && $$8 == "" { print $$7 }' dv/mutants/mutants.tsv)
MUTANT_TBS := $(sort $(foreach t,$(MUTANT_TESTS),$($(t)_TB)))

mutants: $(foreach tb,$(MUTANT_TBS),$(BUILD)/$(tb)/$(tb))
	dv/mutants/run.sh $(MUTANT_UNITS)

# Synthesis, layout and gate-level simulation
include syn/syn.mk

clean:
	rm -rf $(BUILD)

FORCE:
