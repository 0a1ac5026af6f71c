# Declarations shared by the unit tests.mk files, which include this one

# SECDED, RAM wrappers and FIFOs, in compile order
COMMON_RTL_FILES := \
  rtl/common/ldw_secded_pkg.sv \
  rtl/common/ldw_secded_enc.sv \
  rtl/common/ldw_secded_dec.sv \
  rtl/common/ldw_ram_1p.sv \
  rtl/common/ldw_ram_secded.sv \
  rtl/common/ldw_fifo_flop.sv \
  rtl/common/ldw_fifo_banked.sv \
  rtl/common/ldw_fifo.sv \
  rtl/common/ldw_fifo_checker.sv \
  rtl/common/ldw_fifo_banked_checker.sv

# Lint style is held on the RTL by make lint, not on the testbenches
UNIT_TB_FLAGS := -Wno-lint -Wno-style

# The oid and cfg tests run for seconds while their testbenches take minutes
# to compile, so those build their C++ without optimization
UNIT_TB_QUICK_BUILD := -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

define TB_DECLARATION
TBS += $(1)
$(1)_TOP := $(2)
$(1)_FILES := $(3)
$(1)_FLAGS := $(4)
endef

define TEST_DECLARATION
TESTS += $(1)
$(1)_TB := $(2)
$(1)_ARGS := $(3)
endef

# $(call add_tb,testbench,top module,files,Verilator flags)
add_tb = $(eval $(call TB_DECLARATION,$(1),$(2),$(3),$(4)))

# $(call add_test,test,testbench,plusargs)
add_test = $(eval $(call TEST_DECLARATION,$(1),$(2),$(3)))

# $(call add_tests,prefix,testbench,names) declares <prefix>_<name> for every
# name, run with +seed=1 +test=<name>
add_tests = $(foreach name,$(3),$(call add_test,$(1)_$(name),$(2),+seed=1 +test=$(name)))
