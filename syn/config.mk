# Slice layout settings

ISL_ROOT := $(realpath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = isl_slice
export DESIGN_NICKNAME = isl_slice
export SDC_FILE = $(ISL_ROOT)/syn/isl_llc.sdc

# Take the macros that the RAM wrappers instantiate
ISL_MACROS = $(basename $(notdir $(shell cat $(ISL_ROOT)/rtl/common/macro_models/macro_models.f)))
export ADDITIONAL_LEFS = $(foreach m,$(ISL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ISL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Time at the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold 20 ps beyond zero (ps, as the platform's libraries). Hold at the BC corner is
# closest on macro write-data pins, and the routed parasitics moved it by up to 10 ps against
# the global-route estimate that the repair works from.
export HOLD_SLACK_MARGIN = 20

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# The macros have no layout of their own in the platform
export GDS_ALLOW_EMPTY = fake.*

# Time the reset from the clock tree on, and count input hold from the built tree
export PRE_FLOORPLAN_TCL = $(ISL_ROOT)/syn/untimed_reset.tcl
export PRE_CTS_TCL = $(ISL_ROOT)/syn/tree_constraints.tcl

# Print the sign-off figures and verdict after the final report
export POST_FINAL_REPORT_TCL = $(ISL_ROOT)/syn/final_checks.tcl
