# Layout settings for the OpenROAD flow on ASAP7

# Block, its synthesized netlist (PL_NETLIST) and the repository (PL_ROOT)
PL_TOP ?= pl_top

export PLATFORM = asap7
export DESIGN_NAME = $(PL_TOP)
export DESIGN_NICKNAME = $(PL_TOP)
export SYNTH_NETLIST_FILES = $(PL_NETLIST)
ifeq ($(PL_TOP),pl_top)
export SDC_FILE = $(PL_ROOT)/syn/pl_top.sdc
else
export SDC_FILE = $(PL_ROOT)/syn/pl_unit.sdc
endif

# RAM macros of the wrappers
PL_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(PL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Keep M5 off the pin edge of the register-file macros (see the script)
export PRE_GLOBAL_ROUTE_TCL = $(PL_ROOT)/syn/macro_pin_edge.tcl

# Replace the skew estimate of the constraints with a margin once the tree is built
export PRE_CTS_TCL = $(PL_ROOT)/syn/clock_tree_uncertainty.tcl

# Slacks at each corner and unrouted nets for the layout check
export POST_FINAL_REPORT_TCL = $(PL_ROOT)/syn/signoff_report.tcl

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold to 15 ps beyond the check after the clock tree and after global
# routing. The detailed router's parasitics differ from the global estimate, and
# a register-file write pin that met hold at global routing missed it by 6 ps
# once routed. Floorplan repair ignores a positive margin.
export HOLD_SLACK_MARGIN = 15

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export NUM_CORES ?= $(shell nproc)
