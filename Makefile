# Kapuas-BBP: lint, test, elab, synth, mutants

BUILD  ?= build
SEED   ?= 1
JOBS   ?= 4

include tools/flow.mk

BUILDS          := default no_glonass no_fine
PARAMS_default  :=
PARAMS_no_glonass := -GHAS_GLONASS=0
PARAMS_no_fine  := -GHAS_FINE_FREQ=0

UNITS := cgen fft sp host loop corr acq

VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3

.PHONY: all lint formal test test-model test-runner test-unit test-top test-verilator coverage elab synth synth-builds pnr eqcheck gate-sim mutants clean

all: lint test elab

$(BUILD):
	mkdir -p $(BUILD)

# Lint: Verilator -Wall and slang on every shipped build, first the RTL alone, then
# with the checkers that the top-level testbench binds into it
CHECKERS := $(shell grep '^dv/checkers/' dv/tb/tb_top.f)

lint: | $(BUILD)
	@for b in $(BUILDS); do \
	  case $$b in default) p="";; no_glonass) p="-GHAS_GLONASS=0";; no_fine) p="-GHAS_FINE_FREQ=0";; esac; \
	  echo "lint $$b: verilator"; \
	  $(VERILATOR) --lint-only -Wall --top-module kap_bbp $$p rtl/lint/waivers.vlt -f rtl/kap_bbp.f || exit 1; \
	  echo "lint $$b: slang"; \
	  $(SLANG) --quiet --top kap_bbp $$p -f rtl/kap_bbp.f || exit 1; \
	  echo "lint $$b with checkers: verilator"; \
	  $(VERILATOR) --lint-only -Wall --top-module kap_bbp $$p rtl/lint/waivers.vlt \
	    dv/checkers/lint_waivers.vlt -f rtl/kap_bbp.f $(CHECKERS) || exit 1; \
	  echo "lint $$b with checkers: slang"; \
	  $(SLANG) --quiet --top kap_bbp $$p -f rtl/kap_bbp.f $(CHECKERS) || exit 1; \
	done

# Tests: model self-test, the runner's check of known runs and unit testbenches, then
# the top-level regression on the simulator beside the Verilator runs of the same
# testbench
test: test-model test-runner test-unit
	$(MAKE) -j2 test-top test-verilator

test-model: | $(BUILD)
	$(MAKE) -C dv/model selftest BUILD=$(abspath $(BUILD))

# A run listed as known must fail as listed: copies of a short run that fail otherwise
# must fail the runner
test-runner: | $(BUILD)
	$(PYTHON) dv/tests/known_check.py --sim "$(SIM_COMPILE) $(SIM_CACHE)" --random "$(SIM_RANDOM)" \
	  --build $(BUILD) --jobs $(JOBS)

test-unit: | $(BUILD)
	$(PYTHON) dv/run_tests.py --sim "$(SIM_COMPILE) $(SIM_CACHE)" --random "$(SIM_RANDOM)" --build $(BUILD) --jobs $(JOBS) dv/tests/cases/units.list
	for b in default no_glonass no_fine; do \
	  PYTHON=$(PYTHON) dv/unit/acq/run.sh "$(SIM_COMPILE) $(SIM_CACHE)" $(BUILD)/acq_unit/$$b $$b || exit 1; \
	done

test-top: | $(BUILD)
	$(PYTHON) dv/run_tests.py --sim "$(SIM_COMPILE) $(SIM_CACHE)" --random "$(SIM_RANDOM)" \
	  --build $(BUILD) --jobs $(JOBS) dv/tests/cases/regression.list

test-verilator: | $(BUILD)
	$(PYTHON) dv/run_tests.py --verilator "$(VERILATOR)" --build $(BUILD) --jobs $(JOBS) dv/tests/cases/verilator_ci.list

# Coverage: unit and top-level runs under Verilator, merged and checked per unit against
# 90% of lines and of branches, and every cover point hit. Too long for CI. The runs
# start longest first, from the duration= times in the lists. The time limits were set
# with wide margins for the simulator, which runs three to sixteen times faster than
# Verilator with coverage, so they are doubled here, and a run with a duration gets at
# least twice that.
COVERAGE_DIR  ?= $(BUILD)/coverage
COVERAGE_OPTS ?= --coverage-line --coverage-user
COVERAGE_TIMEOUT_SCALE ?= 2

coverage: | $(BUILD)
	rm -rf $(COVERAGE_DIR)/runs
	$(PYTHON) dv/run_tests.py --verilator "$(VERILATOR)" --coverage "$(COVERAGE_OPTS)" \
	  --build $(COVERAGE_DIR) --jobs $(JOBS) --build-jobs 1 --timeout-scale $(COVERAGE_TIMEOUT_SCALE) \
	  dv/tests/cases/units.list dv/tests/cases/verilator.list; runs=$$?; \
	$(PYTHON) dv/coverage/report.py --build $(COVERAGE_DIR); report=$$?; \
	test $$runs -eq 0 && test $$report -eq 0

# Elaboration: no unintended latch, loop, undriven or multiply driven net
elab: | $(BUILD)
	$(call elab_build,default,)
	$(call elab_build,no_glonass,-GHAS_GLONASS=0)
	$(call elab_build,no_fine,-GHAS_FINE_FREQ=0)

clean:
	rm -rf $(BUILD)

# Synthesis for ASAP7 at the slow corner, full default design
synth: | $(BUILD)
	$(synth_recipe)

synth-builds: | $(BUILD)
	$(call synth_build,no_glonass,HAS_GLONASS=0)
	$(call synth_build,no_fine,HAS_FINE_FREQ=0)

# Place and route of each synthesized unit on ASAP7, through detailed route and the
# final reports
pnr: | $(BUILD)
	$(pnr_recipe)

# Equivalence of each synthesized unit, of the full block and of each routed unit to
# the RTL
eqcheck: | $(BUILD)
	$(eqcheck_recipe)

# Gate-level simulation: one top-level test on a netlist, and the reset check from
# an unknown start
gate-sim: | $(BUILD)
	$(gate_sim_recipe)

# Mutants: deliberate one-line faults on copies, each run against its test, and
# one fault per bound checker that must make that checker fire
MUTANT_UNITS   ?= common sp cgen corr loop host fft acq imf
MUTANT_TIMEOUT ?= 900

mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --sim "$(SIM_COMPILE)" --random="$(SIM_RANDOM)" \
	  --compile-only="$(SIM_COMPILE_ONLY)" --build $(BUILD)/mutants --jobs $(JOBS) \
	  --timeout $(MUTANT_TIMEOUT) --checkers $(MUTANT_UNITS)

# Formal proofs of the FIFOs and the commit scheduler's pending-flag protocol
formal: | $(BUILD)
	dv/formal/run.sh $(BUILD)/formal
