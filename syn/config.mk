# OpenROAD flow configuration for ldw_top on ASAP7
export DESIGN_NAME = ldw_top
export DESIGN_NICKNAME = ldw_top
export PLATFORM = asap7

LDW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(LDW_ROOT)/,$(shell sed -e 's,//.*,,' -e 's,\#.*,,' $(LDW_ROOT)/rtl/ldw.f))
export SDC_FILE = $(LDW_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The speed script spends over five minutes in ABC on each update context, so
# we map for area and leave timing to the resizer
export ABC_AREA = 1

# Reduced sizes for layout, which make synth clears to get the package sizes
LDW_SIZES ?= INSTR_COUNT 16 PART_COUNT 64 BUCKET_COUNT 256 LEVEL_COUNT 128 LEVEL_SETS 16 OID_ROWS 64
export VERILOG_TOP_PARAMS = $(LDW_SIZES)

# Every shape that ldw_ram_1p can pick
FAKERAM_SHAPES := fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22
export ADDITIONAL_LEFS = $(foreach shape,$(FAKERAM_SHAPES),$(PLATFORM_DIR)/lef/$(shape).lef)
export ADDITIONAL_LIBS = $(foreach shape,$(FAKERAM_SHAPES),$(PLATFORM_DIR)/lib/NLDM/$(shape).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner drives the flow, fast corner is checked for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# An empty adder map keeps the Kogge-Stone carry logic that Yosys builds,
# rather than chains of full-adder cells
export ADDER_MAP_FILE :=
