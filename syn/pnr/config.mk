export PLATFORM = asap7
export DESIGN_NAME ?= dgn_top
export SDC_FILE = $(DESIGN_DIR)/unit.sdc

# REGISTER FILE MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export PRE_GLOBAL_ROUTE_TCL = $(DESIGN_DIR)/macro_pin_keepout.tcl
export POST_DETAIL_ROUTE_TCL = $(DESIGN_DIR)/route_again.tcl
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The register files have one Liberty file each, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
ifeq ($(DESIGN_NAME),dgn_ms_pass)
# Its 67 register files and their halos take about half of the core at this use.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
else
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif

# PINS
# The flipping core has about 5,000 ports, and its core edge holds them only at one-track spacing.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING
# The repairs after the clock tree run in the hook, once the port budget counts from the
# unit's reference register.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(DESIGN_DIR)/clock_reference.tcl
# Routing moves hold by a few picoseconds after the last repair, so the repairs keep a margin.
export HOLD_SLACK_MARGIN = 10

# REPORTS
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/unit_report.tcl
