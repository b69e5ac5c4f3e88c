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
SYNTH_KEEP   ?= kap_sp kap_imf kap_corr kap_cgen kap_loop kap_host kap_acqfe kap_acqseq kap_fft
# folder:top of each unit built alone
SYNTH_UNITS  ?= sp:kap_sp imf:kap_imf cgen:kap_cgen corr:kap_corr loop:kap_loop host:kap_host \
                fft:kap_fft acq:kap_acqfe acq:kap_acqseq
# other units' files that a unit built alone needs
UNIT_LISTS_corr = rtl/cgen/kap_cgen.f
UNIT_LISTS_acq  = rtl/fft/kap_fft.f

# A run fails on a refused design, on a constraint that was not applied, and on
# a clock with negative worst slack in the netlist timing.
# $(1): run, $(2): top, $(3): SDC, $(4): file lists, $(5): parameters, $(6): kept modules
synth_one = rm -f $(SYNTH_DIR)/$(1).*; \
	  if $(SYNTH_TOOL) tools/synth.tcl $(SYNTH_DIR) $(1) $(2) $(3) '$(strip $(4))' '$(5)' '$(6)' $(SYNTH_EFFORT) \
	    > $(SYNTH_DIR)/$(1).log 2>&1 && ! grep -q 'SDC-002' $(SYNTH_DIR)/$(1).log && \
	    grep -q '^Timing \(met\|missed\):' $(SYNTH_DIR)/$(1).summary; then \
	    sed -n 's/^Note: \[FLOW-040\] /Layout estimate: /p' $(SYNTH_DIR)/$(1).log >> $(SYNTH_DIR)/$(1).summary; \
	    ! grep -q '^Timing missed:' $(SYNTH_DIR)/$(1).summary || status=1; \
	  else \
	    echo "Run $(1): failed, see $(1).log" > $(SYNTH_DIR)/$(1).summary; status=1; \
	  fi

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

# Layout: each unit of PNR_UNITS as its own top through the stock OpenROAD-flow-scripts
# flow, with laypnr as its OpenROAD, from the unit's netlist of make synth. The flow's
# own synthesis is held back with -o, so the netlist and constraints are copied in as
# its results instead. PNR_JOBS units run at once, each with PNR_CORES threads.
PNR_EXE     ?= $(shell command -v laypnr)
PNR_CORES   ?= 3
PNR_JOBS    ?= 1
PNR_DIR     ?= $(BUILD)/pnr
PNR_TARGET  ?= finish
PNR_UNITS   ?= $(foreach unit,$(SYNTH_UNITS),$(call unit_top,$(unit)))
# A change in any of these starts a unit again from the floorplan
PNR_SETTINGS = syn/config.mk syn/kap_unit.sdc syn/data_pins_only.tcl syn/macro_halos.tcl \
	  syn/macro_channels.tcl syn/macro_pin_tracks.tcl syn/route_again.tcl syn/corner_report.tcl

pnr_entry   = $(filter %:$(1),$(SYNTH_UNITS))
pnr_work    = $(abspath $(PNR_DIR))/$(1)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(1)/base

