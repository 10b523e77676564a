# SIMULATOR
# A run ends at its twentieth error, so a design that trips an assertion
# every cycle fails in seconds instead of running to the wall-clock limit.
# Poppy keeps its compiled image in the cache folder, so each suite compiles
# once and every later run of the same sources starts from that image.
SIM_CACHE := $(BUILD_DIR)/sim/cache
SIM_FLAGS := --timescale 1ns/1ps --cache $(SIM_CACHE) --stop-after-errors 20

# C sources on Poppy's command line are compiled in a .poppy-<hash>.d folder of
# the folder it runs in, which a run stopped before its clean-up leaves behind.
# The C sources of a suite are built into a shared library under build/ instead
# and loaded with -sv_lib, so the simulator writes nothing outside build/.
SIM_DPI_DIR := $(BUILD_DIR)/sim/dpi

# $(call sim_dpi,TOP,C_SOURCES) builds the library, and sim_load names it to Poppy.
# A library newer than its sources is kept, because the mutant runner builds once
# per test in one copy, and a rebuild would rewrite the file under a running test.
sim_dpi = mkdir -p $(SIM_DPI_DIR) && { $(foreach source,$(2),[ $(SIM_DPI_DIR)/$(1).so -nt $(source) ] &&) \
  true || gcc $(MODEL_CFLAGS) -shared -o $(SIM_DPI_DIR)/$(1).so $(2) -lm; }
sim_load = $(if $(strip $(2)),-sv_lib $(SIM_DPI_DIR)/$(1))

# $(call sim_build,FILE_LIST,TOP,C_SOURCES)
sim_build = mkdir -p $(SIM_CACHE) && $(if $(strip $(3)),$(call sim_dpi,$(2),$(3)) &&) \
  poppy elab $(SIM_FLAGS) -f $(1) $(call sim_load,$(2),$(3)) --top $(2)

# $(call sim_run,FILE_LIST,TOP,C_SOURCES) gives the template that dv/run_tests.py fills in
sim_run = poppy sim $(SIM_FLAGS) -f $(1) $(call sim_load,$(2),$(3)) --top $(2) --seed {seed} \
  +seed={seed} +test={test} {plusargs}

# Tests with +random_start begin with every state element of the design at a
# random value drawn from the test's seed.
SIM_RANDOM_START := --two-state=random:{seed} --two-state-module $(TOP)
MD_SIM_RANDOM_START := --two-state=random:{seed} --two-state-module $(MD_TOP)

# SYNTHESIS LINT
# Macro models are trusted and stay black boxes.
synth_lint_macros = $(foreach model,$(shell cat $(MACRO_LIST)),--ours $(model)) \
  $(foreach macro,$(MACRO_NAMES),--blackbox $(macro))

# $(call synth_lint,FILE_LIST,TOP)
synth_lint = gatesyn lint --top $(2) --rules chip --no-latches $(synth_lint_macros) -f $(1)

# SYNTHESIS
SYNTH_THREADS ?= 4

# $(call synth_run,FILE_LIST,TOP,OUT_DIR)
synth_run = gatesyn tools/synth.tcl top=$(2) files=$(1) out=$(3) sdc=$(SDC) \
  full=$(if $(filter $(TOP) $(MD_TOP),$(2)),1,0) threads=$(SYNTH_THREADS) \
  $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),lib=$(lib)) \
  $(foreach cell,$(DONT_USE),'dont_use=$(cell)') \
  $(foreach parameter,$(SYNTH_PARAMS),'parameter=$(parameter)')

# LAYOUT
# The stock OpenROAD-flow-scripts flow with laypnr in place of openroad for
# every step. The netlist comes from synth.tcl, so the flow's own synthesis
# step only copies it.
ROUTER := $(shell command -v laypnr)

# $(call layout_run,CONFIG,TOP,NETLIST,WORK_DIR,UNIT,TARGETS) names the flow's
# folders after UNIT, so one module can be laid out at two sets of parameters.
# TARGETS adds flow targets after finish, such as generate_abstract for a unit
# that another layout holds as a block; one make call runs them all, because a
# second call would redo every stage.
# The flow's Makefile runs serially (-j1) even under make -jN, because it has no
# rule for the SDC files that a stage writes beside its database, and a parallel
# make asks for 2_1_floorplan.sdc before the floorplan has written it.
layout_run = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) DESIGN_NAME=$(2) DESIGN_NICKNAME=$(or $(5),$(2)) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) WORK_HOME=$(abspath $(4)) OPENROAD_EXE=$(ROUTER) \
  NUM_CORES=$(NUM_CORES) finish $(6)

# EQUIVALENCE
# $(call equiv_run,UNIT,PARAMETERS,NETLIST,STAGES,DIR,BLACKBOXES,FILE_LIST) proves
# the netlist equal to the RTL of FILE_LIST (rtl/mrc.f if not given) at those
# parameters, with the modules BLACKBOXES compared at their pins.
EQUIV_WALL ?= 3600

equiv_run = tools/equiv.sh $(1) $(3) $(4) $(5) $(or $(7),$(RTL_LIST)) $(EQUIV_WALL) \
  "$(SLOW_LIBS) $(MACRO_LIBS)" "$(2)" "$(6)"

# GATE-LEVEL SIMULATION
# The kit's cell models without their specify blocks, so the netlist runs
# with zero delay from the unknown state it powers up in.
GATE_CELL_MODELS := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

# $(call sim_gates,FILE_LIST,TOP,NETLIST,C_SOURCES) gives the template that
# dv/run_tests.py fills in. The library of the C sources comes from sim_dpi.
sim_gates = poppy sim --timescale 1ns/1ps --stop-after-errors 20 --threads 2 -nospecify \
  -DMRC_GATES -f $(1) $(GATE_CELL_MODELS) $(3) $(call sim_load,$(2),$(4)) --top $(2) \
  --seed {seed} +seed={seed} +test={test} {plusargs}
