# Caddis-LL build and test entry points

SHELL := /bin/bash
BUILD ?= build

# Verilator builds go through ccache where it is installed, because most of
# them share their runtime and bench objects with another build, and mutant
# builds differ from their baseline in one module
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all ci ci-tests ci-mutants lint elab test soak formal coverage model mutants synth pnr netlist clean

all: lint elab test

# The stages of CI run side by side, each with its own jobs, and each prints
# its output when it ends. CI fails if any stage fails.
ci:
	@$(MAKE) --no-print-directory -j -Otarget lint elab formal ci-tests ci-mutants

# Tests and mutants run at a lower priority, because the proofs have a time
# limit. The tests run once, with coverage, and make coverage only merges
# their counts.
ci-tests:
	@nice -n 10 $(MAKE) --no-print-directory test COVERAGE=1
	@nice -n 10 $(MAKE) --no-print-directory coverage

ci-mutants:
	@nice -n 10 $(MAKE) --no-print-directory mutants

lint:
	@bash scripts/lint.sh

elab:
	@bash scripts/elab.sh $(BUILD)/elab

# COVERAGE=1 also records the link tests' coverage for make coverage
test:
	@CLL_COVERAGE=$(if $(COVERAGE),$(BUILD)/coverage/data) bash scripts/test.sh $(BUILD)

# The seed soak of the random top-level tests, outside CI
soak:
	@TEST_LIST=dv/soak.list KNOWN_FAILURES=dv/soak_known_failures.list bash scripts/test.sh $(BUILD)/soak

formal:
	@bash scripts/formal.sh $(BUILD)/formal

coverage:
	@bash scripts/coverage.sh $(BUILD)

model:
	@bash scripts/model.sh $(BUILD)/model

mutants:
	@bash scripts/mutants.sh run $(BUILD)/mutants

synth:
	@bash syn/run.sh synth $(BUILD)/synth

pnr:
	@bash syn/run.sh pnr $(BUILD)/pnr

netlist:
	@bash scripts/netlist.sh $(BUILD)/netlist

clean:
	rm -rf $(BUILD)