define pnr_unit
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@test -n "$(call pnr_entry,$(1))" || { echo "pnr: $(1) is not in SYNTH_UNITS"; exit 1; }
	@test -s $(SYNTH_DIR)/$(1).v || { echo "pnr: $(SYNTH_DIR)/$(1).v is missing, run make synth first"; exit 1; }
	mkdir -p $(call pnr_work,$(1))
	cat $(PNR_SETTINGS) > $(call pnr_work,$(1))/settings.txt
	if ! cmp -s $(SYNTH_DIR)/$(1).v $(call pnr_results,$(1))/1_2_yosys.v || \
	   ! cmp -s $(call pnr_work,$(1))/settings.txt $(call pnr_results,$(1))/settings.txt; then \
	  rm -rf $(addprefix $(call pnr_work,$(1))/,results logs reports objects); \
	  mkdir -p $(call pnr_results,$(1)); \
	  cp $(SYNTH_DIR)/$(1).v $(call pnr_results,$(1))/1_2_yosys.v; \
	  cp syn/kap_unit.sdc $(call pnr_results,$(1))/1_2_yosys.sdc; \
	  cp $(call pnr_work,$(1))/settings.txt $(call pnr_results,$(1))/settings.txt; \
	fi
	# The flow's make runs serially. With the job slots of PNR_JOBS handed down it asked
	# for 2_1_floorplan.sdc, which has no rule, before the floorplan step had written it.
	$(MAKE) -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$(1) \
	  WORK_HOME=$(call pnr_work,$(1)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	  SYNTH_NETLIST_FILES=$(call pnr_results,$(1))/1_2_yosys.v \
	  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc \
	  $(PNR_TARGET) > $(call pnr_work,$(1))/flow.log 2>&1 || \
	  { echo "pnr $(1): the flow stopped, see $(call pnr_work,$(1))/flow.log"; \
	    tail -30 $(call pnr_work,$(1))/flow.log; exit 1; }
endef

# One unit's layout, for make pnr and on its own (make pnr-unit-kap_fft)
pnr-unit-%:
	$(call pnr_unit,$*)

# Every unit is laid out, even after a failure, and the report then fails on it
define pnr_recipe
	mkdir -p $(PNR_DIR)
	status=0; \
	  $(MAKE) -j$(PNR_JOBS) -k $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	  $(PYTHON) syn/layout_report.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/report.txt || status=1; \
	  cat $(PNR_DIR)/report.txt; exit $$status
endef

# Equivalence: every unit, then the full block, synthesized again with its inner stages
# and proved against a reference of its RTL, one eqcheck job each. Then the routed
# netlist of each unit of PNR_UNITS (6_final.v, written from the final database) is
# proved against the same reference, with the stages of that synthesis as hints.
# Macros are compared at their pins. A run passes on exit 0 only. EQ_UNITS, EQ_BLOCK
# and EQ_ROUTED at 0 leave out the synthesized units, the block or the routed units.
EQ_DIR          ?= $(BUILD)/eqcheck
EQ_BUDGET       ?= 1800
EQ_BLOCK_BUDGET ?= 2400
EQ_THREADS      ?= 2
EQ_UNITS        ?= 1
EQ_BLOCK        ?= 1
EQ_ROUTED       ?= 1
# Without a named reset the block's registers found no relation in the budget
EQ_BLOCK_RESET  ?= rst_core_n=0 rst_sample_n=0

unit_lists = rtl/common/kap_common_macros.f $(UNIT_LISTS_$(call unit_folder,$(1))) \
	  rtl/$(call unit_folder,$(1))/kap_$(call unit_folder,$(1)).f
eq_unit = $(PYTHON) tools/eqcheck_unit.py --work $(EQ_DIR)/$(call unit_top,$(1)) \
	  --top $(call unit_top,$(1)) --sdc syn/kap_unit.sdc --lists '$(strip $(call unit_lists,$(1)))' \
	  --budget $(EQ_BUDGET) --threads $(EQ_THREADS) || status=1;
eq_routed = $(PYTHON) tools/eqcheck_unit.py --work $(EQ_DIR)/$(1)_routed \
	  --top $(1) --sdc syn/kap_unit.sdc --lists '$(strip $(call unit_lists,$(call pnr_entry,$(1))))' \
	  --netlist $(call pnr_results,$(1))/6_final.v \
	  --budget $(EQ_BUDGET) --threads $(EQ_THREADS) || status=1;
eq_block = $(PYTHON) tools/eqcheck_unit.py --work $(EQ_DIR)/kap_bbp --top kap_bbp \
	  --sdc syn/kap_bbp.sdc --lists '$(SYNTH_LISTS)' --keep '$(SYNTH_KEEP)' \
	  --reset '$(EQ_BLOCK_RESET)' --budget $(EQ_BLOCK_BUDGET) --threads $(EQ_THREADS) || status=1;

define eqcheck_recipe
	mkdir -p $(EQ_DIR)
	status=0; \
	  $(if $(filter 1,$(EQ_UNITS)),$(foreach unit,$(SYNTH_UNITS),$(call eq_unit,$(unit)))) \
	  $(if $(filter 1,$(EQ_BLOCK)),$(eq_block)) \
	  $(if $(filter 1,$(EQ_ROUTED)),$(foreach unit,$(PNR_UNITS),$(call eq_routed,$(unit)))) \
	  cat $(if $(filter 1,$(EQ_UNITS)),$(foreach unit,$(SYNTH_UNITS),$(EQ_DIR)/$(call unit_top,$(unit))/result.txt)) \
	    $(if $(filter 1,$(EQ_BLOCK)),$(EQ_DIR)/kap_bbp/result.txt) \
	    $(if $(filter 1,$(EQ_ROUTED)),$(foreach unit,$(PNR_UNITS),$(EQ_DIR)/$(unit)_routed/result.txt)) \
	    > $(EQ_DIR)/report.txt; \
	  cat $(EQ_DIR)/report.txt; exit $$status
endef

# Gate-level simulation with the platform's cell models, timing checks off. The
# reset check runs on the full netlist of make synth, and once more on a copy with
# irq cut off, which it must fail. The top-level test runs on a netlist of
# GATE_CHANNELS channels. The netlist has no parameters, so a copy of the testbench
# top drops the override on the instance, and both get the channel count from
# GATE_CHANNELS.
GATE_DIR      ?= $(BUILD)/gate_sim
GATE_CHANNELS ?= 4
# A third of one_channel's core cycles, so the run ends within half an hour at the
# simulator's gate-level speed
GATE_TEST     ?= start_across_sample_reset
GATE_SEED     ?= umber
GATE_THREADS  ?= 2
GATE_TIMEOUT  ?= 1800
GATE_CELLS     = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
	  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM      ?= $(SIM_COMPILE) -nospecify --threads $(GATE_THREADS)

define gate_sim_recipe
	mkdir -p $(GATE_DIR)
	@test -s $(SYNTH_DIR)/kap_bbp.v || { echo "gate-sim: $(SYNTH_DIR)/kap_bbp.v is missing, run make synth first"; exit 1; }
	printf '%s\n' $(GATE_CELLS) -f rtl/common/sim/kap_macros_sim.f > $(GATE_DIR)/cells.f

	# reset check on the full netlist
	{ cat $(GATE_DIR)/cells.f; echo $(SYNTH_DIR)/kap_bbp.v; echo dv/gate/gate_reset_tb.sv; } > $(GATE_DIR)/reset.f
	$(GATE_SIM) -f $(GATE_DIR)/reset.f --top gate_reset_tb --seed 1 > $(GATE_DIR)/reset.log 2>&1 || \
	  { tail -20 $(GATE_DIR)/reset.log; exit 1; }
	grep 'gate reset check' $(GATE_DIR)/reset.log

	# the same check with irq left undriven must report it
	sed 's/^    \.irq(irq),$$/    .irq(),/' $(SYNTH_DIR)/kap_bbp.v > $(GATE_DIR)/kap_bbp_irq_cut.v
	test "$$(grep -c '^    \.irq(),$$' $(GATE_DIR)/kap_bbp_irq_cut.v)" = 1 || \
	  { echo "gate-sim: no single irq connection to cut in the netlist"; exit 1; }
	{ cat $(GATE_DIR)/cells.f; echo $(GATE_DIR)/kap_bbp_irq_cut.v; echo dv/gate/gate_reset_tb.sv; } > $(GATE_DIR)/reset_cut.f
	if $(GATE_SIM) -f $(GATE_DIR)/reset_cut.f --top gate_reset_tb --seed 1 > $(GATE_DIR)/reset_cut.log 2>&1; then \
	  echo "gate-sim: the reset check passed a netlist with irq cut off"; exit 1; fi
	grep 'control outputs unknown in' $(GATE_DIR)/reset_cut.log || \
	  { tail -20 $(GATE_DIR)/reset_cut.log; exit 1; }

	# top-level test on a netlist of GATE_CHANNELS channels
	status=0; $(call synth_one,kap_bbp_ch$(GATE_CHANNELS),kap_bbp,syn/kap_bbp.sdc,$(SYNTH_LISTS),CHANNELS=$(GATE_CHANNELS),$(SYNTH_KEEP)); \
	  cat $(SYNTH_DIR)/kap_bbp_ch$(GATE_CHANNELS).summary; exit $$status
	sed -e '/^  kap_bbp #($$/,/^  ) dut ($$/c\  kap_bbp dut (' dv/tb/tb_top.sv > $(GATE_DIR)/tb_top.sv
	grep -q '^  kap_bbp dut ($$' $(GATE_DIR)/tb_top.sv
	{ cat $(GATE_DIR)/cells.f; echo $(SYNTH_DIR)/kap_bbp_ch$(GATE_CHANNELS).v; \
	  grep -v -e '^-f rtl/' -e '^dv/checkers/' dv/tb/tb_top.f | \
	  sed 's#^dv/tb/tb_top.sv$$#$(GATE_DIR)/tb_top.sv#'; } > $(GATE_DIR)/tb_top_gate.f
	echo "$(GATE_TEST) $(GATE_DIR)/tb_top_gate.f tb_top default $(GATE_SEED) -GCHANNELS=$(GATE_CHANNELS) timeout=$(GATE_TIMEOUT)" \
	  > $(GATE_DIR)/gate.list
	rm -rf $(GATE_DIR)/runs
	status=0; $(PYTHON) dv/run_tests.py --sim "$(GATE_SIM)" --build $(GATE_DIR) --jobs 1 $(GATE_DIR)/gate.list || status=1; \
	  grep -h -e '^PASS' -e '^FAIL' $(GATE_DIR)/runs/*/log; exit $$status
endef
