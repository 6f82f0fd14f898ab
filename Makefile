SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

TOP      := lw_top
RTL_F    := rtl/lw.f
BUILD    := build
JOBS     ?= $(shell nproc)
SEED     ?= 1
SIM      ?= verilator
COVERAGE ?= $(if $(filter verilator,$(SIM)),1,0)
TESTS    ?=

# SHIPPED BUILDS
FORMAL_PARAMS := -GMSHRS=4 -GTARGETS=2 -GSQ_ENTRIES=4
LINT_BUILDS   := default formal
LINT_PARAMS_default :=
LINT_PARAMS_formal  := $(FORMAL_PARAMS)

# The macro has no body in the shipped list. Lint reads its simulation model as a library.
MACRO_MODELS := dv/models/fakeram_256x64.v

REQUIRED_TOOLS := verilator slang yosys yosys-abc python3 g++ make

# Paths outside the repository that the build reads
REQUIRED_VARS  := FLOW_HOME
REQUIRED_FILES  = $(SRAM_MACRO_V)

.PHONY: all lint test elab model mutants hunt spike litmus regress pnr check-tools clean
LINT_VERILATOR := $(addprefix lint-verilator-,$(LINT_BUILDS))
LINT_SLANG     := $(addprefix lint-slang-,$(LINT_BUILDS))
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG)

all: lint test elab

# LINT
lint: $(LINT_VERILATOR) $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall +1364-2005ext+v --top-module $(TOP) -Mdir $(BUILD)/lint/obj_$* \
	  $(LINT_PARAMS_$*) rtl/lint/verilator.vlt -f $(RTL_F) $(addprefix -v ,$(MACRO_MODELS)) 2>&1 | tee $(BUILD)/lint/verilator_$*.log

$(LINT_SLANG): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	slang --top $(TOP) $(LINT_PARAMS_$*) -f rtl/lint/slang.f -f $(RTL_F) $(addprefix -v ,$(MACRO_MODELS)) 2>&1 | tee $(BUILD)/lint/slang_$*.log

# SIMULATION
# Tests start from random register values. The seed is fixed so a failure repeats.
# Line, branch and user coverage are on by default in Verilator, so make test builds once.
# Toggle coverage is left out, since the check does not read it. Line and branch points in
# the testbench sources are left out for the same reason (dv/tb/coverage.vlt).
COVER_ON    = $(filter 1,$(COVERAGE))
COVER_BUILD = $(if $(COVER_ON),--coverage-line --coverage-user dv/tb/coverage.vlt)
COVER_RUN   = $(if $(COVER_ON),+verilator+coverage+file+{run}/coverage.dat)

# The C++ is built without optimization. A unit testbench then builds about three times
# faster and still runs in seconds. tb_csb is the exception, because its run is long
# enough at -O0 to repay an -O1 build.
SIM_CXX_OPT        ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
SIM_CXX_OPT_tb_csb ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# The runner fills {makeflags} with the bench's optimization and the runtime objects it reuses.
SIM_BUILD = verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
  $(COVER_BUILD) -j {jobs} -MAKEFLAGS "{makeflags}" -f {files} --top-module {top} -Mdir {obj}
SIM_RUN = {obj}/V{top} +verilator+rand+reset+2 +verilator+seed+{seed} $(COVER_RUN) {args}

include tools/tools.mk
include dv/formal/formal.mk

export SIM_BUILD SIM_RUN SIM_CXX_OPT SIM_CXX_OPT_tb_csb JOBS SEED

TEST_DIR     = $(BUILD)/test/$(SIM)
TEST_RESULTS = $(if $(RESULTS),$(RESULTS),$(TEST_DIR)/results.tsv)

# The coverage check runs even when a test failed, so both verdicts are printed.
test:
	status=0; rm -f $(TEST_RESULTS); python3 scripts/run_tests.py --build $(TEST_DIR) $(if $(TESTS),--only $(TESTS)) \
	  --results $(TEST_RESULTS) || status=$$?; \
	$(if $(COVER_ON),python3 scripts/coverage.py --results $(TEST_RESULTS) --merged $(TEST_DIR)/coverage.dat \
	  $(if $(TESTS),--subset) || status=1;,echo "coverage check not run: COVERAGE=$(COVERAGE) SIM=$(SIM)";) exit $$status

