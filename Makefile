# Caddis-LL build and test entry points

SHELL := /bin/bash
BUILD ?= build

.PHONY: all ci lint elab test formal coverage model mutants synth pnr netlist clean

all: lint elab test

# The tests run once, with coverage, and make coverage only merges their counts
ci: lint elab
	@$(MAKE) --no-print-directory test COVERAGE=1
	@$(MAKE) --no-print-directory coverage
	@$(MAKE) --no-print-directory formal mutants

lint:
	@bash scripts/lint.sh

elab:
	@bash scripts/elab.sh $(BUILD)/elab

# COVERAGE=1 also records the link tests' coverage for make coverage
test:
	@CLL_COVERAGE=$(if $(COVERAGE),$(BUILD)/coverage/data) bash scripts/test.sh $(BUILD)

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
