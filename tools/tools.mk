GATESYN ?= gatesyn
POPPY   ?= poppy

# Threads of synthesis, timing, equivalence and netlist runs: every core of the machine,
# since these steps run one at a time outside CI.
FLOW_THREADS ?= $(shell nproc)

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
	rm -f $(BUILD)/elab/record.json $(BUILD)/elab/latch.txt
	$(GATESYN) --run-record $(BUILD)/elab/record.json lint --top $(TOP) $(ELAB_RULES) $(ELAB_MACROS) \
	  --lists $(BUILD)/elab/ -f $(RTL_F) 2>&1 | tee $(BUILD)/elab/lint.log
	@grep -q '"exit_code": *0' $(BUILD)/elab/record.json || { echo "error: elab record does not say pass" >&2; exit 1; }
	@test -f $(BUILD)/elab/latch.txt || { echo "error: no latch list was written" >&2; exit 1; }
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
# The same run writes the flat netlist for layout, the hierarchical netlist and the stages
# that make eqcheck reads.
# laypnr's record ends in fail (exit 1) on negative slack, which the summary reports, so
# only an exit of 2 or more (no verdict) stops the target.
LAYPNR        ?= laypnr
SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_PARAMS  ?=
SYNTH_SDC     := syn/lw_top.sdc
SYNTH_THREADS ?= $(FLOW_THREADS)
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
asap7_libs = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_$(1)_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/$(SRAM_MACRO).lib
SYNTH_LIBS_WC := $(call asap7_libs,SS)
SYNTH_LIBS_BC := $(call asap7_libs,FF)

# The modules of the top's instances, which synthesis keeps and eqcheck proves one by one,
# and the sub-modules of the units in EQ_SPLIT, which eqcheck proves one level down.
EQ_SPLIT      ?= u_lsq
SYNTH_UNITS    = $(shell python3 tools/eq_units.py units --list $(RTL_F) --top $(TOP) --split $(EQ_SPLIT) --modules)

.PHONY: synth

