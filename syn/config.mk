# Layout of kap_bbp on ASAP7 from the synthesized netlist

export PLATFORM        = asap7
export DESIGN_NAME     = kap_bbp
export DESIGN_NICKNAME = kap_bbp

KAP_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# The netlist comes from the project's synthesis run, given on the command line
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
export SDC_FILE = $(abspath $(KAP_SYN_DIR)kap_bbp.sdc)

# RAM macros
KAP_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 \
             fakeram_256x64 fakeram_256x128 fakeram_512x8 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(KAP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KAP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: setup at WC, hold at BC. The macros have one Liberty view, used at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.55

# Register file pins on the tracks above. Without this step make pnr stopped
# with 14,939 violations after four router passes, about 98 % of them at the
# fakeregfile_128x64 pins. With it, and the default of 64 passes, the route
# ended with 269, still at those pins on M5 and V4, and the final reports were
# not reached.
export POST_MACRO_PLACE_TCL = $(abspath $(KAP_SYN_DIR)macro_pin_tracks.tcl)

# Recovery and removal are left out until the resets are buffered
export PRE_FLOORPLAN_TCL = $(abspath $(KAP_SYN_DIR)data_pins_only.tcl)
export PRE_MACRO_PLACE_TCL = $(PRE_FLOORPLAN_TCL)
export PRE_IO_PLACEMENT_TCL = $(PRE_FLOORPLAN_TCL)
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(PRE_FLOORPLAN_TCL)
export PRE_GLOBAL_PLACE_TCL = $(PRE_FLOORPLAN_TCL)

# Figures per corner for the layout report
export POST_FINAL_REPORT_TCL = $(abspath $(KAP_SYN_DIR)corner_report.tcl)
