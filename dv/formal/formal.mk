# FORMAL PROOFS
# Each proof runs in its own folder under build/formal. Anything but PASS fails the
# target, except a FAIL that dv/expected_fail.txt lists as formal_<proof>.
FORMAL_BUILD   := $(BUILD)/formal
FORMAL_TIMEOUT := 300
# FORMAL_JOBS may lower the number of proofs run at once, which is otherwise the number of
# cores this process may use. The runner never starts more than that.
FORMAL_JOBS    ?=

# sby, its SMT driver and every solver that an engine line names. The yices engine runs yices-smt2.
FORMAL_SOLVERS := $(sort $(shell sed -n 's/^smtbmc[[:space:]]\{1,\}\([a-z0-9]*\).*/\1/p' dv/formal/*.sby))
REQUIRED_TOOLS += sby yosys yosys-smtbmc $(patsubst yices,yices-smt2,$(FORMAL_SOLVERS))

# An abc engine runs yosys-abc, and sby replays its counterexample through smtbmc with Yices.
FORMAL_ABC := $(shell grep -l '^abc[[:space:]]' dv/formal/*.sby)
REQUIRED_TOOLS += $(if $(FORMAL_ABC),yosys-abc yices-smt2)

.PHONY: formal formal-mutants

formal:
	python3 dv/formal/run_formal.py prove --build $(FORMAL_BUILD) --timeout $(FORMAL_TIMEOUT) \
	  $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) $(if $(PROOFS),--only $(PROOFS))

# Deliberate test bugs from dv/formal/mutants.txt. Every one must make its proof fail.
formal-mutants:
	python3 dv/formal/run_formal.py mutants --build $(FORMAL_BUILD) --timeout $(FORMAL_TIMEOUT) \
	  $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) $(if $(MUTANTS),--only $(MUTANTS))