# SPIKE TRACES
# Outside CI. The programs are compiled and run on Spike, their traces in the same folder
# are rewritten, and the replay tests run on the new traces.
SPIKE       ?= spike
RISCV_CC    ?= riscv64-unknown-elf-gcc
SPIKE_CASES := dv/tests/cases/spike
SPIKE_TESTS := $(addprefix spike_,$(basename $(notdir $(filter-out %/crt0.S,$(wildcard $(SPIKE_CASES)/*.S $(SPIKE_CASES)/*.c)))))

spike:
	@test -n "$(SPIKE_TESTS)" || { echo "error: no programs in $(SPIKE_CASES)" >&2; exit 1; }
	python3 scripts/spike_trace.py --build $(BUILD)/spike --spike $(SPIKE) --cc $(RISCV_CC)
	$(MAKE) test TESTS="$(SPIKE_TESTS)"

# LITMUS
# The long litmus run sits outside CI. make test runs the short list. The long runs are
# judged by their verdicts only, so their build skips coverage.
litmus: COVERAGE = 0
litmus:
	python3 dv/litmus/rvwmo.py check
	python3 scripts/run_tests.py --build $(BUILD)/litmus --litmus-list dv/tests/litmus_long.txt --litmus-only

# RANDOM REGRESSION
# Outside CI. Every random test runs on REGRESS_SEEDS seeds from one build, then the long
# litmus list runs. Entries for single failing seeds are left out, because their base test
# already runs them.
REGRESS_SEEDS ?= 50
REGRESS_TESTS := $(shell awk '$$1 ~ /^random_/ && $$2 == "+test=" $$1 { print $$1 }' dv/tests/list.txt)

regress:
	@test -n "$(REGRESS_TESTS)" || { echo "error: no random tests in dv/tests/list.txt" >&2; exit 1; }
	status=0; \
	python3 scripts/run_tests.py --build $(BUILD)/regress --only $(REGRESS_TESTS) --seeds $(REGRESS_SEEDS) || status=1; \
	$(MAKE) litmus || status=1; \
	exit $$status

# PROTOCOL MODELS
MODELS := $(basename $(notdir $(wildcard dv/model/*.m)))
MODEL_TIMEOUT := 300

model: $(addprefix $(BUILD)/model/,$(addsuffix .run,$(MODELS)))
	@test -n "$(MODELS)" || { echo "error: no models in dv/model" >&2; exit 1; }

$(BUILD)/model/%.run: dv/model/%.m FORCE
	@mkdir -p $(BUILD)/model
	rumur --output $(BUILD)/model/$*.c $<
	cc -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* 2>&1 | tee $(BUILD)/model/$*.log
	@touch $@

# MUTANTS
# Planted bugs are judged by test verdicts only, so their builds skip coverage.
# make hunt runs TESTS in turn on each row of MUTANTS, up to the first test that fails.
MUTANTS_PY = FOUR_STATE_SIM=$(FOUR_STATE_SIM) python3 scripts/mutants.py --work $(BUILD)/mutants

mutants hunt: COVERAGE = 0
mutants:
	$(MUTANTS_PY) run $(MUTANTS)

hunt:
	@test -n "$(MUTANTS)" -a -n "$(TESTS)" || { echo "error: set MUTANTS=<rows> and TESTS=<tests>" >&2; exit 1; }
	$(MUTANTS_PY) hunt $(MUTANTS) --tests $(TESTS)

# SIGN-OFF
# Outside CI. Each step reads what the one before wrote, and the first that fails ends
# the run.
pnr:
	$(MAKE) --no-print-directory synth
	$(MAKE) --no-print-directory layout
	$(MAKE) --no-print-directory eqcheck
	$(MAKE) --no-print-directory gls

check-tools:
	@missing=0; for tool in $(sort $(REQUIRED_TOOLS)); do \
	  if ! command -v $$tool >/dev/null; then echo "error: $$tool is not on PATH" >&2; missing=1; fi; \
	done; \
	$(foreach var,$(REQUIRED_VARS),if [ -z "$($(var))" ]; then \
	  echo "error: $(var) is not set, and the build reads files under it" >&2; missing=1; \
	elif [ ! -d "$($(var))" ]; then echo "error: $(var) names $($(var)), which is not a folder" >&2; missing=1; fi;) \
	for file in $(REQUIRED_FILES); do \
	  if [ ! -r "$$file" ]; then echo "error: cannot read $$file" >&2; missing=1; fi; \
	done; \
	if command -v yosys >/dev/null && ! yosys -q -p 'help read_slang' >/dev/null 2>&1; then \
	  echo "error: yosys has no read_slang, which the proofs need" >&2; missing=1; \
	fi; \
	exit $$missing

clean:
	rm -rf $(BUILD)

FORCE:
