# Cistern-PSW build and check targets; tool-specific commands live in tools/
SHELL := /bin/bash
PYTHON ?= python3
BUILD := build
TEST_JOBS ?= $(shell nproc)

# units whose RTL has landed; lint, elab and mutants cover these
UNITS ?= $(shell cat rtl/units.txt)

# shipped builds: the full switch and the four-slot layout build
BUILDS := full slots4

include tools/tools.mk
-include model/model.mk

.PHONY: test-long all lint lint-verilator lint-slang lint-regs test test-top sim-top coverage coverage-top check-trace elab \
	formal mutants mutants-all mutants-draw clean

all: lint test elab

lint: lint-verilator lint-slang lint-regs

lint-verilator:
	@$(PYTHON) scripts/lint.py verilator $(UNITS)

lint-slang:
	@$(PYTHON) scripts/lint.py slang $(UNITS)

# the register header must match the register map it is generated from
lint-regs:
	@$(PYTHON) scripts/gen_regs.py --check

# unit and top-level tests; the switch tests run last (see dv/conftest.py)
PYTEST_DIST := -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder

# the switch-level testbenches of dv/top run in the team simulator, which
# measures no line coverage, and the unit tests on Verilator; with coverage
# on, main_path and hot_reset_from_host also run on Verilator to measure the
# switch's top level, and TOP_SIM=verilator runs every switch test there
TOP_SIM ?= team

# the slowest cases of every run are listed at its end, to show what CI
# spends its time on
PYTEST_SLOWEST := --durations=30

# simulators are built with line and branch coverage, and every run leaves
# its counts in $(BUILD)/coverage for make coverage; COVERAGE=0 turns it off
COVERAGE ?= 1

test:
	rm -rf $(BUILD)/coverage
	CS_TOP_SIM=$(TOP_SIM) CS_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest dv -q -p no:cacheprovider $(PYTEST_DIST) $(PYTEST_SLOWEST)

# the same with the long regression: more seeds, the full build, and the
# tests that CI leaves out (the LONG_ONLY sets in dv/top/test_top.py)
test-long:
	rm -rf $(BUILD)/coverage
	CS_LONG=1 CS_TOP_SIM=$(TOP_SIM) CS_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest dv -q -p no:cacheprovider $(PYTEST_DIST) $(PYTEST_SLOWEST)

test-top:
	CS_TOP_SIM=$(TOP_SIM) CS_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest dv/top/test_top.py -q -p no:cacheprovider \
		$(PYTEST_DIST)

# the two switch builds alone, with their times (Verilator builds, or the
# team simulator elaborates); CS_LONG=1 so that the full switch is built
sim-top:
	CS_LONG=1 CS_TOP_SIM=$(TOP_SIM) CS_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest dv/top/test_top.py -q -p no:cacheprovider -k test_build \
		--durations=0 -s

# line and branch figures of the last make test, and its cover points; an
# RTL source or block without points fails unless the exclusions name it
coverage:
	$(PYTHON) dv/coverage/check.py --build $(BUILD)

# cover points of every top-level test run so far, merged into one report
coverage-top:
	$(PYTHON) dv/top/cover_merge.py $(BUILD) --out $(BUILD)/coverage_top.yml

check-trace:
	@test -n "$(TRACE)" || { echo "check-trace: give TRACE=file"; exit 1; }
	$(PYTHON) dv/model/check_trace.py $(TRACE)

elab: elab-gates

# proofs at small sizes, the equivalence of the waived mutants, then the
# same properties in the simulator on random stimulus

MUTANTS_EQUIV := 25 28 30 53 113 119 121 124

formal:
	$(PYTHON) formal/run.py --mutants "$(MUTANTS_EQUIV)"
	@$(MAKE) -s formal-sim

# rows of the mutant table against their tests in the team simulator, one
# row per core; the rows of MUTANTS_EQUIV count as proved only with a passing
# result of the last make formal. CI runs the 29 rows of the first draw and
# row 145 (MUTANTS_CI); make mutants-all runs the whole table, outside CI.
MUTANTS_SIM ?= team
MUTANTS_JOBS ?= $(shell nproc)
MUTANTS_TIMEOUT ?= 600
MUTANTS_CI := 1 2 3 4 5 6 7 8 9 11 12 13 14 15 16 17 18 19 20 21 22 24 25 26 28 30 31 32 33 145

mutants:
	$(PYTHON) scripts/mutants.py run --rows "$(MUTANTS_CI)" --simulator $(MUTANTS_SIM) --jobs $(MUTANTS_JOBS) \
		--timeout $(MUTANTS_TIMEOUT) --proved "$(filter $(MUTANTS_CI),$(MUTANTS_EQUIV))"

mutants-all:
	$(PYTHON) scripts/mutants.py run --all --simulator $(MUTANTS_SIM) --jobs $(MUTANTS_JOBS) \
		--timeout $(MUTANTS_TIMEOUT) --proved "$(MUTANTS_EQUIV)"

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --units "$(UNITS)"

clean:
	rm -rf $(BUILD)
