# Tool commands for the project Makefile: simulation, elaboration, synthesis.

SIM_COMPILE ?= poppy sim
SIM_CACHE   ?= --cache $(BUILD)/sim_cache
SIM_RANDOM  ?= --two-state=random:SEED --two-state-module MODULE
ELAB_TOOL   ?= gatesyn
SYNTH_TOOL  ?= gatesyn

# Elaboration: refuse latches, combinational loops, undriven and multiply driven nets.
# $(1): build name, $(2): -G parameter overrides
define elab_build
	$(ELAB_TOOL) lint --top kap_bbp --rules chip --no-latches --portable $(2) \
	  +incdir+rtl/include -f rtl/kap_bbp.f > $(BUILD)/elab_$(1).log 2>&1 || \
	  { tail -40 $(BUILD)/elab_$(1).log; exit 1; }
	@echo "elab $(1): no latch, loop, undriven or multiply driven net"
endef
