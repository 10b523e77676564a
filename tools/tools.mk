# SIMULATOR
# A run ends at its twentieth error, so a design that trips an assertion
# every cycle fails in seconds instead of running to the wall-clock limit.
# Poppy keeps its compiled image in the cache folder, so each suite compiles
# once and every later run of the same sources starts from that image.
SIM_CACHE := $(BUILD_DIR)/sim/cache
# Poppy can also leave a .poppy-<hash>.d folder in the folder it runs in. Copies
# of the sources leave these out.
SIM_SCRATCH := .poppy-*
SIM_FLAGS := --timescale 1ns/1ps --cache $(SIM_CACHE) --stop-after-errors 20

# $(call sim_build,FILE_LIST,TOP,C_SOURCES)
sim_build = mkdir -p $(SIM_CACHE) && poppy elab $(SIM_FLAGS) -f $(1) $(3) --top $(2)

# $(call sim_run,FILE_LIST,TOP,C_SOURCES) gives the template that dv/run_tests.py fills in
sim_run = poppy sim $(SIM_FLAGS) -f $(1) $(3) --top $(2) --seed {seed} +seed={seed} \
  +test={test} {plusargs}

# Tests with +random_start begin with every state element of the design at a
# random value drawn from the test's seed.
SIM_RANDOM_START := --two-state=random:{seed} --two-state-module $(TOP)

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
  full=$(if $(filter $(TOP),$(2)),1,0) threads=$(SYNTH_THREADS) \
  $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),lib=$(lib)) \
  $(foreach cell,$(DONT_USE),'dont_use=$(cell)') \
  $(foreach parameter,$(SYNTH_PARAMS),'parameter=$(parameter)')
