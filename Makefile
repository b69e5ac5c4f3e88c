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

.PHONY: all lint formal test test-model test-unit test-top test-verilator elab synth synth-builds mutants clean

all: lint test elab

$(BUILD):
	mkdir -p $(BUILD)

# Lint: Verilator -Wall and slang on every shipped build
lint: | $(BUILD)
	@for b in $(BUILDS); do \
	  case $$b in default) p="";; no_glonass) p="-GHAS_GLONASS=0";; no_fine) p="-GHAS_FINE_FREQ=0";; esac; \
	  echo "lint $$b: verilator"; \
	  $(VERILATOR) --lint-only -Wall --top-module kap_bbp $$p rtl/lint/waivers.vlt -f rtl/kap_bbp.f || exit 1; \
	  echo "lint $$b: slang"; \
	  $(SLANG) --quiet --top kap_bbp $$p -f rtl/kap_bbp.f || exit 1; \
	done

# Tests: model self-test and unit testbenches, then the top-level regression on the
# simulator beside the Verilator runs of the same testbench
test: test-model test-unit
	$(MAKE) -j2 test-top test-verilator

test-model: | $(BUILD)
	$(MAKE) -C dv/model selftest BUILD=$(abspath $(BUILD))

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

# Mutants: deliberate one-line faults on copies, each run against its test
# Units whose whole share of the mutant table is killed; the README's known issues list
# the survivors and unjudged rows of the others.
MUTANT_UNITS ?= common cgen fft

mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --sim "$(SIM_COMPILE)" --random="$(SIM_RANDOM)" \
	  --compile-only="$(SIM_COMPILE_ONLY)" --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_UNITS)

# Formal proofs of the FIFOs and the commit scheduler's pending-flag protocol
formal: | $(BUILD)
	dv/formal/run.sh $(BUILD)/formal
