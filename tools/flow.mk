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

# Synthesis: ASAP7 RVT cells at the slow corner, RAM wrappers on the platform macros.
# The full block keeps each unit as its own level; each unit is then built alone too.
SYNTH_DIR    ?= build/synth
SYNTH_EFFORT ?= medium
SYNTH_LISTS  ?= rtl/common/kap_common_macros.f rtl/kap_bbp.f
SYNTH_KEEP   ?= kap_sp kap_corr kap_cgen kap_loop kap_host kap_acqfe kap_acqseq kap_fft
# folder:top of each unit built alone
SYNTH_UNITS  ?= sp:kap_sp cgen:kap_cgen corr:kap_corr loop:kap_loop host:kap_host \
                fft:kap_fft acq:kap_acqfe acq:kap_acqseq
# other units' files that a unit built alone needs
UNIT_LISTS_corr = rtl/cgen/kap_cgen.f
UNIT_LISTS_acq  = rtl/fft/kap_fft.f

# A run fails on a refused design or on a constraint that was not applied.
# $(1): run, $(2): top, $(3): SDC, $(4): file lists, $(5): parameters, $(6): kept modules
synth_one = rm -f $(SYNTH_DIR)/$(1).*; \
	  $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_DIR) $(1) $(2) $(3) '$(strip $(4))' '$(5)' '$(6)' $(SYNTH_EFFORT) \
	  > $(SYNTH_DIR)/$(1).log 2>&1 && \
	  ! grep -q 'SDC-002' $(SYNTH_DIR)/$(1).log && \
	  sed -n 's/^Note: \[FLOW-040\] /Layout estimate: /p' $(SYNTH_DIR)/$(1).log \
	  >> $(SYNTH_DIR)/$(1).summary || \
	  { echo "Run $(1): failed, see $(1).log" > $(SYNTH_DIR)/$(1).summary; status=1; }

unit_folder = $(word 1,$(subst :, ,$(1)))
unit_top    = $(word 2,$(subst :, ,$(1)))
synth_unit  = $(call synth_one,$(call unit_top,$(1)),$(call unit_top,$(1)),syn/kap_unit.sdc,\
	  rtl/common/kap_common_macros.f $(UNIT_LISTS_$(call unit_folder,$(1))) \
	  rtl/$(call unit_folder,$(1))/kap_$(call unit_folder,$(1)).f,,)

# $(1): build name, $(2): parameter overrides (NAME=VALUE)
define synth_build
	mkdir -p $(SYNTH_DIR)
	status=0; $(call synth_one,kap_bbp_$(1),kap_bbp,syn/kap_bbp.sdc,$(SYNTH_LISTS),$(2),$(SYNTH_KEEP)); \
	  cat $(SYNTH_DIR)/kap_bbp_$(1).summary; exit $$status
endef

define synth_recipe
	mkdir -p $(SYNTH_DIR)
	status=0; \
	  $(call synth_one,kap_bbp,kap_bbp,syn/kap_bbp.sdc,$(SYNTH_LISTS),,$(SYNTH_KEEP)); \
	  $(foreach unit,$(SYNTH_UNITS),$(call synth_unit,$(unit));) \
	  for run in kap_bbp $(foreach unit,$(SYNTH_UNITS),$(call unit_top,$(unit))); do \
	    cat $(SYNTH_DIR)/$$run.summary; echo; \
	  done > $(SYNTH_DIR)/report.txt; \
	  cat $(SYNTH_DIR)/report.txt; exit $$status
endef

# Compile without running, for the mutant build check
SIM_COMPILE_ONLY ?= --lint-only