synth:
	@mkdir -p $(SYNTH_DIR)
	rm -rf $(SYNTH_DIR)/*.rpt $(SYNTH_DIR)/*.json $(SYNTH_DIR)/lw_top*.v $(SYNTH_DIR)/summary.txt $(SYNTH_DIR)/stages
	@test -n "$(SYNTH_UNITS)" || { echo "error: no unit instances found in the top" >&2; exit 1; }
	SYNTH_PARAMS="$(SYNTH_PARAMS)" SYNTH_UNITS="$(SYNTH_UNITS)" $(GATESYN) --run-record $(SYNTH_DIR)/record.json tools/synth.tcl $(SYNTH_DIR) $(SYNTH_SDC) $(RTL_F) \
	  $(SYNTH_THREADS) $(SYNTH_LIBS_WC) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@grep -q '"exit_code": *0' $(SYNTH_DIR)/record.json || { echo "error: synthesis record does not say pass" >&2; exit 1; }
	for corner in WC BC; do \
	  TIMING_NETLIST=$(SYNTH_DIR)/lw_top.v TIMING_SDC=$(SYNTH_SDC) TIMING_CORNER=$$corner TIMING_DIR=$(SYNTH_DIR) \
	  TIMING_LIBS="$$( [ $$corner = WC ] && echo '$(SYNTH_LIBS_WC)' || echo '$(SYNTH_LIBS_BC)')" \
	  $(LAYPNR) -threads $(SYNTH_THREADS) --run-record $(SYNTH_DIR)/timing_$$corner.json -exit tools/timing.tcl \
	    2>&1 | tee $(SYNTH_DIR)/timing_$$corner.log || [ $$? -eq 1 ]; \
	done
	python3 tools/synth_report.py $(SYNTH_DIR) | tee $(SYNTH_DIR)/summary.txt

# LAYOUT
# make layout runs outside CI, on the netlist of make synth. The stock ASAP7 flow of
# OpenROAD-flow-scripts runs with laypnr in place of openroad and syn/config.mk as its
# design. The netlist and constraints are laid in as the flow's synthesis results, and
# make gets -o for both, because the flow would otherwise run its own synthesis again.
LAYOUT_DIR      ?= $(BUILD)/layout
LAYOUT_NETLIST  ?= $(SYNTH_DIR)/lw_top.v
LAYOUT_CONFIG   ?= syn/config.mk
LAYOUT_TARGET   ?= finish
LAYOUT_RESULTS   = $(abspath $(LAYOUT_DIR))/results/asap7/lw_top/base
LAYOUT_FLOW      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
  WORK_HOME=$(abspath $(LAYOUT_DIR)) LAYOUT_NETLIST=$(abspath $(LAYOUT_NETLIST)) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR)) \
  -o $(LAYOUT_RESULTS)/1_2_yosys.v -o $(LAYOUT_RESULTS)/1_2_yosys.sdc

.PHONY: layout layout-report

layout:
	@test -s $(LAYOUT_NETLIST) || { echo "error: no netlist at $(LAYOUT_NETLIST), run make synth first" >&2; exit 1; }
	@mkdir -p $(LAYOUT_RESULTS)
	cp $(LAYOUT_NETLIST) $(LAYOUT_RESULTS)/1_2_yosys.v
	cp syn/lw_top.sdc $(LAYOUT_RESULTS)/1_2_yosys.sdc
	$(LAYOUT_FLOW) $(LAYOUT_TARGET) 2>&1 | tee $(LAYOUT_DIR)/flow.log
	$(MAKE) --no-print-directory layout-report

layout-report:
	python3 tools/layout_report.py $(LAYOUT_DIR) | tee $(LAYOUT_DIR)/summary.txt

# PORT REFERENCE TRIAL
# make port-ref runs outside CI. It takes the small design of dv/tests/cases/port_ref
# through tools/synth.tcl and the stock flow as make synth and make layout do, to show
# that every stage keeps the port delays' -reference_pin. gatesyn warns SDC-002 on each
# -reference_pin, which it reads as the clock at that pin, and any other SDC warning
# stops the target. Every constraint file that the flow writes must carry as many
# -reference_pin options as the first, and the layout report must pass.
PORT_REF_CASE    := dv/tests/cases/port_ref
PORT_REF_DIR     ?= $(BUILD)/port_ref
PORT_REF_NETLIST  = $(abspath $(PORT_REF_DIR))/synth/port_ref.v
PORT_REF_RESULTS  = $(abspath $(PORT_REF_DIR))/layout/results/asap7/port_ref/base
PORT_REF_UNITS   := lw_rst_sync port_ref_sum

.PHONY: port-ref

port-ref:
	rm -rf $(PORT_REF_DIR)
	@mkdir -p $(PORT_REF_DIR)/synth $(PORT_REF_RESULTS)
	SYNTH_TOP=port_ref SYNTH_UNITS="$(PORT_REF_UNITS)" $(GATESYN) --run-record $(PORT_REF_DIR)/synth/record.json \
	  tools/synth.tcl $(PORT_REF_DIR)/synth $(PORT_REF_CASE)/port_ref.sdc $(PORT_REF_CASE)/files.f 1 $(SYNTH_LIBS_WC) \
	  2>&1 | tee $(PORT_REF_DIR)/synth/synth.log
	@grep -q '"exit_code": *0' $(PORT_REF_DIR)/synth/record.json || { echo "error: synthesis record does not say pass" >&2; exit 1; }
	@if grep -F '[SDC-' $(PORT_REF_DIR)/synth/synth.log | grep -vF -- '-reference_pin is read as the clock at that pin'; then \
	  echo "error: synthesis did not take every SDC line as written" >&2; exit 1; fi
	cp $(PORT_REF_NETLIST) $(PORT_REF_RESULTS)/1_2_yosys.v
	cp $(PORT_REF_CASE)/port_ref.sdc $(PORT_REF_RESULTS)/1_2_yosys.sdc
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PORT_REF_CASE)/config.mk) \
	  WORK_HOME=$(abspath $(PORT_REF_DIR))/layout PORT_REF_NETLIST=$(PORT_REF_NETLIST) \
	  OPENROAD_EXE=$(shell command -v $(LAYPNR)) -o $(PORT_REF_RESULTS)/1_2_yosys.v -o $(PORT_REF_RESULTS)/1_2_yosys.sdc \
	  finish 2>&1 | tee $(PORT_REF_DIR)/flow.log
	@first=$$(grep -c -- '-reference_pin' $(PORT_REF_RESULTS)/1_synth.sdc) || true; \
	for file in $(PORT_REF_RESULTS)/*.sdc; do \
	  [ $$(basename $$file) = 1_2_yosys.sdc ] && continue; \
	  count=$$(grep -c -- '-reference_pin' $$file) || true; \
	  echo "$$(basename $$file): $$count of -reference_pin"; \
	  [ "$$count" -gt 0 ] && [ "$$count" = "$$first" ] || { echo "error: $$file does not keep every -reference_pin" >&2; exit 1; }; \
	done
	python3 tools/layout_report.py --design port_ref --macros 0 $(PORT_REF_DIR)/layout | tee $(PORT_REF_DIR)/summary.txt

# GATE-LEVEL SIMULATION
# make gls runs outside CI. poppy runs top-level tests on the laid-out netlist from unknown
# initial values, with the kit's cell models and without specify blocks. The file list is
# written at run time, so the netlist and the models stay where they lie. dv/gls binds the
# unknown-value checks into the netlist. GLS_NETLIST=$(SYNTH_DIR)/lw_top.v runs the
# synthesized netlist instead.
GLS_DIR     ?= $(BUILD)/gls
GLS_NETLIST ?= $(LAYOUT_RESULTS)/6_final.v
GLS_THREADS ?= $(FLOW_THREADS)
GLS_TESTS   ?= hit_latency two_loads_per_cycle miss_refill store_throughput_4lines probe_cross_acquire \
  amo_all flush_inflight reset_mid_traffic pf_merge_install
GLS_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

GLS_RUNS     = $(addprefix gls-,$(GLS_TESTS))

.PHONY: gls gls-files $(GLS_RUNS)

# Each test writes its verdict and never stops the others. make -j2 gls runs two at once.
gls: $(GLS_RUNS)
	@failed=""; for test in $(GLS_TESTS); do \
	  verdict=$$(cat $(GLS_DIR)/$$test.verdict 2>/dev/null || echo missing); \
	  echo "gls $$test $$verdict"; \
	  [ "$$verdict" = pass ] || failed="$$failed $$test"; \
	done; \
	if [ -n "$$failed" ]; then echo "gls failed:$$failed" >&2; exit 1; fi

gls-files:
	@test -s $(GLS_NETLIST) || { echo "error: no netlist at $(GLS_NETLIST)" >&2; exit 1; }
	@mkdir -p $(GLS_DIR)
	{ grep -v '^ *//' dv/gls/files.f; echo $(abspath $(GLS_NETLIST)); printf '%s\n' $(GLS_CELLS); } > $(GLS_DIR)/files.f

