# The Makefile gives DESIGN_NAME and SYNTH_NETLIST_FILES for each unit, so one
# config serves every layout.
export PLATFORM = asap7
export SDC_FILE = $(abspath $(dir $(DESIGN_CONFIG)))/constraints.sdc

# MACROS
# Each fakeram and fakeregfile has one Liberty file, which both corners read.
MACRO_NAMES = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# REGISTER-FILE MACROS
# fakeregfile_128x64 has all of its 200-odd signal pins on one 33.6 um edge. The
# macro placer set such macros side by side with 2.4 um from the pin edge of
# one to the back of the next, and the router left hundreds of violations in
# those channels. These units stack them in columns with the pins facing the
# cells instead (macro_place.tcl), and cut the rows 6 um back from every macro
# edge so the pins can fan out before they reach the cells.
ifneq ($(filter $(DESIGN_NAME),mrc_ledger mrc_fit_queue mrc_fit_buffer),)
export MACRO_PLACEMENT_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/macro_place.tcl
export MACRO_ROWS_HALO_X = 6
endif

# RESET TIMING
export PRE_CTS_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/signoff_report.tcl
