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
ifneq ($(filter $(DESIGN_NAME),mrc_ledger mrc_fit_queue mrc_fit_buffer mrc_fit_engine mrc_fit),)
export MACRO_PLACEMENT_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/macro_place.tcl
export MACRO_ROWS_HALO_X = 6
endif

# RESET TIMING
export PRE_CTS_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/signoff_report.tcl

# BLOCKS
# mrc_fit_engine holds its two predictors as blocks, and mrc_fit holds the
# engine, each from the abstract views of the block's own layout, which the
# Makefile copies beside the unit's flow folder. A block takes its supply pins
# on one layer and routes no higher, so the unit that holds it can reach those
# pins with straps on the layer above (pdn_blocks.tcl): the predictors take
# the platform's grid for blocks, with pins on M5, and the engine routes up
# to M6. The GDS of the blocks stays in their own flow folders.
ifeq ($(DESIGN_NAME),mrc_fit_predict)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
ifneq ($(filter $(DESIGN_NAME),mrc_fit_engine mrc_fit),)
BLOCK_VIEWS = $(abspath $(WORK_HOME)/../blocks)
export ADDITIONAL_LEFS += $(wildcard $(BLOCK_VIEWS)/*.lef)
export WC_LIB_FILES += $(wildcard $(BLOCK_VIEWS)/*_WC.lib)
export BC_LIB_FILES += $(wildcard $(BLOCK_VIEWS)/*_BC.lib)
export PDN_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/pdn_blocks.tcl
export GDS_ALLOW_EMPTY = fake.*|mrc_fit_predict__.*|mrc_fit_engine__.*
endif
ifeq ($(DESIGN_NAME),mrc_fit_engine)
export MAX_ROUTING_LAYER = M6
endif
# The register-file macro of mrc_fit has an M5 track 2 nm inside its pin edge
# at the core size of the current RTL. The router took 127 of its pins up to M5
# on that track, and each via reached within 23 nm of a supply rail of the
# macro on M4, which left 311 violations along the pin edge. The macro is
# moved so that the track runs 16 nm outside the edge instead (macro_place.tcl).
ifeq ($(DESIGN_NAME),mrc_fit)
export MACRO_PIN_TRACK_OFFSET = 0.016
endif

# At 40% and 43% utilization the queue macro of mrc_fit sat where M4 wires
# end within the spacing of its supply rails at the pin edge, and the router
# left violations there. A utilization of 38% moves the macro off that
# alignment.
ifeq ($(DESIGN_NAME),mrc_fit)
export CORE_UTILIZATION = 38
endif

# The clock tree of mrc_fit matches the deep tree inside the engine, and its
# input paths need more hold buffers than the flow's repair allows
# (hold_repair.tcl).
ifeq ($(DESIGN_NAME),mrc_fit)
export POST_CTS_TCL = $(abspath $(dir $(DESIGN_CONFIG)))/hold_repair.tcl
endif
