# Layout of one unit on ASAP7 from its synthesized netlist

export PLATFORM        = asap7
export DESIGN_NAME    ?= $(error DESIGN_NAME must name the unit's top)
export DESIGN_NICKNAME = $(DESIGN_NAME)

KAP_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# The netlist comes from the project's synthesis run, given on the command line
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export SDC_FILE = $(abspath $(KAP_SYN_DIR)kap_unit.sdc)

# RAM macros
KAP_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 \
             fakeram_256x64 fakeram_256x128 fakeram_512x8 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(KAP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KAP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: setup and hold are checked at both. The macros have one Liberty view, used at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
#
# Units with macros get a lower utilization, because the pin channels of
# macro_halos.tcl take room from the cells. At 30 % kap_loop's route left
# violations at the pin columns of its dump queue register files, where more
# nets met a column than it has tracks.
KAP_UTILIZATION_kap_corr   = 35
KAP_UTILIZATION_kap_loop   = 25
KAP_UTILIZATION_kap_host   = 30
KAP_UTILIZATION_kap_fft    = 35
KAP_UTILIZATION_kap_acqfe  = 35
KAP_UTILIZATION_kap_acqseq = 25
export CORE_UTILIZATION  = $(or $(KAP_UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Macros: 2 um on the sides without pins, and a channel on each pin edge that
# macro_halos.tcl sizes from that edge's pin count
export MACRO_PLACE_HALO = 2 2

# Recovery and removal are left out until the resets are buffered
export PRE_FLOORPLAN_TCL = $(abspath $(KAP_SYN_DIR)data_pins_only.tcl)
export PRE_MACRO_PLACE_TCL = $(abspath $(KAP_SYN_DIR)macro_halos.tcl)
export PRE_IO_PLACEMENT_TCL = $(PRE_FLOORPLAN_TCL)
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PRE_FLOORPLAN_TCL)
export PRE_GLOBAL_PLACE_TCL = $(PRE_FLOORPLAN_TCL)

# After macro placement: pin edges onto the tracks above, then a check that
# every pin channel kept its width
export POST_MACRO_PLACE_TCL = $(abspath $(KAP_SYN_DIR)macro_channels.tcl)

# Hold repair aims 20 ps above zero, because extraction after the route moves
# hold slack by a few ps against the estimates that repair works on. Detailed
# route runs in two calls, see route_again.tcl.
export HOLD_SLACK_MARGIN = 20
export DETAILED_ROUTE_END_ITERATION = 10
export POST_DETAIL_ROUTE_TCL = $(abspath $(KAP_SYN_DIR)route_again.tcl)

# Figures per corner for the layout report
export POST_FINAL_REPORT_TCL = $(abspath $(KAP_SYN_DIR)corner_report.tcl)
