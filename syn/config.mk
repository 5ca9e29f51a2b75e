# Layout of utm_top at the layout size (UTM_LAYOUT) on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= utm_top
export SDC_FILE = $(dir $(DESIGN_CONFIG))utm_top.sdc

# Register file macros of the data buffer and the descriptor table
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl

# The platform has no GDS of its fake macros, so the merge leaves them empty
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, the macros' single library at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement. The data buffer alone, at full size, has 256
# register file macros in a grid of 16 by 16 with a pin channel left of each.
ifeq ($(DESIGN_NAME),utm_data_buf)
export DIE_AREA = 0 0 610 630
export CORE_AREA = 5 5 605 625
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60

# Hooks
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))signoff.tcl
