GATESYN ?= gatesyn
POPPY   ?= poppy

# The four-state simulator, for planted bugs that only an unknown value shows.
FOUR_STATE_SIM := poppy

REQUIRED_TOOLS += $(GATESYN) $(POPPY)

# ELABORATION CHECK
# The SRAM macro has no body in the shipped list, so it is read from the platform
# as a trusted file and kept as a black box.
SRAM_MACRO    ?= fakeram_256x64
SRAM_MACRO_V  ?= $(FLOW_HOME)/platforms/asap7/verilog/$(SRAM_MACRO).v
ELAB_MACROS   := $(if $(shell grep -rlw $(SRAM_MACRO) rtl --include=*.v),--ours $(SRAM_MACRO_V) --blackbox $(SRAM_MACRO))
# --portable also judges logic that no output reads, which the plain rules drop.
ELAB_RULES    := --rules chip --no-latches --portable

.PHONY: elab sim

elab:
	@mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/record.json
	$(GATESYN) --run-record $(BUILD)/elab/record.json lint --top $(TOP) $(ELAB_RULES) $(ELAB_MACROS) \
	  --lists $(BUILD)/elab/ -f $(RTL_F) 2>&1 | tee $(BUILD)/elab/lint.log
	@grep -q '"exit_code": *0' $(BUILD)/elab/record.json || { echo "error: elab record does not say pass" >&2; exit 1; }
	@if [ -s $(BUILD)/elab/latch.txt ]; then echo "error: latches or gates found" >&2; cat $(BUILD)/elab/latch.txt; exit 1; fi
	@if grep -F '[SV-227]' $(BUILD)/elab/lint.log; then echo "error: a variable becomes a latch" >&2; exit 1; fi
	@if grep -F '[SV-276]' $(BUILD)/elab/lint.log; then echo "error: a read can pass the end of its array" >&2; exit 1; fi

# SIMULATOR OPTION
# The simulator compiles and runs in one call, so the build step only checks the sources.
ifeq ($(SIM),poppy)
SIM_BUILD = $(POPPY) sim --lint-only -f {files} --top {top}
SIM_RUN   = $(POPPY) sim -f {files} --top {top} --seed {seed} -initreg random:{seed} --cache {obj} {args}
endif

# One top-level test on the simulator: make sim TEST=<name>
sim:
	@test -n "$(TEST)" || { echo "error: set TEST=<name> from dv/tests/list.txt" >&2; exit 1; }
	$(MAKE) test SIM=poppy TESTS=$(TEST)

# SYNTHESIS AND TIMING
# make synth runs outside CI. gatesyn builds the full-size design at the slow corner,
# laypnr times the netlist at both corners, and tools/synth_report.py prints the summary.
# laypnr's record ends in fail (exit 1) on negative slack, which the summary reports, so
# only an exit of 2 or more (no verdict) stops the target.
LAYPNR        ?= laypnr
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_PARAMS  ?=
SYNTH_SDC     := syn/lw_top.sdc
SYNTH_THREADS ?= 4
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
asap7_libs = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/$(SRAM_MACRO).lib
SYNTH_LIBS_WC := $(call asap7_libs,SS)
SYNTH_LIBS_BC := $(call asap7_libs,FF)

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	rm -f $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/*.json $(SYNTH_DIR)/lw_top.v $(SYNTH_DIR)/summary.txt
	SYNTH_PARAMS="$(SYNTH_PARAMS)" $(GATESYN) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl $(SYNTH_DIR) $(SYNTH_SDC) $(RTL_F) \
	  $(SYNTH_THREADS) $(SYNTH_LIBS_WC) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -q '"exit_code": *0' $(SYNTH_DIR)/record.json || { echo "error: synthesis record does not say pass" >&2; exit 1; }
	for corner in WC BC; do \
	  TIMING_NETLIST=$(SYNTH_DIR)/lw_top.v TIMING_SDC=$(SYNTH_SDC) TIMING_CORNER=$$corner TIMING_DIR=$(SYNTH_DIR) \
	  TIMING_LIBS="$$( [ $$corner = WC ] && echo '$(SYNTH_LIBS_WC)' || echo '$(SYNTH_LIBS_BC)')" \
	  $(LAYPNR) -threads $(SYNTH_THREADS) --run-record $(SYNTH_DIR)/timing_$$corner.json -exit tools/timing.tcl \
	    2>&1 | tee $(SYNTH_DIR)/timing_$$corner.log || [ $$? -eq 1 ]; \
	done
	python3 tools/synth_report.py $(SYNTH_DIR) | tee $(SYNTH_DIR)/summary.txt
