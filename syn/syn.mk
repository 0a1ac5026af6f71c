# Synthesis, layout and gate-level simulation on ASAP7, outside CI

FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD ?= $(abspath $(or $(BUILD),build))/syn
SYN_CORES ?= 4
SYN_DIR := $(abspath syn)

# Routing takes about an hour per 30,000 cells and 18 GB per 60,000, so a
# larger netlist is stopped before floorplan
SYN_CELL_LIMIT ?= 40000

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk NUM_CORES=$(SYN_CORES)
SYN_FULL := $(SYN_BUILD)/full
SYN_PNR := $(SYN_BUILD)/pnr
SYN_REPORTS := reports/asap7/ldw_top/base
SYN_RESULTS := results/asap7/ldw_top/base

GLS_NETLIST ?= $(SYN_PNR)/$(SYN_RESULTS)/1_2_yosys.v
GLS_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
  $(shell sed -e 's,//.*,,' -e 's,\#.*,,' rtl/common/fakeram/fakeram_models.f)

.PHONY: synth pnr gls

# A summary without PASS means a step did not run to the end
synth:
	@rm -f $(SYN_FULL)/$(SYN_REPORTS)/synth_summary.txt
	$(ORFS) WORK_HOME=$(SYN_FULL) LDW_SIZES= synth
	$(ORFS) WORK_HOME=$(SYN_FULL) LDW_SIZES= run \
	  RUN_SCRIPT=$(SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing
	@cat $(SYN_FULL)/$(SYN_REPORTS)/synth_summary.txt
	@grep -qx PASS $(SYN_FULL)/$(SYN_REPORTS)/synth_summary.txt

pnr:
	@rm -f $(SYN_PNR)/$(SYN_REPORTS)/pnr_summary.txt
	$(ORFS) WORK_HOME=$(SYN_PNR) synth
	@cells=$$(grep ' cells$$' $(SYN_PNR)/$(SYN_REPORTS)/synth_stat.txt | tail -n 1 | awk '{print $$1}'); \
	echo "pnr: $$cells cells after synthesis, limit $(SYN_CELL_LIMIT)"; \
	[ -n "$$cells" ] && [ $$cells -le $(SYN_CELL_LIMIT) ]
	$(ORFS) WORK_HOME=$(SYN_PNR) finish
	$(ORFS) WORK_HOME=$(SYN_PNR) run \
	  RUN_SCRIPT=$(SYN_DIR)/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check
	@cat $(SYN_PNR)/$(SYN_REPORTS)/pnr_summary.txt
	@grep -qx PASS $(SYN_PNR)/$(SYN_REPORTS)/pnr_summary.txt

gls:
	$(ORFS) WORK_HOME=$(SYN_PNR) synth
	@mkdir -p $(SYN_BUILD)/gls
	iverilog -g2012 -o $(SYN_BUILD)/gls/ldw_gls -s ldw_gls_tb \
	  $(SYN_DIR)/ldw_gls_tb.sv $(GLS_NETLIST) $(GLS_MODELS)
	cd $(SYN_BUILD)/gls && timeout 3600 vvp -n ldw_gls | tee gls.log
	@grep -qx 'PASS gls' $(SYN_BUILD)/gls/gls.log