$(GLS_RUNS): gls-%: gls-files
	@rm -f $(GLS_DIR)/$*.verdict
	@args=$$(awk -v name=$* '$$1 == name { $$1 = ""; print }' dv/tests/list.txt); \
	if [ -z "$$args" ]; then echo "error: $* is not in dv/tests/list.txt" >&2; exit 1; fi; \
	if $(POPPY) sim -f $(GLS_DIR)/files.f --top tb_top -nospecify --seed $(SEED) --threads $(GLS_THREADS) \
	     --cache $(GLS_DIR)/obj_$* $$args > $(GLS_DIR)/$*.log 2>&1 \
	   && grep -qx "PASS $*" $(GLS_DIR)/$*.log \
	   && grep -q '^GLS: [1-9][0-9]* checks of flops' $(GLS_DIR)/$*.log \
	   && ! grep -q 'GLS: .*\(unknown\|holds\|never\|no flop\)' $(GLS_DIR)/$*.log; then \
	  echo pass > $(GLS_DIR)/$*.verdict; \
	else \
	  echo fail > $(GLS_DIR)/$*.verdict; \
	fi; \
	echo "gls $* $$(cat $(GLS_DIR)/$*.verdict)"

# EQUIVALENCE
# make eqcheck runs outside CI and proves the routed netlist equal to the RTL in two steps.
# First each unit instance of the hierarchical netlist of make synth is proved alone
# against the RTL of its module, with the instance's parameters, in a job named after the
# instance. The top job proves the top's logic and the reset synchronizer against the RTL,
# with every unit a black box at its pins. Then the routed netlist is proved against the
# whole hierarchical netlist, register by register. That netlist is the one whose flat copy
# was laid out, which the target checks first.
# The top job's reference names each box by its parameters, and the unit jobs take the
# parameters from there. A unit job's stages come from a synthesis of the unit alone with
# those parameters, because the checker refuses stages of the whole design as too large.
# They only guide the search. A job holds rst_n low for EQ_RESET_CYCLES clocks, as
# synthesis assumes, and lets an x of the reference take any value (golden_x: dont_care,
# see ref.findings). The macro comes from its Liberty file alone, because a box of the
# same name beside it is refused.
# eqcheck refuses inputs in its own folder, so they lie in in/ below each job's folder.
# Every job runs even when an earlier one fails, and only exit 0 with a report is a pass.
EQCHECK         ?= eqcheck
EQ_DIR          ?= $(BUILD)/eqcheck
EQ_NETLIST      ?= $(LAYOUT_RESULTS)/6_final.v
EQ_LAID_OUT     ?= $(LAYOUT_RESULTS)/1_2_yosys.v
EQ_HIER          = $(SYNTH_DIR)/lw_top.hier.v
EQ_STAGES        = $(SYNTH_DIR)/stages
EQ_THREADS      ?= $(FLOW_THREADS)
EQ_WALL         ?= 3600
EQ_RESET_CYCLES ?= 4
EQ_LIBS          = $(SYNTH_LIBS_WC)
EQ_ALWAYS_IN    := lw_rst_sync
EQ_BOX_PINS     := clk rst_n
EQ_PERIOD       := $(shell sed -n 's/^create_clock -name clk -period \([0-9.]*\) .*/\1/p' $(SYNTH_SDC))
EQ_UNITS_ARGS    = --list $(RTL_F) --top $(TOP) --always-in $(EQ_ALWAYS_IN) --split $(EQ_SPLIT)
EQ_JOBS          = $(shell python3 tools/eq_units.py units $(EQ_UNITS_ARGS) --jobs) routed
EQ_JOB_KEYS      = --liberty $(EQ_LIBS) --mode replace --key golden_x=dont_care --key coarse_cells=true \
  --key control_rule=off --threads $(EQ_THREADS) --wall $(EQ_WALL)
