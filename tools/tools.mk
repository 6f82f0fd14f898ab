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

# SIMULATOR OPTION
# The simulator compiles and runs in one call, so the build step only checks the sources.
ifeq ($(SIM),poppy)
SIM_BUILD = $(POPPY) sim --lint-only -f {files} --top {top}
SIM_RUN   = $(POPPY) sim -f {files} --top {top} --seed $(SEED) -initreg random:$(SEED) --cache {obj} {args}
endif

# One top-level test on the simulator: make sim TEST=<name>
sim:
	@test -n "$(TEST)" || { echo "error: set TEST=<name> from dv/tests/list.txt" >&2; exit 1; }
	$(MAKE) test SIM=poppy TESTS=$(TEST)