EQ_FINDINGS_OK   = '^(box|file|memory|module|wire|x) '
# Synthesis reads arrays as registers (read_rtl -arrays registers). The reference of a
# job in EQ_FLAT_JOBS names the bits of an array as the netlist does, which the MSHR file
# needs for its claim's two-entry count arrays to find partners. The other references keep
# the word names, because under flat names the load queue's entry arrays become single
# vectors written at a run-time index, and its job gave no verdict in 37 minutes.
EQ_FLAT_JOBS    ?= u_mshr

.PHONY: eqcheck eqcheck-inputs

eqcheck: eqcheck-inputs
	@for job in $(EQ_JOBS); do $(MAKE) --no-print-directory eqcheck-job-$$job || exit 1; done
	python3 tools/eq_units.py table $(EQ_UNITS_ARGS) --folder $(EQ_DIR) | tee $(EQ_DIR)/results.txt

eqcheck-inputs:
	@test -n "$(filter-out top routed,$(EQ_JOBS))" || { echo "error: no unit jobs" >&2; exit 1; }
	@test -n "$(EQ_PERIOD)" || { echo "error: no clock period for clk in $(SYNTH_SDC)" >&2; exit 1; }
	@test -s $(EQ_NETLIST) || { echo "error: no routed netlist at $(EQ_NETLIST)" >&2; exit 1; }
	@test -s $(EQ_HIER) || { echo "error: no hierarchical netlist at $(EQ_HIER), run make synth" >&2; exit 1; }
	@test -d $(EQ_STAGES) || { echo "error: no stages at $(EQ_STAGES), run make synth" >&2; exit 1; }
	@cmp -s $(SYNTH_DIR)/lw_top.v $(EQ_LAID_OUT) || { echo "error: $(EQ_LAID_OUT) is not the netlist of $(SYNTH_DIR)" >&2; exit 1; }
	python3 tools/eq_units.py census $(EQ_UNITS_ARGS) --hier $(EQ_HIER) --flat $(SYNTH_DIR)/lw_top.v
	rm -rf $(addprefix $(EQ_DIR)/,$(EQ_JOBS)) $(EQ_DIR)/results.txt
	@# top job
	folder=$(EQ_DIR)/top; mkdir -p $$folder/in $$folder/ref; \
	boxed=$$(python3 tools/eq_units.py units $(EQ_UNITS_ARGS) --boxed); \
	$(GATESYN) ref --top $(TOP) --blackbox $(SRAM_MACRO) $$(printf -- '--blackbox %s ' $$boxed) --boxes-by-parameters \
	  $(addprefix -G,$(SYNTH_PARAMS)) -o $$folder/ref/ref.v --findings $$folder/ref.findings \
	  -f $(RTL_F) $(SRAM_MACRO_V) > $$folder/ref.log 2>&1 || { echo "error: gatesyn ref failed for top" >&2; exit 1; }; \
	if grep -vE $(EQ_FINDINGS_OK) $$folder/ref.findings; then echo "error: findings of a kind the job does not handle in top" >&2; exit 1; fi; \
	cp $$folder/ref/ref.v $$folder/in/ref.v; \
	python3 tools/eq_units.py inputs $(EQ_UNITS_ARGS) --netlist $(EQ_HIER) \
	  --ref $$folder/in/ref.v --boxes $$folder/ref/ref.v.boxes --liberty-cells $(SRAM_MACRO) \
	  --box-pins $(EQ_BOX_PINS) --output $$folder/in/net.v --boxes-output $$folder/in/units.boxes \
	  > $$folder/inputs.json; \
	cp -al $(EQ_STAGES) $$folder/in/stages; \
	python3 tools/eq_units.py job --output $$folder/job.yaml --top $(TOP) \
	  --design in/ref.v,in/units.boxes --design in/net.v,in/units.boxes $(EQ_JOB_KEYS) --clock clk \
	  --reset rst_n=0 --reset-cycles $(EQ_RESET_CYCLES) --hints in/stages
	@# jobs of the split units' own logic, with their sub-modules boxed
	for job in $(EQ_SPLIT); do \
	  folder=$(EQ_DIR)/$$job; mkdir -p $$folder/in $$folder/ref; \
	  unit=$$(python3 tools/eq_units.py unit $(EQ_UNITS_ARGS) --job $$job --netlist $(EQ_HIER) \
	    --ref $(EQ_DIR)/top/ref/ref.v --boxes $(EQ_DIR)/top/ref/ref.v.boxes --clock-pins $(EQ_BOX_PINS) \
	    --output /dev/null) || { echo "error: no inputs for $$job" >&2; exit 1; }; \
	  set -- $$unit; module=$$1; clocked=$$2; shift 2; params="$$*"; \
	  boxed=$$(python3 tools/eq_units.py units --list $(RTL_F) --top $$module --modules) || exit 1; \
	  echo "$$job: $$module, clocked $$clocked, parameters $$params, boxed $$boxed"; \
	  $(GATESYN) ref --top $$module --blackbox $(SRAM_MACRO) $$(printf -- '--blackbox %s ' $$boxed) --boxes-by-parameters \
	    $$params -o $$folder/ref/ref.v --findings $$folder/ref.findings -f $(RTL_F) $(SRAM_MACRO_V) > $$folder/ref.log 2>&1 \
	    || { echo "error: gatesyn ref failed for $$job" >&2; exit 1; }; \
	  if grep -vE $(EQ_FINDINGS_OK) $$folder/ref.findings; then \
	    echo "error: findings of a kind the job does not handle in $$job" >&2; exit 1; fi; \
	  cp $$folder/ref/ref.v $$folder/in/ref.v; \
	  python3 tools/eq_units.py inputs $(EQ_UNITS_ARGS) --unit $$job --netlist $(EQ_HIER) \
	    --ref $$folder/in/ref.v --boxes $$folder/ref/ref.v.boxes --liberty-cells $(SRAM_MACRO) \
	    --box-pins $(EQ_BOX_PINS) --output $$folder/in/net.v --boxes-output $$folder/in/units.boxes \
	    > $$folder/inputs.json || exit 1; \
	  if [ $$clocked = 1 ]; then timing="--clock clk --reset rst_n=0 --reset-cycles $(EQ_RESET_CYCLES)"; else timing=""; fi; \
	  python3 tools/eq_units.py job --output $$folder/job.yaml --top $$module \
	    --design in/ref.v,in/units.boxes --design in/net.v,in/units.boxes $(EQ_JOB_KEYS) $$timing; \
	done
	@# unit jobs, and the sub-module jobs of the split units (unit.instance)
	for job in $(filter-out top routed $(EQ_SPLIT),$(EQ_JOBS)); do \
	  folder=$(EQ_DIR)/$$job; mkdir -p $$folder/in $$folder/ref; \
	  holder=top; case $$job in *.*) holder=$${job%%.*};; esac; \
	  unit=$$(python3 tools/eq_units.py unit $(EQ_UNITS_ARGS) --job $$job --netlist $(EQ_HIER) \
	    --ref $(EQ_DIR)/$$holder/ref/ref.v --boxes $(EQ_DIR)/$$holder/ref/ref.v.boxes --clock-pins $(EQ_BOX_PINS) \
	    --output $$folder/in/net.v) || { echo "error: no inputs for $$job" >&2; exit 1; }; \
	  set -- $$unit; module=$$1; clocked=$$2; shift 2; params="$$*"; \
	  echo "$$job: $$module, clocked $$clocked, parameters $$params"; \
	  names=$$(case " $(EQ_FLAT_JOBS) " in *" $$job "*) echo --names flat;; esac); \
	  $(GATESYN) ref $$names --top $$module --blackbox $(SRAM_MACRO) $$params -o $$folder/ref/ref.v \
	    --findings $$folder/ref.findings -f $(RTL_F) $(SRAM_MACRO_V) > $$folder/ref.log 2>&1 \
	    || { echo "error: gatesyn ref failed for $$job" >&2; exit 1; }; \
	  if grep -vE $(EQ_FINDINGS_OK) $$folder/ref.findings; then \
	    echo "error: findings of a kind the job does not handle in $$job" >&2; exit 1; fi; \
	  python3 tools/eq_units.py unit-boxes --boxes $$folder/ref/ref.v.boxes --liberty-cells $(SRAM_MACRO) || exit 1; \
	  cp $$folder/ref/ref.v $$folder/in/ref.v; \
	  period=$$([ $$clocked = 1 ] && echo $(EQ_PERIOD) || echo 0); \
	  EQ_STAGE_PARAMS="$$(echo $$params | sed 's/-G//g')" $(GATESYN) tools/eq_stages.tcl $$folder/in/stages $$module \
	    $$period $(RTL_F) $(EQ_THREADS) $(EQ_LIBS) > $$folder/stages.log 2>&1 \
	    || { echo "error: synthesis of the stages failed for $$job" >&2; exit 1; }; \
	  test -s $$folder/in/stages/ladder.txt || { echo "error: no stages for $$job" >&2; exit 1; }; \
	  if [ $$clocked = 1 ]; then timing="--clock clk --reset rst_n=0 --reset-cycles $(EQ_RESET_CYCLES)"; else timing=""; fi; \
	  python3 tools/eq_units.py job --output $$folder/job.yaml --top $$module \
	    --design in/ref.v --design in/net.v $(EQ_JOB_KEYS) $$timing --hints in/stages; \
	done
	@# routed job
	@mkdir -p $(EQ_DIR)/routed/in
	cp $(EQ_HIER) $(EQ_DIR)/routed/in/synth.v
	cp $(EQ_NETLIST) $(EQ_DIR)/routed/in/routed.v
	python3 tools/eq_units.py job --output $(EQ_DIR)/routed/job.yaml --top $(TOP) \
	  --design in/synth.v --design in/routed.v --liberty $(EQ_LIBS) --mode strict --clock clk \
	  --threads $(EQ_THREADS) --wall $(EQ_WALL)

# One job: make eqcheck-job-<job> after make eqcheck-inputs. The job writes its exit code
# and seconds and never stops the others. A run past its own budget by 600 s is ended.
eqcheck-job-%:
	@test -s $(EQ_DIR)/$*/job.yaml || { echo "error: no job file for $*, run make eqcheck-inputs" >&2; exit 1; }
	@rm -rf $(EQ_DIR)/$*/result.tsv $(EQ_DIR)/$*/report.json $(EQ_DIR)/$*/eqcheck.log $(EQ_DIR)/$*/eqcheck.work.*
	@start=$$(date +%s); status=0; \
	(cd $(EQ_DIR)/$* && timeout $$(( $(EQ_WALL) + 600 )) $(EQCHECK) --config job.yaml > run.log 2>&1) || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); printf '%s\t%s\n' $$status $$seconds > $(EQ_DIR)/$*/result.tsv; \
	echo "eqcheck $* exit $$status after $$seconds s"; tail -n 2 $(EQ_DIR)/$*/run.log
